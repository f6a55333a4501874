// ============================================================================
// bxm_macro_sp.v : behaviour of the one-port RAM macros
// ============================================================================
module bxm_macro_sp #(
    parameter WIDTH = 39,
    parameter DEPTH = 2048,
    parameter AW    = 11
) (
    input  wire             clk,
    input  wire             ce,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output reg  [WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];

  // Write or read
  // The read port is undefined after a write, and the model drives X there
  // so that a client relying on it fails in simulation. With ce low the
  // output holds.
  always @(posedge clk) begin
    if (ce) begin
      if (we) begin
        mem_reg[addr] <= wdata;
        rdata         <= {WIDTH{1'bx}};
      end else begin
        rdata <= mem_reg[addr];
      end
    end
  end

  // Error injection
  /* verilator lint_off UNUSEDSIGNAL */
  task flip_bit;
    input integer word;
    input integer bit_index;
    begin
      mem_reg[word][bit_index] = ~mem_reg[word][bit_index];
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
