// ============================================================================
// bxm_auto_sva.sv : handshake and bookkeeping checks for bxm_auto
// ============================================================================
module bxm_auto_sva #(
    parameter integer LANES = 64,
    parameter integer MW    = 36
) (
    input logic                clk,
    input logic                rst,
    input logic                uop_valid,
    input logic                uop_ready,
    input logic [        95:0] uop,
    input logic                uop_done,
    input logic                kill_valid,
    input logic                kill_ack,
    input logic                req_valid,
    input logic                req_ready,
    input logic                req_write,
    input logic                req_mode,
    input logic [         8:0] req_lp,
    input logic [         9:0] req_row,
    input logic [LANES*MW-1:0] req_wdata,
    input logic                rd_valid,
    input logic                c_req_valid,
    input logic                c_req_ready,
    input logic [        14:0] c_req_addr,
    input logic [         1:0] state_reg,
    input logic [         8:0] src_reg,
    input logic [         4:0] rd_inflight_reg,
    input logic [         3:0] resv_reg,
    input logic                s3_valid_reg,
    input logic                fifo_in_ready
);

  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_RUN = 2'd2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Requests held until granted
  a_req_stable: assert property (req_valid && !req_ready |=>
      req_valid && $stable(req_write) && $stable(req_lp) && $stable(req_row));
  a_wdata_stable: assert property (req_valid && !req_ready && req_write |=> $stable(req_wdata));
  a_c_req_stable: assert property (c_req_valid && !c_req_ready |=> c_req_valid && $stable(c_req_addr));

  // Stride groups only, never in place
  a_stride_only: assert property (req_valid |-> req_mode == 1'b1);
  a_not_in_place: assert property (uop_valid && uop_ready |-> uop[13:5] != uop[31:23]);
  a_write_not_source: assert property (req_valid && req_write |-> req_lp != src_reg);

  // Read data and image groups always have room
  a_read_expected: assert property (rd_valid |-> rd_inflight_reg != 5'd0);
  a_read_bound: assert property (rd_inflight_reg <= 5'd9);
  a_group_bound: assert property (resv_reg <= 4'd8);
  a_queue_room: assert property (s3_valid_reg && state_reg == ST_RUN |-> fifo_in_ready);

  // Micro-op bookkeeping
  a_accept_idle: assert property (uop_valid && uop_ready |-> state_reg == ST_IDLE);
  a_done_after_run: assert property (uop_done |-> $past(state_reg) == ST_RUN);
  a_no_accept_on_kill: assert property (kill_valid |-> !uop_ready);

  // Checked in the first reset cycle as well, because the ready decodes rst
  a_no_accept_in_reset: assert property (disable iff (1'b0) rst |-> !uop_ready);

  // Kill answered in time
  a_kill_ack: assert property (kill_valid |-> ##[1:100] kill_ack);

  c_kill_while_running: cover property (kill_valid && state_reg == ST_RUN);
  c_back_to_back_writes: cover property (req_valid && req_ready && req_write ##1 req_valid && req_write);

endmodule

bind bxm_auto bxm_auto_sva #(
    .LANES(LANES),
    .MW   (MW)
) u_bxm_auto_sva (
    .clk            (clk),
    .rst            (rst),
    .uop_valid      (uop_valid),
    .uop_ready      (uop_ready),
    .uop            (uop),
    .uop_done       (uop_done),
    .kill_valid     (kill_valid),
    .kill_ack       (kill_ack),
    .req_valid      (req_valid),
    .req_ready      (req_ready),
    .req_write      (req_write),
    .req_mode       (req_mode),
    .req_lp         (req_lp),
    .req_row        (req_row),
    .req_wdata      (req_wdata),
    .rd_valid       (rd_valid),
    .c_req_valid    (c_req_valid),
    .c_req_ready    (c_req_ready),
    .c_req_addr     (c_req_addr),
    .state_reg      (state_reg),
    .src_reg        (src_reg),
    .rd_inflight_reg(rd_inflight_reg),
    .resv_reg       (resv_reg),
    .s3_valid_reg   (s3_valid_reg),
    .fifo_in_ready  (fifo_in_ready)
);
