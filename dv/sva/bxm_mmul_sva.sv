// ============================================================================
// bxm_mmul_sva.sv : handshake and bookkeeping checks for bxm_mmul
// ============================================================================
module bxm_mmul_sva #(
    parameter integer LANES = 64
) (
    input logic                clk,
    input logic                rst,
    input logic                uop_valid,
    input logic                uop_ready,
    input logic                uop_done,
    input logic                kill_valid,
    input logic                req_valid,
    input logic                req_ready,
    input logic                req_write,
    input logic [         8:0] req_lp,
    input logic [         9:0] req_row,
    input logic [LANES*36-1:0] req_wdata,
    input logic                rd_valid,
    input logic                c_req_valid,
    input logic                c_req_ready,
    input logic [        14:0] c_req_addr,
    input logic                ks_ready,
    input logic [         1:0] state_reg,
    input logic [         5:0] rd_inflight_reg,
    input logic [         4:0] rq_count,
    input logic [         3:0] wq_count,
    input logic [         5:0] results_inflight_reg
);

  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_RUN = 2'd2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Request held until granted
  a_req_stable: assert property (req_valid && !req_ready |=>
      req_valid && $stable(req_write) && $stable(req_lp) && $stable(req_row));
  a_wdata_stable: assert property (req_valid && !req_ready && req_write |=> $stable(req_wdata));
  a_c_req_stable: assert property (c_req_valid && !c_req_ready |=> c_req_valid && $stable(c_req_addr));

  // Read data always has room
  a_read_room: assert property (({1'b0, rd_inflight_reg} + {2'b00, rq_count}) <= 7'd16);
  a_read_expected: assert property (rd_valid |-> rd_inflight_reg != 6'd0);
  a_write_room: assert property (({1'b0, results_inflight_reg} + {3'b000, wq_count}) <= 7'd8);

  // Micro-op bookkeeping
  a_accept_idle: assert property (uop_valid && uop_ready |-> state_reg == ST_IDLE);
  a_done_after_run: assert property (uop_done |-> $past(state_reg) == ST_RUN);
  a_no_accept_on_kill: assert property (kill_valid |-> !uop_ready);
  a_keys_only_running: assert property (ks_ready |-> state_reg == ST_RUN);

  c_kill_while_running: cover property (kill_valid && state_reg == ST_RUN);

endmodule

bind bxm_mmul bxm_mmul_sva #(
    .LANES(LANES)
) u_bxm_mmul_sva (
    .clk                 (clk),
    .rst                 (rst),
    .uop_valid           (uop_valid),
    .uop_ready           (uop_ready),
    .uop_done            (uop_done),
    .kill_valid          (kill_valid),
    .req_valid           (req_valid),
    .req_ready           (req_ready),
    .req_write           (req_write),
    .req_lp              (req_lp),
    .req_row             (req_row),
    .req_wdata           (req_wdata),
    .rd_valid            (rd_valid),
    .c_req_valid         (c_req_valid),
    .c_req_ready         (c_req_ready),
    .c_req_addr          (c_req_addr),
    .ks_ready            (ks_ready),
    .state_reg           (state_reg),
    .rd_inflight_reg     (rd_inflight_reg),
    .rq_count            (rq_count),
    .wq_count            (wq_count),
    .results_inflight_reg(results_inflight_reg)
);

bind bxm_mmul bxm_uop_port_sva #(
    .UOP_W   (`BXM_UOP_W),
    .OPEN_MAX(1)
) u_bxm_uop_port_sva (
    .clk       (clk),
    .rst       (rst),
    .uop_valid (uop_valid),
    .uop_ready (uop_ready),
    .uop       (uop),
    .uop_job   (uop[`BXM_UOP_JOB]),
    .uop_done  (uop_done),
    .kill_valid(kill_valid),
    .kill_job  (kill_job),
    .kill_ack  (kill_ack)
);
