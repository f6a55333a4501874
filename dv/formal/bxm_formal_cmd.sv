// ============================================================================
// bxm_formal_cmd.sv : ring fetch to completion write with free jobs
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_regs_defs.vh"
`include "bxm_cmd_defs.vh"

module bxm_formal_cmd #(
    parameter AXI_DW  = 256,
    parameter DEPTH   = 2,
    parameter C_BOUND = 2,
    parameter V_GAP   = 6
) (
    input wire                       clk,
    // Host
    input wire                       enable,
    input wire [   `BXM_RINGS*2-1:0] post,
    input wire [                1:0] watch_ring_in,
    input wire [                1:0] watch_index_in,
    // Slots and constant port
    input wire [    `BXM_NSLOTS-1:0] slot_block,
    input wire [    `BXM_NSLOTS-1:0] slot_loaded,
    input wire                       c_req_ready,
    input wire                       c_rsp_free,
    input wire [               63:0] c_rsp_data,
    // Fetch client of bxm_dma
    input wire                       f_req_ready,
    input wire                       f_rsp_free,
    input wire [         AXI_DW-1:0] f_rsp_data,
    input wire                       f_rsp_err,
    // Control write queue of bxm_dma
    input wire                       dctl_ready,
    input wire                       retire,
    input wire                       dctl_err_in,
    input wire                       dma_err_valid,
    input wire                       dma_err_job,
    // Jobs
    input wire [                1:0] cpl_go,
    input wire [             1023:0] hdr_image,
    input wire [               95:0] job_free_bits,
    input wire [               63:0] job_t_now,
    input wire [2*`BXM_STATUS_W-1:0] job_status,
    input wire                       kill_in,
    input wire                       kill_job_in,
    input wire [                1:0] kill_end
);

  localparam AW = `BXM_ADDR_W;
  localparam IW = `BXM_RING_IDX_W;
  localparam LW = `BXM_RING_LOG2_W;
  localparam RINGS = `BXM_RINGS;
  localparam BEATS = 8 * `BXM_WORD_W / AXI_DW;
  localparam [1:0] W_FREE = 2'd0, W_POSTED = 2'd1, W_FETCHING = 2'd2, W_FETCHED = 2'd3;
  localparam [1:0] J_IDLE = 2'd0, J_RUN = 2'd1, J_PUSH = 2'd2, J_WAIT = 2'd3;

  // ==========================================================================
  // Reset in the first cycle, rings of four, two, one and four entries
  // ==========================================================================
  reg  init_reg = 1'b1;
  wire rst = init_reg;

  localparam [RINGS*LW-1:0] SIZES = {4'd2, 4'd0, 4'd1, 4'd2};

  wire [RINGS*AW-1:0] base_reg;
  wire [RINGS*AW-1:0] cq_reg;
  wire [RINGS*LW-1:0] size_reg = SIZES;
  reg [1:0] watch_ring_reg;
  reg [1:0] watch_index_reg;

  genvar g;
  generate
    for (g = 0; g < RINGS; g = g + 1) begin : g_ring
      assign base_reg[g*AW+:AW] = {g[1:0], 38'h00_0000_1000};
      assign cq_reg[g*AW+:AW]   = {g[1:0], 38'h00_0008_0000};
    end
  endgenerate

  always @(posedge clk) begin
    init_reg <= 1'b0;
    if (init_reg) begin
      watch_ring_reg  <= watch_ring_in;
      watch_index_reg <= watch_index_in;
    end
  end

  integer                       r;

  // ==========================================================================
  // Control core front end
  // ==========================================================================
  wire    [       RINGS*IW-1:0] ring_head;
  reg     [       RINGS*IW-1:0] ring_tail;
  wire                          f_req_valid;
  wire    [             AW-1:0] f_req_addr;
  wire    [               23:0] f_req_bytes;
  wire                          f_rsp_valid;
  wire                          f_rsp_last;
  wire                          fetch_valid;
  wire                          fetch_ready;
  wire    [  8*`BXM_WORD_W-1:0] fetch_cmd;
  wire    [`BXM_CMD_RING_W-1:0] fetch_ring;
  wire                          fetch_phase;
  wire    [             AW-1:0] fetch_cq_addr;
  wire                          fetch_err;
  wire                          fetch_idle;
  wire                          front_idle;
  wire                          dec_valid;
  wire                          check_idle;

  bxm_cmd_fetch #(
      .AXI_DW(AXI_DW)
  ) u_fetch (
      .clk           (clk),
      .rst           (rst),
      .enable        (enable),
      .stop          (1'b0),
      .decode_valid  (dec_valid),
      .check_idle    (check_idle),
      .ring_base     (base_reg),
      .ring_size_log2(size_reg),
      .ring_tail     (ring_tail),
      .ring_cq_base  (cq_reg),
      .ring_head     (ring_head),
      .f_req_valid   (f_req_valid),
      .f_req_ready   (f_req_ready),
      .f_req_addr    (f_req_addr),
      .f_req_bytes   (f_req_bytes),
      .f_rsp_valid   (f_rsp_valid),
      .f_rsp_data    (f_rsp_data),
      .f_rsp_last    (f_rsp_last),
      .f_rsp_err     (f_rsp_err),
      .out_valid     (fetch_valid),
      .out_ready     (fetch_ready),
      .out_cmd       (fetch_cmd),
      .out_ring      (fetch_ring),
      .out_phase     (fetch_phase),
      .out_cq_addr   (fetch_cq_addr),
      .out_err       (fetch_err),
      .idle          (fetch_idle)
  );

  wire                       dec_ready;
  wire [      `BXM_OP_W-1:0] dec_op;
  wire [    `BXM_SLOT_W-1:0] dec_slot;
  wire                       dec_barrier;
  wire [     `BXM_TAG_W-1:0] dec_tag;
  wire [               31:0] dec_galois;
  wire [             AW-1:0] dec_addr_a;
  wire [             AW-1:0] dec_addr_b;
  wire [             AW-1:0] dec_addr_key;
  wire [             AW-1:0] dec_addr_res;
  wire [                3:0] dec_uses;
  wire                       dec_malformed;
  wire [`BXM_CMD_RING_W-1:0] dec_ring;
  wire                       dec_phase;
  wire [             AW-1:0] dec_cq_addr;
  wire                       dec_err;

  bxm_cmd_decode u_decode (
      .clk          (clk),
      .rst          (rst),
      .in_valid     (fetch_valid),
      .in_ready     (fetch_ready),
      .in_cmd       (fetch_cmd),
      .in_ring      (fetch_ring),
      .in_phase     (fetch_phase),
      .in_cq_addr   (fetch_cq_addr),
      .in_err       (fetch_err),
      .out_valid    (dec_valid),
      .out_ready    (dec_ready),
      .out_op       (dec_op),
      .out_slot     (dec_slot),
      .out_barrier  (dec_barrier),
      .out_tag      (dec_tag),
      .out_galois   (dec_galois),
      .out_addr_a   (dec_addr_a),
      .out_addr_b   (dec_addr_b),
      .out_addr_key (dec_addr_key),
      .out_addr_res (dec_addr_res),
      .out_uses     (dec_uses),
      .out_malformed(dec_malformed),
      .out_ring     (dec_ring),
      .out_phase    (dec_phase),
      .out_cq_addr  (dec_cq_addr),
      .out_err      (dec_err)
  );

  wire                      check_hold_valid;
  wire [   `BXM_SLOT_W-1:0] check_hold_slot;
  wire                      c_req_valid;
  wire [`BXM_CP_ADDR_W-1:0] c_req_addr;
  wire                      c_rsp_valid;
  wire                      reject_valid;
  wire                      reject_ready;
  wire [ `BXM_STATUS_W-1:0] reject_status;
  wire                      pass_valid;
  wire                      pass_ready;
  wire [               7:0] pass_psid;
  wire [               4:0] pass_logn;
  wire [               7:0] pass_limbs;
  wire [               3:0] pass_nb;

  bxm_cmd_check u_check (
      .clk          (clk),
      .rst          (rst),
      .stop         (1'b0),
      .in_valid     (dec_valid),
      .in_release   (dec_ready),
      .in_op        (dec_op),
      .in_slot      (dec_slot),
      .in_galois    (dec_galois),
      .in_addr_key  (dec_addr_key),
      .in_addr_res  (dec_addr_res),
      .in_uses_key  (dec_uses[2]),
      .in_malformed (dec_malformed),
      .in_err       (dec_err),
      .slot_block   (slot_block),
      .slot_loaded  (slot_loaded),
      .hold_valid   (check_hold_valid),
      .hold_slot    (check_hold_slot),
      .c_req_valid  (c_req_valid),
      .c_req_ready  (c_req_ready),
      .c_req_addr   (c_req_addr),
      .c_rsp_valid  (c_rsp_valid),
      .c_rsp_data   (c_rsp_data),
      .reject_valid (reject_valid),
      .reject_ready (reject_ready),
      .reject_status(reject_status),
      .pass_valid   (pass_valid),
      .pass_ready   (pass_ready),
      .pass_psid    (pass_psid),
      .pass_logn    (pass_logn),
      .pass_limbs   (pass_limbs),
      .pass_nb      (pass_nb),
      .idle         (check_idle)
  );

  assign front_idle = !dec_valid && check_idle;

  // ==========================================================================
  // Rejected commands and dispatch
  // ==========================================================================
  wire                       rej_push_valid;
  wire                       rej_push_ready;
  wire [    `BXM_DOUT_W-1:0] rej_push_uop;
  wire                       rej_issued;
  wire                       rej_done;
  wire [               31:0] rej_t_now;
  wire [               95:0] rej_cpl_image;
  wire [`BXM_CMD_RING_W-1:0] rej_done_ring;
  wire [  `BXM_STATUS_W-1:0] rej_done_status;
  wire                       rej_idle;

  bxm_cmd_reject #(
      .DEPTH(DEPTH)
  ) u_reject (
      .clk           (clk),
      .rst           (rst),
      .push_valid    (reject_valid),
      .push_ready    (reject_ready),
      .push_ring     (dec_ring),
      .push_phase    (dec_phase),
      .push_cq_addr  (dec_cq_addr),
      .push_tag      (dec_tag),
      .push_status   (reject_status),
      .ctl_push_valid(rej_push_valid),
      .ctl_push_ready(rej_push_ready),
      .ctl_push_uop  (rej_push_uop),
      .ctl_issued    (rej_issued),
      .ctl_done      (rej_done),
      .t_now         (rej_t_now),
      .cpl_image     (rej_cpl_image),
      .done_ring     (rej_done_ring),
      .done_status   (rej_done_status),
      .idle          (rej_idle)
  );

  // Accepted commands go straight to a free job index
  wire [1:0] job_idle;
  wire [1:0] job_active;
  wire [1:0] assign_valid;
  wire       pass_take = pass_valid && pass_ready;

  assign pass_ready   = (job_idle != 2'b00);
  assign assign_valid = pass_take ? (job_idle[0] ? 2'b01 : 2'b10) : 2'b00;

  // ==========================================================================
  // Control writes
  // ==========================================================================
  wire                       kill_valid = kill_in;
  wire                       kill_job = kill_job_in;
  reg  [                1:0] killing_reg;
  wire [                1:0] job_push_valid;
  wire [                1:0] job_push_ready;
  wire [  2*`BXM_DOUT_W-1:0] job_push_uop;
  wire [                3:0] job_push_cls;
  wire [              191:0] job_cpl_image;
  reg  [`BXM_CMD_RING_W-1:0] job_ring_reg           [0:1];
  wire                       done_valid;
  wire                       done_job;
  wire [                1:0] done_cls;
  wire                       dctl_valid;
  wire [    `BXM_DOUT_W-1:0] dctl_uop;
  wire [              511:0] dctl_data;
  wire                       dctl_done;
  wire                       dctl_err;
  wire                       head_job;
  wire [                1:0] head_cls;
  wire                       head_free;
  wire                       cpl_valid;
  wire [`BXM_CMD_RING_W-1:0] cpl_ring;
  wire                       err_count_valid;
  wire [  `BXM_STATUS_W-1:0] err_count_code;

  bxm_cmd_ctl u_ctl (
      .clk              (clk),
      .rst              (rst),
      .kill_valid       (kill_valid),
      .kill_job         (kill_job),
      .job_killing      (killing_reg),
      .job_push_valid   (job_push_valid),
      .job_push_ready   (job_push_ready),
      .job_push_uop     (job_push_uop),
      .job_push_cls     (job_push_cls),
      .job_hdr_image    (hdr_image),
      .job_cpl_image    (job_cpl_image),
      .job_t_now        (job_t_now),
      .job_ring         ({job_ring_reg[1], job_ring_reg[0]}),
      .job_status       (job_status),
      .done_valid       (done_valid),
      .done_job         (done_job),
      .done_cls         (done_cls),
      .reject_push_valid(rej_push_valid),
      .reject_push_ready(rej_push_ready),
      .reject_push_uop  (rej_push_uop),
      .reject_issued    (rej_issued),
      .reject_done      (rej_done),
      .reject_t_now     (rej_t_now),
      .reject_cpl_image (rej_cpl_image),
      .reject_ring      (rej_done_ring),
      .reject_status    (rej_done_status),
      .dctl_valid       (dctl_valid),
      .dctl_ready       (dctl_ready),
      .dctl_uop         (dctl_uop),
      .dctl_data        (dctl_data),
      .dctl_done        (dctl_done),
      .dctl_err         (dctl_err),
      .dma_err_valid    (dma_err_valid),
      .dma_err_job      (dma_err_job),
      .head_job         (head_job),
      .head_cls         (head_cls),
      .head_free        (head_free),
      .cpl_valid        (cpl_valid),
      .cpl_ring         (cpl_ring),
      .err_count_valid  (err_count_valid),
      .err_count_code   (err_count_code)
  );

  // ==========================================================================
  // Host doorbells
  // ==========================================================================
  // A post moves TAIL forward by up to three entries and never past the
  // entry before HEAD, so a ring holds at most size - 1 pending commands.
  reg [IW-1:0] mask   [0:RINGS-1];
  reg [IW-1:0] pending[0:RINGS-1];
  reg [IW-1:0] step   [0:RINGS-1];

  always @(*) begin
    for (r = 0; r < RINGS; r = r + 1) begin
      mask[r]    = ~({IW{1'b1}} << size_reg[r*LW+:LW]);
      pending[r] = (ring_tail[r*IW+:IW] - ring_head[r*IW+:IW]) & mask[r];
      step[r]    = {{(IW - 2) {1'b0}}, post[r*2+:2]};
      if (!rst) begin
        assume ((pending[r] + step[r]) <= mask[r]);
      end
    end
  end

  always @(posedge clk) begin
    for (r = 0; r < RINGS; r = r + 1) begin
      if (rst) begin
        ring_tail[r*IW+:IW] <= {IW{1'b0}};
      end else begin
        ring_tail[r*IW+:IW] <= (ring_tail[r*IW+:IW] + step[r]) & mask[r];
      end
    end
  end

  // ==========================================================================
  // Fetch and constant port responses
  // ==========================================================================
  reg       f_open_reg;
  reg [2:0] f_beat_reg;
  reg       c_open_reg;

  assign f_rsp_valid = f_open_reg && f_rsp_free;
  assign f_rsp_last  = (f_beat_reg == BEATS - 1);
  assign c_rsp_valid = c_open_reg && c_rsp_free;

  always @(posedge clk) begin
    if (rst) begin
      f_open_reg <= 1'b0;
      f_beat_reg <= 3'd0;
      c_open_reg <= 1'b0;
    end else begin
      if (f_req_valid && f_req_ready) begin
        f_open_reg <= 1'b1;
        f_beat_reg <= 3'd0;
      end else if (f_rsp_valid) begin
        f_open_reg <= !f_rsp_last;
        f_beat_reg <= f_beat_reg + 3'd1;
      end
      if (c_req_valid && c_req_ready) begin
        c_open_reg <= 1'b1;
      end else if (c_rsp_valid) begin
        c_open_reg <= 1'b0;
      end
    end
  end

  always @(*) begin
    if (!rst) begin
      assume (!(c_req_valid && c_open_reg));
    end
  end

  // ==========================================================================
  // bxm_dma control writes, answered in issue order
  // ==========================================================================
  // A write of a job that is killed before its answer gets no done, as in
  // bxm_dma. Writes of rejected commands carry no job and are never killed.
  reg [3:0] t_valid_reg;
  reg [3:0] t_free_reg;
  reg [3:0] t_job_reg;
  reg [3:0] t_dead_reg;

  wire dctl_issue = dctl_valid && dctl_ready;
  wire oldest_dead = t_dead_reg[0] || (kill_valid && !t_free_reg[0] && (t_job_reg[0] == kill_job));
  wire retire_now = t_valid_reg[0] && retire;

  assign dctl_done = retire_now && !oldest_dead;
  assign dctl_err  = dctl_done && dctl_err_in;

  reg [3:0] n_valid;
  reg [3:0] n_free;
  reg [3:0] n_job;
  reg [3:0] n_dead;
  integer t;

  always @(*) begin
    n_valid = t_valid_reg;
    n_free  = t_free_reg;
    n_job   = t_job_reg;
    n_dead  = t_dead_reg;
    if (retire_now) begin
      n_valid = {1'b0, n_valid[3:1]};
      n_free  = {1'b0, n_free[3:1]};
      n_job   = {1'b0, n_job[3:1]};
      n_dead  = {1'b0, n_dead[3:1]};
    end
    for (t = 3; t >= 0; t = t - 1) begin
      if (dctl_issue && !n_valid[t] && ((t == 0) || n_valid[t-1])) begin
        n_valid[t] = 1'b1;
        n_free[t]  = head_free;
        n_job[t]   = head_job;
        n_dead[t]  = 1'b0;
      end
    end
    for (t = 0; t < 4; t = t + 1) begin
      if (kill_valid && n_valid[t] && !n_free[t] && (n_job[t] == kill_job)) begin
        n_dead[t] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      t_valid_reg <= 4'd0;
      t_dead_reg  <= 4'd0;
    end else begin
      t_valid_reg <= n_valid;
      t_dead_reg  <= n_dead;
    end
    t_free_reg <= n_free;
    t_job_reg  <= n_job;
  end

  always @(*) begin
    if (!rst) begin
      assume (!dctl_issue || !t_valid_reg[3]);
    end
  end

  // ==========================================================================
  // Jobs, each running from its index to its own completion write
  // ==========================================================================
  reg [1:0] job_state_reg[0:1];
  reg [AW-1:0] job_cq_reg[0:1];
  reg [1:0] job_phase_reg;
  reg [`BXM_TAG_W-1:0] job_tag_reg[0:1];
  reg [1:0] cpl_issued_reg;

  genvar j;
  generate
    for (j = 0; j < 2; j = j + 1) begin : g_job
      wire [1:0] state = job_state_reg[j];
      wire kill_me = kill_valid && (kill_job == j);
      wire cpl_start = (state == J_RUN) && !killing_reg[j] && !kill_me && cpl_go[j];
      reg [`BXM_DOUT_W-1:0] cpl_uop;

      always @(*) begin
        cpl_uop                  = {`BXM_DOUT_W{1'b0}};
        cpl_uop[`BXM_DOUT_JOB]   = j;
        cpl_uop[`BXM_DOUT_KIND]  = `BXM_DOUT_CPL;
        cpl_uop[`BXM_DOUT_ADDR]  = job_cq_reg[j];
        cpl_uop[`BXM_DOUT_BYTES] = `BXM_CPL_BYTES;
      end

      assign job_idle[j] = (state == J_IDLE);
      assign job_active[j] = (state != J_IDLE);
      assign job_push_valid[j] = (state == J_PUSH);
      assign job_push_uop[j*`BXM_DOUT_W+:`BXM_DOUT_W] = cpl_uop;
      assign job_push_cls[j*2+:2] = `BXM_WCLS_CPL;
      assign job_cpl_image[j*96+:96] = {
        job_free_bits[95:48],
        job_free_bits[47:32],
        7'd0,
        job_phase_reg[j],
        job_free_bits[23:16],
        job_tag_reg[j]
      };

      always @(posedge clk) begin
        if (rst) begin
          job_state_reg[j] <= J_IDLE;
          cpl_issued_reg[j] <= 1'b0;
          killing_reg[j] <= 1'b0;
        end else begin
          case (state)
            J_IDLE: begin
              if (assign_valid[j]) begin
                job_state_reg[j] <= J_RUN;
              end
            end
            J_RUN: begin
              if (cpl_start) begin
                job_state_reg[j] <= J_PUSH;
              end
            end
            J_PUSH: begin
              if (job_push_ready[j]) begin
                job_state_reg[j] <= J_WAIT;
              end
            end
            default: begin
              if (done_valid && (done_job == j) && (done_cls == `BXM_WCLS_CPL)) begin
                job_state_reg[j] <= J_IDLE;
              end
            end
          endcase

          cpl_issued_reg[j] <= (state == J_WAIT) && (cpl_issued_reg[j] || (dctl_issue && !head_free && (head_job == j))) &&
              !(done_valid && (done_job == j) && (done_cls == `BXM_WCLS_CPL));

          if (kill_me) begin
            killing_reg[j] <= 1'b1;
          end else if (kill_end[j]) begin
            killing_reg[j] <= 1'b0;
          end
        end

        if (assign_valid[j]) begin
          job_cq_reg[j]    <= dec_cq_addr;
          job_phase_reg[j] <= dec_phase;
          job_tag_reg[j]   <= dec_tag;
          job_ring_reg[j]  <= dec_ring;
        end
      end
    end
  endgenerate

  // A kill names a running job that has not yet pushed its completion
  wire [1:0] kill_state = (kill_job == 1'b1) ? job_state_reg[1] : job_state_reg[0];

  always @(*) begin
    if (!rst) begin
      assume (!kill_valid || ((kill_state == J_RUN) && !killing_reg[kill_job]));
    end
  end

  // ==========================================================================
  // Watched ring entry
  // ==========================================================================
  // One ring entry, chosen freely at reset, is followed from its doorbell
  // through its fetch to the write of its completion.
  reg [1:0] watch_state_reg;
  reg watch_phase_reg;
  reg [`BXM_TAG_W-1:0] watch_tag_reg;
  reg watch_err_reg;

  wire [1:0] ring_w = watch_ring_reg;
  wire [IW-1:0] index_w = {{(IW - 2) {1'b0}}, watch_index_reg};
  wire [IW-1:0] mask_w = mask[ring_w];
  wire [IW-1:0] tail_w = ring_tail[ring_w*IW+:IW];
  wire [IW-1:0] head_w = ring_head[ring_w*IW+:IW];
  wire [IW-1:0] step_w = step[ring_w];
  wire [AW-1:0] cmd_addr_w = base_reg[ring_w*AW+:AW] + {{(AW - IW - 6) {1'b0}}, index_w, 6'd0};
  wire [AW-1:0] cpl_addr_w = cq_reg[ring_w*AW+:AW] + {{(AW - IW - 4) {1'b0}}, index_w, 4'd0};
  wire posted_now = (((index_w - tail_w) & mask_w) < step_w);
  wire in_ring_w = (((index_w - head_w) & mask_w) < ((tail_w - head_w) & mask_w));
  wire fetch_start_w = f_req_valid && f_req_ready && (f_req_addr == cmd_addr_w);
  wire cpl_issue = dctl_issue && (head_cls == `BXM_WCLS_CPL);
  wire cpl_issue_w = cpl_issue && (dctl_uop[`BXM_DOUT_ADDR] == cpl_addr_w);

  always @(*) begin
    if (!rst) begin
      assume ((index_w & ~mask_w) == {IW{1'b0}});
      assume (f_rsp_data[31:18] == 14'd0);
      assume (!posted_now || (watch_state_reg == W_FREE));
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      watch_state_reg <= W_FREE;
      watch_phase_reg <= 1'b0;
    end else begin
      case (watch_state_reg)
        W_FREE: begin
          if (posted_now) begin
            watch_state_reg <= W_POSTED;
            watch_phase_reg <= !watch_phase_reg;
          end
        end
        W_POSTED: begin
          if (fetch_start_w) begin
            watch_state_reg <= W_FETCHING;
            watch_err_reg   <= 1'b0;
          end
        end
        W_FETCHING: begin
          if (f_rsp_valid) begin
            if (f_beat_reg == 3'd0) begin
              watch_tag_reg <= f_rsp_data[31:16];
            end
            if (f_rsp_err) begin
              watch_err_reg <= 1'b1;
            end
            if (f_rsp_last) begin
              watch_state_reg <= W_FETCHED;
            end
          end
        end
        default: begin
          if (cpl_issue_w) begin
            watch_state_reg <= W_FREE;
          end
        end
      endcase
    end
  end

  wire [`BXM_TAG_W-1:0] want_tag = watch_err_reg ? {`BXM_TAG_W{1'b0}} : watch_tag_reg;

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Fetched exactly once, and only after its doorbell
  a_fetch_posted :
  assert property (@(posedge clk) rst || !fetch_start_w || (watch_state_reg == W_POSTED));

  a_pending_posted :
  assert property (@(posedge clk) rst ||
      (in_ring_w == ((watch_state_reg == W_POSTED) || (watch_state_reg == W_FETCHING))));

  // One completion, at the entry of its own index, with its phase and tag
  a_cpl_once :
  assert property (@(posedge clk) rst || !cpl_issue_w || (watch_state_reg == W_FETCHED));

  a_cpl_phase :
  assert property (@(posedge clk) rst || !cpl_issue_w || (dctl_data[24] == watch_phase_reg));

  a_cpl_tag :
  assert property (@(posedge clk) rst || !cpl_issue_w || (dctl_data[15:0] == want_tag));

  a_cpl_noise :
  assert property (@(posedge clk) rst || !cpl_issue_w || !head_free || (dctl_data[47:32] == 16'd0));


  // ==========================================================================
  // Design state against the model, which makes the proof inductive
  // ==========================================================================
  localparam [1:0] F_IDLE = 2'd0, F_REQ = 2'd1, F_RSP = 2'd2, F_OUT = 2'd3;
  localparam [2:0] C_IDLE = 3'd0, C_PASS = 3'd6;

  // Fetch
  wire [      1:0] f_state = u_fetch.state_reg;
  wire [      1:0] f_ring = u_fetch.ring_reg;
  wire [   AW-1:0] f_addr = u_fetch.addr_reg;
  wire [   AW-1:0] f_cq = u_fetch.cq_addr_reg;
  wire             f_cmd_phase = u_fetch.cmd_phase_reg;
  wire [RINGS-1:0] f_phase = u_fetch.phase_reg;
  wire             f_beat = u_fetch.beat_reg;
  wire             f_err = u_fetch.err_reg;
  wire [     15:0] f_tag = u_fetch.cmd_reg[31:16];
  wire [   IW-1:0] head_f = ring_head[f_ring*IW+:IW];
  wire [   IW-1:0] mask_f = mask[f_ring];
  wire [   IW-1:0] last_f = (head_f - 1'b1) & mask_f;
  wire [   AW-1:0] slot_addr_f = base_reg[f_ring*AW+:AW] + {{(AW - IW - 6) {1'b0}}, head_f, 6'd0};
  wire [   AW-1:0] slot_cq_f = cq_reg[f_ring*AW+:AW] + {{(AW - IW - 4) {1'b0}}, head_f, 4'd0};
  wire [   AW-1:0] last_cq_f = cq_reg[f_ring*AW+:AW] + {{(AW - IW - 4) {1'b0}}, last_f, 4'd0};
  wire             f_busy = (f_state == F_REQ) || (f_state == F_RSP);
  wire             f_watch = (f_ring == ring_w) && (head_f == index_w);
  wire [      2:0] c_state = u_check.state_reg;

  reg              rings_ok;

  always @(*) begin
    rings_ok = 1'b1;
    for (r = 0; r < RINGS; r = r + 1) begin
      if (((ring_head[r*IW+:IW] & ~mask[r]) != {IW{1'b0}}) || ((ring_tail[r*IW+:IW] & ~mask[r]) != {IW{1'b0}})) begin
        rings_ok = 1'b0;
      end
    end
  end

  // Rejected commands
  localparam PW = $clog2(DEPTH);
  wire    [PW:0] rj_wr = u_reject.wr_ptr_reg;
  wire    [PW:0] rj_sent = u_reject.sent_ptr_reg;
  wire    [PW:0] rj_issue = u_reject.issue_ptr_reg;
  wire    [PW:0] rj_rd = u_reject.rd_ptr_reg;
  wire    [PW:0] rj_held = rj_wr - rj_rd;
  wire    [PW:0] rj_queued = rj_sent - rj_issue;
  wire    [PW:0] rj_flight = rj_issue - rj_rd;
  wire    [PW:0] rj_unissued = rj_wr - rj_issue;

  reg     [ 2:0] rj_hold_w;
  reg            rj_fields_ok;
  integer        e;

  generate
    genvar entry;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_reject
      wire [AW-1:0] cq = u_reject.cq_addr_reg[entry];
      wire          phase = u_reject.phase_reg[entry];
      wire [  15:0] tag = u_reject.tag_reg[entry];
      wire [PW-1:0] offset = entry[PW-1:0] - rj_issue[PW-1:0];
      wire          unissued = ({1'b0, offset} < rj_unissued);
    end
  endgenerate

  always @(*) begin
    rj_hold_w    = 3'd0;
    rj_fields_ok = 1'b1;
    if (g_reject[0].unissued && (g_reject[0].cq == cpl_addr_w)) begin
      rj_hold_w = rj_hold_w + 3'd1;
      if ((g_reject[0].phase != watch_phase_reg) || (g_reject[0].tag != want_tag)) begin
        rj_fields_ok = 1'b0;
      end
    end
    if (g_reject[1].unissued && (g_reject[1].cq == cpl_addr_w)) begin
      rj_hold_w = rj_hold_w + 3'd1;
      if ((g_reject[1].phase != watch_phase_reg) || (g_reject[1].tag != want_tag)) begin
        rj_fields_ok = 1'b0;
      end
    end
  end

  // Control queue, pending entries and the tracker of issued ones
  wire [1:0] q_count = u_ctl.u_q_dctl.count_reg;
  wire q_rd = u_ctl.u_q_dctl.rd_ptr_reg;
  wire q_wr = u_ctl.u_q_dctl.wr_ptr_reg;
  wire [1:0] q_job = u_ctl.u_q_dctl.job_reg;
  wire [1:0] q_free = u_ctl.u_q_dctl.free_reg;
  wire [1:0] q_killed = u_ctl.u_q_dctl.killed_reg;
  wire [`BXM_DOUT_W-1:0] q_data0 = u_ctl.u_q_dctl.data_reg[0];
  wire [`BXM_DOUT_W-1:0] q_data1 = u_ctl.u_q_dctl.data_reg[1];
  wire [1:0] q_cls0 = u_ctl.u_q_dctl.cls_reg[0];
  wire [1:0] q_cls1 = u_ctl.u_q_dctl.cls_reg[1];
  wire [2:0] t_count = u_ctl.u_q_dctl.t_count_reg;
  wire [3:0] t_free = u_ctl.u_q_dctl.t_free_reg;
  wire [3:0] t_job = u_ctl.u_q_dctl.t_job_reg;
  wire [3:0] t_dead = u_ctl.u_q_dctl.t_dead_reg;
  wire [3:0] t_done = u_ctl.u_q_dctl.t_done_reg;
  wire [1:0] t_cls0 = u_ctl.u_q_dctl.t_cls_reg[0];
  wire [1:0] t_cls1 = u_ctl.u_q_dctl.t_cls_reg[1];
  wire [1:0] t_cls2 = u_ctl.u_q_dctl.t_cls_reg[2];
  wire [1:0] t_cls3 = u_ctl.u_q_dctl.t_cls_reg[3];

  // Pending entries in queue order
  wire p0_valid = (q_count != 2'd0);
  wire p1_valid = (q_count == 2'd2);
  wire p0_slot = q_rd;
  wire p1_slot = !q_rd;
  wire p0_free = p0_slot ? q_free[1] : q_free[0];
  wire p1_free = p1_slot ? q_free[1] : q_free[0];
  wire p0_job = p0_slot ? q_job[1] : q_job[0];
  wire p1_job = p1_slot ? q_job[1] : q_job[0];
  wire p0_killed = p0_slot ? q_killed[1] : q_killed[0];
  wire p1_killed = p1_slot ? q_killed[1] : q_killed[0];
  wire [1:0] p0_cls = p0_slot ? q_cls1 : q_cls0;
  wire [1:0] p1_cls = p1_slot ? q_cls1 : q_cls0;
  wire [AW-1:0] p0_addr = p0_slot ? q_data1[`BXM_DOUT_ADDR] : q_data0[`BXM_DOUT_ADDR];
  wire [AW-1:0] p1_addr = p1_slot ? q_data1[`BXM_DOUT_ADDR] : q_data0[`BXM_DOUT_ADDR];
  wire [1:0] p0_kind = p0_slot ? q_data1[`BXM_DOUT_KIND] : q_data0[`BXM_DOUT_KIND];
  wire [1:0] p1_kind = p1_slot ? q_data1[`BXM_DOUT_KIND] : q_data0[`BXM_DOUT_KIND];
  wire p0_reject = p0_valid && p0_free;
  wire p1_reject = p1_valid && p1_free;
  wire [PW-1:0] p0_index = rj_issue[PW-1:0];
  wire [PW-1:0] p1_index = rj_issue[PW-1:0] + {{(PW - 1) {1'b0}}, p0_reject};
  wire [AW-1:0] p0_reject_cq = p0_index ? g_reject[1].cq : g_reject[0].cq;
  wire [AW-1:0] p1_reject_cq = p1_index ? g_reject[1].cq : g_reject[0].cq;

  wire pending_count = (q_count <= 2'd2) && (q_wr == (q_rd ^ q_count[0]));
  wire pending_rejects = ({{(PW - 1) {1'b0}}, p0_reject} + {{(PW - 1) {1'b0}}, p1_reject} == rj_queued);
  wire pending_kinds = (!p0_valid || (!p0_killed && (p0_cls == `BXM_WCLS_CPL) && (p0_kind == `BXM_DOUT_CPL))) &&
      (!p1_valid || (!p1_killed && (p1_cls == `BXM_WCLS_CPL) && (p1_kind == `BXM_DOUT_CPL)));
  wire pending_addr = (!p0_reject || (p0_addr == p0_reject_cq)) && (!p1_reject || (p1_addr == p1_reject_cq));
  wire pending_ok = pending_count && pending_rejects && pending_kinds && pending_addr;

  // Tracker entries match the bus model, none of them dead
  reg tracker_ok;
  reg [2:0] t_rejects;

  always @(*) begin
    tracker_ok = (t_count <= 3'd4) && ((t_dead & ~(4'b1111 << t_count)) == 4'd0) &&
        ((t_done & ~(4'b1111 << t_count)) == 4'd0) &&
        (t_valid_reg == ~(4'b1111 << t_count)) && (t_dead_reg == 4'd0) &&
        (t_cls0 == `BXM_WCLS_CPL || t_count < 3'd1) && (t_cls1 == `BXM_WCLS_CPL || t_count < 3'd2) &&
        (t_cls2 == `BXM_WCLS_CPL || t_count < 3'd3) && (t_cls3 == `BXM_WCLS_CPL || t_count < 3'd4);
    t_rejects = 3'd0;
    for (t = 0; t < 4; t = t + 1) begin
      if (t < t_count) begin
        if ((t_free[t] != t_free_reg[t]) || (!t_free[t] && (t_job[t] != t_job_reg[t]))) begin
          tracker_ok = 1'b0;
        end
        if (t_free[t]) begin
          t_rejects = t_rejects + 3'd1;
        end
      end
    end
  end

  // Each job's completion is in exactly one place until it is answered
  wire [1:0] job_waiting = {
    (job_state_reg[1] == J_WAIT) && !cpl_issued_reg[1],
    (job_state_reg[0] == J_WAIT) && !cpl_issued_reg[0]
  };
  wire [1:0] job_flying = {
    (job_state_reg[1] == J_WAIT) && cpl_issued_reg[1],
    (job_state_reg[0] == J_WAIT) && cpl_issued_reg[0]
  };
  wire p0_job_entry = p0_valid && !p0_free;
  wire p1_job_entry = p1_valid && !p1_free;

  reg [1:0] job_ok;
  reg [2:0] job_hold_w;
  reg [2:0] queued_of[0:1];
  reg [2:0] flying_of[0:1];
  integer jj;

  always @(*) begin
    job_hold_w = 3'd0;
    for (jj = 0; jj < 2; jj = jj + 1) begin
      queued_of[jj] = {2'd0, p0_job_entry && (p0_job == jj)} + {2'd0, p1_job_entry && (p1_job == jj)};
      flying_of[jj] = 3'd0;
      for (t = 0; t < 4; t = t + 1) begin
        if ((t < t_count) && !t_free[t] && (t_job[t] == jj)) begin
          flying_of[jj] = flying_of[jj] + 3'd1;
        end
      end
      job_ok[jj] = (queued_of[jj] == {2'd0, job_waiting[jj]}) && (flying_of[jj] == {2'd0, job_flying[jj]}) &&
          ((job_state_reg[jj] == J_WAIT) || !cpl_issued_reg[jj]) &&
          ((job_state_reg[jj] == J_RUN) || !killing_reg[jj]);
      if ((job_state_reg[jj] != J_IDLE) && !job_flying[jj] && (job_cq_reg[jj] == cpl_addr_w)) begin
        job_hold_w = job_hold_w + 3'd1;
        if ((job_phase_reg[jj] != watch_phase_reg) || (job_tag_reg[jj] != want_tag)) begin
          job_ok[jj] = 1'b0;
        end
      end
    end
    if (p0_job_entry && (p0_addr != (p0_job ? job_cq_reg[1] : job_cq_reg[0]))) begin
      job_ok = 2'b00;
    end
    if (p1_job_entry && (p1_addr != (p1_job ? job_cq_reg[1] : job_cq_reg[0]))) begin
      job_ok = 2'b00;
    end
  end

  wire [IW-1:0] tail_of_f = ring_tail[f_ring*IW+:IW];
  wire f_tag_w_ok = (watch_tag_reg[15:2] == 14'd0);

  // Front end holders of the watched entry
  wire fetch_hold_w = (f_state == F_OUT) && (f_cq == cpl_addr_w);
  wire dec_hold_w = dec_valid && (dec_cq_addr == cpl_addr_w);
  wire [2:0] holders_w = {2'd0, fetch_hold_w} + {2'd0, dec_hold_w} + rj_hold_w + job_hold_w;

  wire front_beat = (f_open_reg == (f_state == F_RSP)) && (!f_open_reg || (f_beat_reg == {2'd0, f_beat})) &&
      ((f_state != F_REQ) || (!f_beat && !f_err));
  wire front_busy = !f_busy || ((f_addr == slot_addr_f) && (f_cq == slot_cq_f) &&
      (f_cmd_phase == f_phase[f_ring]) && (((tail_of_f - head_f) & mask_f) != {IW{1'b0}}));
  wire front_out = (f_state != F_OUT) || ((f_cq == last_cq_f) &&
      (f_cmd_phase == (f_phase[f_ring] ^ (head_f == {IW{1'b0}}))) && (mask_f != {IW{1'b0}}));
  wire front_empty = ((f_state == F_IDLE) || (!dec_valid && (c_state == C_IDLE))) &&
      ((c_state == C_IDLE) || dec_valid);
  wire front_ring = !dec_valid || (dec_cq_addr[39:38] == dec_ring);
  wire front_ok = front_beat && front_busy && front_out && front_empty && front_ring;

  wire watch_fetching = ((watch_state_reg == W_FETCHING) == (f_open_reg && f_watch)) &&
      (!(f_busy && f_watch) || (watch_state_reg == W_POSTED) || (watch_state_reg == W_FETCHING)) &&
      ((watch_state_reg != W_FETCHING) || (f_cmd_phase == watch_phase_reg)) &&
      ((watch_state_reg != W_FETCHING) || !f_beat || ((f_tag == watch_tag_reg) && (f_err == watch_err_reg))) &&
      ((watch_state_reg != W_FETCHING) || f_beat || (!watch_err_reg && !f_err));
  wire watch_front = (!fetch_hold_w || ((f_tag == watch_tag_reg) && (f_err == watch_err_reg) &&
                                        (f_cmd_phase == watch_phase_reg))) &&
      (!dec_hold_w || ((dec_tag == want_tag) && (dec_phase == watch_phase_reg)));
  wire watch_phase = ((watch_state_reg == W_POSTED) || (watch_state_reg == W_FETCHING)) ?
      (watch_phase_reg == (f_phase[ring_w] ^ (index_w < head_w))) :
      (f_phase[ring_w] == (watch_phase_reg ^ (index_w >= head_w)));
  wire watch_holders = (watch_state_reg == W_FETCHED) ? (holders_w == 3'd1) : (holders_w == 3'd0);
  wire watch_tag = !((watch_state_reg == W_FETCHED) || ((watch_state_reg == W_FETCHING) && f_beat)) || f_tag_w_ok;
  wire watch_ok = watch_fetching && watch_front && watch_phase && watch_holders && watch_tag && rj_fields_ok;

  a_state_front :
  assert property (@(posedge clk) rst || (rings_ok && front_ok));

  a_state_reject :
  assert property (@(posedge clk) rst || ((rj_held <= DEPTH) && (rj_flight <= rj_held) &&
      (rj_queued <= rj_held - rj_flight) && ({1'b0, rj_flight} == {1'b0, t_rejects})));

  a_state_queue :
  assert property (@(posedge clk) rst || (pending_ok && tracker_ok));

  a_state_jobs :
  assert property (@(posedge clk) rst || (job_ok == 2'b11));

  a_state_watch :
  assert property (@(posedge clk) rst || watch_ok);

  // ==========================================================================
  // Spacing of verdicts
  // ==========================================================================
  // After a verdict is taken the next command still has to be fetched,
  // decoded and checked, so verdicts are at least V_GAP cycles apart.
  reg  [3:0] verdict_since_reg;

  wire       verdict_take = (reject_valid && reject_ready) || (pass_valid && pass_ready);
  wire       verdict_offer = reject_valid || pass_valid;

  always @(posedge clk) begin
    if (rst) begin
      verdict_since_reg <= 4'hF;
    end else if (verdict_take) begin
      verdict_since_reg <= 4'd1;
    end else if (verdict_since_reg != 4'hF) begin
      verdict_since_reg <= verdict_since_reg + 4'd1;
    end
  end

  wire [3:0] since_floor = (c_state != C_IDLE) ? V_GAP :
      dec_valid ? V_GAP - 1 : (f_state == F_OUT) ? V_GAP - 2 :
      (f_state == F_RSP) ? V_GAP - 3 : (f_state == F_REQ) ? V_GAP - 4 : 4'd1;

  a_state_verdict_gap :
  assert property (@(posedge clk) rst || (verdict_since_reg >= since_floor));

  a_verdict_gap :
  assert property (@(posedge clk) rst || !verdict_offer || (verdict_since_reg >= V_GAP));

`ifdef BXM_FORMAL_PROGRESS
  // ==========================================================================
  // Verdict within its bound
  // ==========================================================================
  // The constant port takes a request within C_BOUND waiting cycles and
  // answers within C_BOUND cycles. Cycles in which the command's slot is
  // being loaded do not count, so a held command restarts from its slot test.
  localparam [2:0] C_SLOT = 3'd1, C_CREQ = 3'd2, C_CRSP = 3'd3, C_EVAL = 3'd4, C_REJECT = 3'd5;

  reg  [3:0] c_hold_reg;
  reg  [3:0] c_wait_reg;
  reg  [7:0] verdict_age_reg;

  wire       verdict = (c_state == C_REJECT) || (c_state == C_PASS);
  wire       slot_held = dec_valid && (c_state == C_SLOT) && slot_block[dec_slot];

  always @(posedge clk) begin
    if (rst) begin
      c_hold_reg      <= 4'd0;
      c_wait_reg      <= 4'd0;
      verdict_age_reg <= 8'd0;
    end else begin
      c_hold_reg <= (c_req_valid && !c_req_ready) ? c_hold_reg + 4'd1 : 4'd0;
      c_wait_reg <= (c_open_reg && !c_rsp_valid) ? c_wait_reg + 4'd1 : 4'd0;
      if (fetch_hold_w) begin
        verdict_age_reg <= 8'd1;
      end else if (slot_held) begin
        verdict_age_reg <= 8'd2;
      end else if (dec_hold_w && !verdict) begin
        verdict_age_reg <= verdict_age_reg + 8'd1;
      end
    end
  end

  always @(*) begin
    if (!rst) begin
      assume (!(c_req_valid && !c_req_ready && (c_hold_reg == C_BOUND)));
      assume (!(c_open_reg && !c_rsp_valid && (c_wait_reg == C_BOUND)));
    end
  end

  wire [7:0] verdict_limit = 8'd5 + 8'd2 * C_BOUND;
  wire [7:0] age = verdict_age_reg;
  wire front_age =
      (c_open_reg == (c_state == C_CRSP)) && (c_hold_reg <= C_BOUND) && (c_wait_reg <= C_BOUND) &&
      ((c_state == C_CREQ) || (c_hold_reg == 4'd0)) && ((c_state == C_CRSP) || (c_wait_reg == 4'd0)) &&
      (!dec_hold_w || verdict ||
       ((c_state == C_IDLE) && (age == 8'd1)) || ((c_state == C_SLOT) && (age == 8'd2)) ||
       ((c_state == C_CREQ) && (age == 8'd3 + {4'd0, c_hold_reg})) ||
       ((c_state == C_CRSP) && (age <= 8'd4 + C_BOUND + {4'd0, c_wait_reg})) ||
       ((c_state == C_EVAL) && (age <= 8'd5 + 8'd2 * C_BOUND)));

  a_state_verdict_age :
  assert property (@(posedge clk) rst || front_age);

  // A fetched command has its verdict at most 6 + 2 C_BOUND cycles after it
  // leaves the fetch, the cycle after its last beat
  a_verdict_bound :
  assert property (@(posedge clk) rst || !dec_hold_w || verdict || (age <= verdict_limit));
`endif

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_reject_done :
  cover property (@(posedge clk) !rst && cpl_issue_w && head_free);

  c_job_done :
  cover property (@(posedge clk) !rst && cpl_issue_w && !head_free);

  c_ring_wrap :
  cover property (@(posedge clk) !rst && !f_phase[ring_w] && (watch_state_reg == W_POSTED));

  wire unused_ports = ^{
    f_req_bytes, fetch_idle, check_hold_valid, check_hold_slot, c_req_addr, rej_idle,
    dec_op, dec_barrier, dec_galois, dec_addr_a, dec_addr_b, dec_uses, pass_psid, pass_logn,
    pass_limbs, pass_nb, cpl_valid, cpl_ring, err_count_valid, err_count_code, dctl_data
  };

endmodule
