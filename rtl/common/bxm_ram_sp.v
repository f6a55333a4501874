// ============================================================================
// bxm_ram_sp.v : single-port RAM wrapper
// ============================================================================
module bxm_ram_sp #(
    parameter WIDTH = 43,
    parameter DEPTH = 1024,
    parameter AW    = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             en,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output reg  [WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];

  // Write or read
  // A write leaves rdata unchanged. Clients must not rely on rdata after a
  // write, so a macro with any read-during-write behaviour can replace the
  // array.
  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem_reg[addr] <= wdata;
      end else begin
        rdata <= mem_reg[addr];
      end
    end
  end

`ifndef SYNTHESIS
  // Error injection
  // The indices are plain integers for the testbench, so their upper bits
  // are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  task flip_bit;
    input integer word;
    input integer bit_index;
    begin
      mem_reg[word][bit_index] = ~mem_reg[word][bit_index];
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */
`endif

endmodule
