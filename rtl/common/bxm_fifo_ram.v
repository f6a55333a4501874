// ============================================================================
// bxm_fifo_ram.v : first-word-fall-through FIFO over a RAM wrapper
// ============================================================================
module bxm_fifo_ram #(
    parameter WIDTH = 32,
    parameter DEPTH = 8,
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

  // Entries wait in the RAM and move to a two-entry output stage, whose
  // head drives out_data. A push into an empty FIFO goes straight to the
  // output stage. A RAM read is issued only for a row written in an earlier
  // cycle, so the read never meets the write of its own row.
  reg  [   AW-1:0] wr_ptr_reg;
  reg  [   AW-1:0] rd_ptr_reg;
  reg  [     AW:0] stored_reg;
  reg  [     AW:0] count_reg;
  reg              read_pending_reg;
  reg  [      1:0] stage_count_reg;
  reg  [WIDTH-1:0] head_reg;
  reg  [WIDTH-1:0] second_reg;

  wire [WIDTH-1:0] ram_data;

  wire             pop = out_valid && out_ready;
  wire             push = in_valid && in_ready;
  wire [      1:0] stage_after_pop = stage_count_reg - {1'b0, pop};
  wire             stored_empty = (stored_reg == {(AW + 1) {1'b0}});
  wire             bypass = push && stored_empty && !read_pending_reg && (stage_after_pop != 2'd2);
  wire             store = push && !bypass;
  wire             arrive = read_pending_reg || bypass;
  wire [WIDTH-1:0] arrive_data = read_pending_reg ? ram_data : in_data;
  wire [      1:0] stage_next = stage_after_pop + {1'b0, arrive};
  wire             read = !stored_empty && (stage_next != 2'd2);

  assign in_ready  = (count_reg != DEPTH_V);
  assign out_valid = (stage_count_reg != 2'd0);
  assign out_data  = head_reg;
  assign count     = count_reg;

  bxm_ram_tp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .AW   (AW)
  ) u_ram (
      .clk    (clk),
      .wr_en  (store),
      .wr_addr(wr_ptr_reg),
      .wr_data(in_data),
      .rd_en  (read),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_data)
  );

  // Pointers and counts
  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg       <= {AW{1'b0}};
      rd_ptr_reg       <= {AW{1'b0}};
      stored_reg       <= {(AW + 1) {1'b0}};
      count_reg        <= {(AW + 1) {1'b0}};
      read_pending_reg <= 1'b0;
      stage_count_reg  <= 2'd0;
    end else begin
      if (store) wr_ptr_reg <= (wr_ptr_reg == LAST_V) ? {AW{1'b0}} : wr_ptr_reg + 1'b1;
      if (read) rd_ptr_reg <= (rd_ptr_reg == LAST_V) ? {AW{1'b0}} : rd_ptr_reg + 1'b1;
      stored_reg       <= stored_reg + {{AW{1'b0}}, store} - {{AW{1'b0}}, read};
      count_reg        <= count_reg + {{AW{1'b0}}, push} - {{AW{1'b0}}, pop};
      read_pending_reg <= read;
      stage_count_reg  <= stage_next;
    end
  end

  // Output stage
  always @(posedge clk) begin
    if (pop) head_reg <= second_reg;
    if (arrive) begin
      if (stage_after_pop == 2'd0) begin
        head_reg <= arrive_data;
      end else begin
        second_reg <= arrive_data;
      end
    end
  end

endmodule
