// ============================================================================
// bxm_ksw_sva.sv : key-stream and mod-down checks for bxm_ksw
// ============================================================================
module bxm_ksw_sva #(
    parameter integer LANES  = 64,
    parameter integer AXI_DW = 512,
    parameter integer MW     = 36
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
    input logic                req_mode,
    input logic [         8:0] req_lp,
    input logic [         9:0] req_row,
    input logic [LANES*MW-1:0] req_wdata,
    input logic                rd_valid,
    input logic                c_req_valid,
    input logic                c_req_ready,
    input logic [        14:0] c_req_addr,
    input logic                ks_req_valid,
    input logic                ks_req_ready,
    input logic                ks_req_job,
    input logic [        39:0] ks_req_addr,
    input logic [        23:0] ks_req_bytes,
    input logic [        31:0] ks_req_after,
    input logic                ks_req_first,
    input logic                ks_valid,
    input logic                ks_ready,
    input logic                ks_last,
    input logic                key_valid,
    input logic                key_ready,
    input logic [  AXI_DW-1:0] key_data,
    input logic [         1:0] state_reg,
    input logic                stream_reg,
    input logic                job_reg,
    input logic [         4:0] rd_inflight_reg,
    input logic [         4:0] resv_reg,
    input logic                write_push,
    input logic                wq_in_ready,
    input logic                fill,
    input logic [         1:0] fill_buf,
    input logic                drain,
    input logic [         1:0] drain_buf
);

  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_RUN = 2'd2;
  localparam integer BEAT_BYTES = AXI_DW / 8;
  localparam logic [23:0] MAX_BYTES = 24'(16 * BEAT_BYTES);
  localparam logic [23:0] BEAT_MASK = 24'(BEAT_BYTES - 1);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  wire own_kill = kill_valid && (kill_job == job_reg) && (state_reg != ST_IDLE);

  // Scratchpad and constant requests held until granted
  a_req_stable: assert property (req_valid && !req_ready |=>
      req_valid && $stable(req_write) && $stable(req_lp) && $stable(req_row));
  a_wdata_stable: assert property (req_valid && !req_ready && req_write |=> $stable(req_wdata));
  a_c_req_stable: assert property (c_req_valid && !c_req_ready |=> c_req_valid && $stable(c_req_addr));
  a_row_mode: assert property (req_valid |-> req_mode == 1'b0);

  // Key requests: whole beats, at most 16, inside one 4 KiB page
  a_ks_size: assert property (ks_req_valid |->
      ks_req_bytes != 24'd0 && ks_req_bytes <= MAX_BYTES && (ks_req_bytes & BEAT_MASK) == 24'd0);
  a_ks_page: assert property (ks_req_valid |-> {12'd0, ks_req_addr[11:0]} + ks_req_bytes <= 24'h1000);
  a_ks_aligned: assert property (ks_req_valid |-> ks_req_addr[5:0] == 6'd0);
  a_ks_after: assert property (ks_req_valid |-> ks_req_after[5:0] == 6'd0);
  a_ks_job: assert property (ks_req_valid |-> ks_req_job == job_reg);

  // A waiting key request may only be withdrawn by a kill
  a_ks_stable: assert property (ks_req_valid && !ks_req_ready |=> kill_valid ||
      (ks_req_valid && $stable(ks_req_addr) && $stable(ks_req_bytes) && $stable(ks_req_after) &&
       $stable(ks_req_first)));

  // Keys only for an accepted key-stream micro-op, none once it is killed
  a_ks_only_streaming: assert property (ks_req_valid |-> state_reg == ST_RUN && stream_reg);
  a_ks_ready_streaming: assert property (ks_ready |-> state_reg == ST_RUN && stream_reg);
  a_ks_stop_now: assert property (own_kill |-> !ks_req_valid && !ks_ready && !key_valid);
  a_ks_stop_after: assert property (own_kill |=> !ks_req_valid && !ks_ready && !key_valid);
  a_key_stable: assert property (key_valid && !key_ready |=> kill_valid || (key_valid && $stable(key_data)));

  // No step buffer is read and written in one cycle
  a_half_split: assert property (fill && drain |-> fill_buf != drain_buf);

  // Read data and results always have room
  a_read_expected: assert property (rd_valid |-> rd_inflight_reg != 5'd0);
  a_row_bound: assert property (resv_reg <= 5'd12);
  a_write_room: assert property (write_push |-> wq_in_ready);

  // Micro-op bookkeeping
  a_accept_idle: assert property (uop_valid && uop_ready |-> state_reg == ST_IDLE);
  a_done_after_run: assert property (uop_done |-> $past(state_reg) == ST_RUN);
  a_no_accept_on_kill: assert property (kill_valid |-> !uop_ready);

  // Every key request ends with ks_last after exactly its beats
  int beats_left[$];
  int beat_count;

  always @(posedge clk) begin
    if (rst || own_kill) begin
      beats_left.delete();
      beat_count = 0;
    end else begin
      if (ks_req_valid && ks_req_ready) beats_left.push_back(int'(ks_req_bytes) / BEAT_BYTES);
      if (ks_valid && ks_ready) begin
        a_ks_expected: assert (beats_left.size() != 0)
        else $error("key beat with no request outstanding");
        beat_count = beat_count + 1;
        if (beats_left.size() != 0) begin
          a_ks_last: assert (ks_last == (beat_count == beats_left[0]))
          else $error("ks_last on beat %0d of a %0d-beat request", beat_count, beats_left[0]);
          if (beat_count == beats_left[0]) begin
            void'(beats_left.pop_front());
            beat_count = 0;
          end
        end
      end
    end
  end

  // The kill withdraws the request in its own cycle (a_ks_stop_now), so the
  // request is seen waiting in the cycle before
  c_kill_streaming: cover property (ks_req_valid && !ks_req_ready ##1 own_kill && stream_reg);
  c_kill_mod_down: cover property (own_kill && !stream_reg && state_reg == ST_RUN);
  c_first_request: cover property (ks_req_valid && ks_req_ready && ks_req_first);

endmodule

bind bxm_ksw bxm_ksw_sva #(
    .LANES (LANES),
    .AXI_DW(AXI_DW),
    .MW    (MW)
) u_bxm_ksw_sva (
    .clk            (clk),
    .rst            (rst),
    .uop_valid      (uop_valid),
    .uop_ready      (uop_ready),
    .uop_done       (uop_done),
    .kill_valid     (kill_valid),
    .kill_job       (kill_job),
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
    .ks_req_valid   (ks_req_valid),
    .ks_req_ready   (ks_req_ready),
    .ks_req_job     (ks_req_job),
    .ks_req_addr    (ks_req_addr),
    .ks_req_bytes   (ks_req_bytes),
    .ks_req_after   (ks_req_after),
    .ks_req_first   (ks_req_first),
    .ks_valid       (ks_valid),
    .ks_ready       (ks_ready),
    .ks_last        (ks_last),
    .key_valid      (key_valid),
    .key_ready      (key_ready),
    .key_data       (key_data),
    .state_reg      (state_reg),
    .stream_reg     (stream_reg),
    .job_reg        (job_reg),
    .rd_inflight_reg(rd_inflight_reg),
    .resv_reg       (resv_reg),
    .write_push     (lane_valid[0] && running),
    .wq_in_ready    (wq_in_ready),
    .fill           (u_stream.fill),
    .fill_buf       (u_stream.fill_buf_reg),
    .drain          (u_stream.drain),
    .drain_buf      (u_stream.drain_buf_reg)
);

bind bxm_ksw bxm_uop_port_sva #(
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
