// ============================================================================
// bxm_macro_tp.v : behaviour of the 1R1W register-file macros
// ============================================================================
module bxm_macro_tp #(
    parameter WIDTH = 64,
    parameter DEPTH = 64,
    parameter AW    = 6
) (
    input  wire             wclk,
    input  wire             wen,
    input  wire [   AW-1:0] waddr,
    input  wire [WIDTH-1:0] wdata,
    input  wire [WIDTH-1:0] wmask,
    input  wire             rclk,
    input  wire             ren,
    input  wire [   AW-1:0] raddr,
    output reg  [WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];

  // Write port, masked per bit
  always @(posedge wclk) begin
    if (wen) begin
      mem_reg[waddr] <= (wdata & wmask) | (mem_reg[waddr] & ~wmask);
    end
  end

  // Read port
  // A read of the address written on the same edge is undefined, so the
  // model drives X for it.
  always @(posedge rclk) begin
    if (ren) begin
      if (wen && raddr == waddr) begin
        rdata <= {WIDTH{1'bx}};
      end else begin
        rdata <= mem_reg[raddr];
      end
    end
  end

endmodule
