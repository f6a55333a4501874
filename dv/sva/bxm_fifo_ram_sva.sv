// ============================================================================
// bxm_fifo_ram_sva.sv : RAM FIFO occupancy and read-port checks
// ============================================================================
module bxm_fifo_ram_sva #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 16,
    parameter int AW    = 4
) (
    input logic             clk,
    input logic             rst,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [     AW:0] count,
    input logic [     AW:0] stored_reg,
    input logic             head_valid_reg,
    input logic             fetch,
    input logic             push,
    input logic [   AW-1:0] wr_ptr_reg,
    input logic [   AW-1:0] rd_ptr_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Occupancy
  a_count_bound : assert property (count <= (AW + 1)'(DEPTH));
  a_count_split : assert property (count == stored_reg + (AW + 1)'(head_valid_reg));
  a_full_refuses : assert property ((count == (AW + 1)'(DEPTH)) |-> !in_ready);

  // Read port never meets the write port
  a_no_same_address : assert property (fetch && push |-> rd_ptr_reg != wr_ptr_reg);
  a_fetch_written : assert property (fetch |-> stored_reg != '0);

  // Head held until taken
  // The wide head is compared against a copy to keep it out of sampled-value
  // functions.
  logic             waiting_reg;
  logic [WIDTH-1:0] head_reg;

  always_ff @(posedge clk) begin
    waiting_reg <= !rst && out_valid && !out_ready;
    head_reg    <= out_data;
  end

  a_head_stable : assert property (waiting_reg |-> out_valid && out_data == head_reg);

  c_full : cover property (count == (AW + 1)'(DEPTH));
  c_fetch_and_push : cover property (fetch && push);

endmodule

bind bxm_fifo_ram bxm_fifo_ram_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .AW   (AW)
) u_sva (
    .clk           (clk),
    .rst           (rst),
    .in_valid      (in_valid),
    .in_ready      (in_ready),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .out_data      (out_data),
    .count         (count),
    .stored_reg    (stored_reg),
    .head_valid_reg(head_valid_reg),
    .fetch         (fetch),
    .push          (push),
    .wr_ptr_reg    (wr_ptr_reg),
    .rd_ptr_reg    (rd_ptr_reg)
);
