// ============================================================================
// bxm_ram_tp.v : one-read one-write RAM wrapper
// ============================================================================
module bxm_ram_tp #(
    parameter WIDTH = 64,
    parameter DEPTH = 64,
    parameter AW    = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             wr_en,
    input  wire [   AW-1:0] wr_addr,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             rd_en,
    input  wire [   AW-1:0] rd_addr,
    output reg  [WIDTH-1:0] rd_data
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];

  // Write port
  always @(posedge clk) begin
    if (wr_en) begin
      mem_reg[wr_addr] <= wr_data;
    end
  end

  // Read port
  // A read of the address written in the same cycle returns undefined data
  // on the register-file macros, so clients must bypass that case.
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem_reg[rd_addr];
    end
  end

endmodule
