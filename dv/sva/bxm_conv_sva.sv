// ============================================================================
// bxm_conv_sva.sv : checks shared by bxm_bconv and bxm_sksc
// ============================================================================
module bxm_conv_sva #(
    parameter integer LANES = 64
) (
    input logic                clk,
    input logic                rst,
    input logic                uop_valid,
    input logic                uop_ready,
    input logic                uop_done,
    input logic                kill_valid,
    input logic                kill_job,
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
    input logic [         1:0] state_reg,
    input logic                job_reg,
    input logic [         4:0] rd_inflight,
    input logic [         3:0] rq_count,
    input logic                x_full,
    input logic                x_write,
    input logic                x_read,
    input logic                red_valid,
    input logic [         4:0] red_mi,
    input logic                y_write,
    input logic                y_read,
    input logic                w_write,
    input logic                w_read
);

  localparam logic [1:0] ST_IDLE = 2'd0;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Requests held until granted
  a_req_stable: assert property (req_valid && !req_ready |=>
      req_valid && $stable(req_write) && $stable(req_lp) && $stable(req_row));
  a_wdata_stable: assert property (req_valid && !req_ready && req_write |=> $stable(req_wdata));
  a_c_req_stable: assert property (c_req_valid && !c_req_ready |=> c_req_valid && $stable(c_req_addr));

  // Read data always has room, and arrives only when asked for
  a_read_room: assert property (rd_inflight + 5'(rq_count) <= 5'd8);
  a_read_expected: assert property (rd_valid |-> rd_inflight != 5'd0);

  // Single-port buffers see one access per cycle. bxm_bconv has no w buffer
  // and ties its w strobes low.
  a_x_port: assert property (!(x_write && x_read));
  a_x_read_full: assert property (x_read |-> x_full);

  // Reductions on adjacent cycles share the modulus port of the reducer
  a_red_modulus: assert property (red_valid && $past(red_valid) |-> red_mi == $past(red_mi));
  a_y_port: assert property (!(y_write && y_read));
  a_w_port: assert property (!(w_write && w_read));

  // No done for a killed micro-op
  logic killed;
  logic held;

  always_ff @(posedge clk) begin
    if (rst) begin
      killed <= 1'b0;
      held   <= 1'b0;
    end else begin
      if (uop_valid && uop_ready) begin
        killed <= 1'b0;
      end else if (kill_valid && state_reg != ST_IDLE && kill_job == job_reg) begin
        killed <= 1'b1;
      end
      held <= req_valid && !req_ready;
    end
  end

  a_accept_idle: assert property (uop_valid && uop_ready |-> state_reg == ST_IDLE);
  a_no_accept_on_kill: assert property (kill_valid |-> !uop_ready);
  a_no_done_killed: assert property (killed |-> !uop_done);

  // After a kill only a request already offered may stay up
  a_no_request_after_kill: assert property (killed && req_valid |-> held);
  a_no_const_after_kill: assert property (killed && c_req_valid |-> $past(c_req_valid && !c_req_ready));

  c_kill_while_running: cover property (kill_valid && state_reg != ST_IDLE);

endmodule
