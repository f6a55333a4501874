// ============================================================================
// bxm_fifo_ram.v : FIFO with storage behind the two-port RAM wrapper
// ============================================================================
module bxm_fifo_ram #(
    parameter WIDTH = 32,
    parameter DEPTH = 16,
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
    output wire [     AW:0] count
);

  localparam integer LAST_I = DEPTH - 1;
  localparam [AW:0] DEPTH_V = DEPTH[AW:0];
  localparam [AW-1:0] LAST_V = LAST_I[AW-1:0];

  reg  [AW-1:0] wr_ptr_reg;
  reg  [AW-1:0] rd_ptr_reg;
  reg  [  AW:0] stored_reg;
  reg           head_valid_reg;
  reg  [  AW:0] count_reg;

  wire          push = in_valid && in_ready;
  wire          pop = head_valid_reg && out_ready;

  // Head fetch
  // The RAM output register holds the head. An entry is fetched once it has
  // been written in an earlier cycle, so a fetch never reads the address that
  // is written in the same cycle.
  wire          fetch = (stored_reg != {(AW + 1) {1'b0}}) && (!head_valid_reg || pop);

  assign in_ready  = (count_reg != DEPTH_V);
  assign out_valid = head_valid_reg;
  assign count     = count_reg;

  // Pointers and counts
  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg     <= {AW{1'b0}};
      rd_ptr_reg     <= {AW{1'b0}};
      stored_reg     <= {(AW + 1) {1'b0}};
      head_valid_reg <= 1'b0;
      count_reg      <= {(AW + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST_V) ? {AW{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (fetch) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST_V) ? {AW{1'b0}} : rd_ptr_reg + 1'b1;
      end
      stored_reg     <= stored_reg + {{AW{1'b0}}, push} - {{AW{1'b0}}, fetch};
      head_valid_reg <= fetch || (head_valid_reg && !pop);
      count_reg      <= count_reg + {{AW{1'b0}}, push} - {{AW{1'b0}}, pop};
    end
  end

  // Storage
  bxm_ram_tp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data(in_data),
      .rd_en  (fetch),
      .rd_addr(rd_ptr_reg),
      .rd_data(out_data)
  );

endmodule
