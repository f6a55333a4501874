// ============================================================================
// bxm_fifo.v : register FIFO with registered flags
// ============================================================================
module bxm_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter AW    = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [AW:0]      count
);

  localparam integer  LAST_I  = DEPTH - 1;
  localparam [AW:0]   DEPTH_V = DEPTH[AW:0];
  localparam [AW-1:0] LAST_V  = LAST_I[AW-1:0];

  reg  [WIDTH-1:0] mem_reg [0:DEPTH-1];
  reg  [AW-1:0]    wr_ptr_reg;
  reg  [AW-1:0]    rd_ptr_reg;
  reg  [AW:0]      count_reg;

  wire push = in_valid && in_ready;
  wire pop  = out_valid && out_ready;

  assign in_ready  = (count_reg != DEPTH_V);
  assign out_valid = (count_reg != {(AW + 1) {1'b0}});
  assign out_data  = mem_reg[rd_ptr_reg];
  assign count     = count_reg;

  // Pointers
  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {AW{1'b0}};
      rd_ptr_reg <= {AW{1'b0}};
      count_reg  <= {(AW + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST_V) ? {AW{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST_V) ? {AW{1'b0}} : rd_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + {{AW{1'b0}}, push} - {{AW{1'b0}}, pop};
    end
  end

  // Storage, data only, no reset
  always @(posedge clk) begin
    if (push) begin
      mem_reg[wr_ptr_reg] <= in_data;
    end
  end

endmodule
