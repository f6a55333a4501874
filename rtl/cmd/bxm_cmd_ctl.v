// ============================================================================
// bxm_cmd_ctl.v : control writes, completion events and error counts
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_cmd_defs.vh"

module bxm_cmd_ctl (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         kill_valid,
    input  wire                         kill_job,
    input  wire [                  1:0] job_killing,
    // Jobs
    input  wire [                  1:0] job_push_valid,
    output wire [                  1:0] job_push_ready,
    input  wire [    2*`BXM_DOUT_W-1:0] job_push_uop,
    input  wire [                  3:0] job_push_cls,
    input  wire [               1023:0] job_hdr_image,
    input  wire [                191:0] job_cpl_image,
    input  wire [                 63:0] job_t_now,
    input  wire [2*`BXM_CMD_RING_W-1:0] job_ring,
    input  wire [  2*`BXM_STATUS_W-1:0] job_status,
    output wire                         done_valid,
    output wire                         done_job,
    output wire [                  1:0] done_cls,
    // Rejected commands
    input  wire                         reject_push_valid,
    output wire                         reject_push_ready,
    input  wire [      `BXM_DOUT_W-1:0] reject_push_uop,
    output wire                         reject_issued,
    output wire                         reject_done,
    input  wire [                 31:0] reject_t_now,
    input  wire [                 95:0] reject_cpl_image,
    input  wire [  `BXM_CMD_RING_W-1:0] reject_ring,
    input  wire [    `BXM_STATUS_W-1:0] reject_status,
    // bxm_dma control queue
    output wire                         dctl_valid,
    input  wire                         dctl_ready,
    output wire [      `BXM_DOUT_W-1:0] dctl_uop,
    output wire [                511:0] dctl_data,
    input  wire                         dctl_done,
    input  wire                         dctl_err,
    input  wire                         dma_err_valid,
    input  wire                         dma_err_job,
    output wire                         head_job,
    output wire [                  1:0] head_cls,
    output wire                         head_free,
    // Completion events to bxm_regs
    output wire                         cpl_valid,
    output wire [  `BXM_CMD_RING_W-1:0] cpl_ring,
    output wire                         err_count_valid,
    output wire [    `BXM_STATUS_W-1:0] err_count_code
);

  localparam SW = `BXM_SBT_W;
  localparam DW = `BXM_DOUT_W;

  // ==========================================================================
  // Control queue, round-robin over rejects, job 0 and job 1
  // ==========================================================================
  // A rejected command's completion carries no job, so no kill drops it and
  // no job gate holds it back. A source that has pushed goes last, so a
  // waiting write is passed by at most one write of each other source.
  localparam [2:0] SRC_REJECT = 3'b001, SRC_JOB0 = 3'b010, SRC_JOB1 = 3'b100;

  reg  [2:0] turn_reg;
  reg  [2:0] grant;
  wire [2:0] request = {job_push_valid, reject_push_valid};
  wire       push_ready;

  always @(*) begin
    case (turn_reg)
      SRC_JOB0: begin
        grant = request[1] ? SRC_JOB0 : request[2] ? SRC_JOB1 : request[0] ? SRC_REJECT : 3'b000;
      end
      SRC_JOB1: begin
        grant = request[2] ? SRC_JOB1 : request[0] ? SRC_REJECT : request[1] ? SRC_JOB0 : 3'b000;
      end
      default: begin
        grant = request[0] ? SRC_REJECT : request[1] ? SRC_JOB0 : request[2] ? SRC_JOB1 : 3'b000;
      end
    endcase
  end

  wire push_valid = (request != 3'b000);
  wire push = push_valid && push_ready;
  wire push_free = grant[0];
  wire job_pick = grant[2];
  wire [DW-1:0] push_uop = ({DW{grant[0]}} & reject_push_uop) |
      ({DW{grant[1]}} & job_push_uop[0+:DW]) | ({DW{grant[2]}} & job_push_uop[DW+:DW]);
  wire [   1:0] push_cls = ({2{grant[0]}} & `BXM_WCLS_CPL) |
      ({2{grant[1]}} & job_push_cls[1:0]) | ({2{grant[2]}} & job_push_cls[3:2]);

  always @(posedge clk) begin
    if (rst) begin
      turn_reg <= SRC_REJECT;
    end else if (push) begin
      turn_reg <= {grant[1], grant[0], grant[2]};
    end
  end

  wire          unused_sb_job;
  wire [SW-1:0] unused_sb_tag;
  wire          unused_issued_job;
  wire          unused_sb_hold;
  wire          unused_bump_valid;
  wire          unused_bump_job;
  wire [SW-1:0] unused_bump_sbt;
  wire          issued;
  wire          any_done;
  wire          done_free;

  bxm_cmd_queue #(
      .PW    (DW),
      .DEPTH (2),
      .TDEPTH(4),
      .BUMP  (0)
  ) u_q_dctl (
      .clk         (clk),
      .rst         (rst),
      .push_valid  (push_valid),
      .push_ready  (push_ready),
      .push_job    (job_pick),
      .push_free   (push_free),
      .push_data   (push_uop),
      .push_sbt    ({SW{1'b0}}),
      .push_cls    (push_cls),
      .kill_valid  (kill_valid),
      .kill_job    (kill_job),
      .issue_enable(~job_killing),
      .sb_hold     (unused_sb_hold),
      .sb_job      (unused_sb_job),
      .sb_tag      (unused_sb_tag),
      .sb_ok       (1'b1),
      .uop_valid   (dctl_valid),
      .uop_ready   (dctl_ready),
      .uop         (dctl_uop),
      .head_job    (head_job),
      .head_free   (head_free),
      .head_cls    (head_cls),
      .unit_done   (dctl_done),
      .issued      (issued),
      .issued_job  (unused_issued_job),
      .done_valid  (any_done),
      .done_job    (done_job),
      .done_free   (done_free),
      .done_cls    (done_cls),
      .bump_valid  (unused_bump_valid),
      .bump_job    (unused_bump_job),
      .bump_sbt    (unused_bump_sbt),
      .bump_ack    (1'b0)
  );

  assign reject_push_ready = push_ready && grant[0];
  assign job_push_ready = {push_ready && grant[2], push_ready && grant[1]};
  assign reject_issued = issued && head_free;
  assign reject_done = any_done && done_free;
  assign done_valid = any_done && !done_free;

  // ==========================================================================
  // Inline write data and completion time
  // ==========================================================================
  // T_DONE is taken in the first cycle a completion is offered to bxm_dma and
  // then held, so the payload stays stable until it is accepted. It is put
  // into the image here rather than by the writer of the image, so no path
  // leaves this block and returns to it.
  reg         offer_held_reg;
  reg  [31:0] offer_time_reg;
  wire [31:0] head_t_now = head_free ? reject_t_now : job_t_now[head_job*32+:32];

  always @(posedge clk) begin
    if (rst) begin
      offer_held_reg <= 1'b0;
    end else begin
      offer_held_reg <= dctl_valid && !dctl_ready;
    end
  end

  always @(posedge clk) begin
    if (dctl_valid && !offer_held_reg) begin
      offer_time_reg <= head_t_now;
    end
  end

  wire [31:0] t_done = offer_held_reg ? offer_time_reg : head_t_now;

  assign dctl_data = head_free ? {384'd0, t_done, reject_cpl_image} :
      (head_cls == `BXM_WCLS_HDR) ? job_hdr_image[head_job*512+:512] :
      (head_cls == `BXM_WCLS_CPL) ? {384'd0, t_done, job_cpl_image[head_job*96+:96]} : 512'd0;

  // ==========================================================================
  // Completion events and error counts
  // ==========================================================================
  // The event of a job's completion waits two cycles after the write
  // response, because bxm_dma reports a bus error on it up to two cycles late
  // and it must still be counted as BUS. A rejected command's completion has
  // its error with the response and takes the same delay, so events leave in
  // response order, one per cycle.
  localparam CPL_DELAY = 2;

  reg [CPL_DELAY-1:0] pipe_valid_reg;
  reg [CPL_DELAY-1:0] pipe_bus_reg;
  reg [CPL_DELAY-1:0] pipe_job_reg;
  reg [CPL_DELAY-1:0] pipe_free_reg;
  reg [`BXM_CMD_RING_W-1:0] pipe_ring_reg[0:CPL_DELAY-1];
  reg [`BXM_STATUS_W-1:0] pipe_status_reg[0:CPL_DELAY-1];
  integer p;

  wire cpl_event = any_done && (done_cls == `BXM_WCLS_CPL);
  wire job_err_now = !done_free && dma_err_valid && (dma_err_job == done_job);

  always @(posedge clk) begin
    if (rst) begin
      pipe_valid_reg <= {CPL_DELAY{1'b0}};
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[CPL_DELAY-2:0], cpl_event};
    end
  end

  always @(posedge clk) begin
    pipe_job_reg[0] <= done_job;
    pipe_free_reg[0] <= done_free;
    pipe_ring_reg[0]   <= done_free ? reject_ring : job_ring[done_job*`BXM_CMD_RING_W+:`BXM_CMD_RING_W];
    pipe_status_reg[0] <= done_free ? reject_status : job_status[done_job*`BXM_STATUS_W+:`BXM_STATUS_W];
    pipe_bus_reg[0] <= done_free ? dctl_err : job_err_now;
    for (p = 1; p < CPL_DELAY; p = p + 1) begin
      pipe_job_reg[p] <= pipe_job_reg[p-1];
      pipe_free_reg[p] <= pipe_free_reg[p-1];
      pipe_ring_reg[p] <= pipe_ring_reg[p-1];
      pipe_status_reg[p] <= pipe_status_reg[p-1];
      pipe_bus_reg[p]    <= pipe_bus_reg[p-1] ||
          (!pipe_free_reg[p-1] && dma_err_valid && (dma_err_job == pipe_job_reg[p-1]));
    end
  end

  wire last_job = pipe_job_reg[CPL_DELAY-1];
  wire last_free = pipe_free_reg[CPL_DELAY-1];
  wire bus = pipe_bus_reg[CPL_DELAY-1] ||
      (!last_free && dma_err_valid && (dma_err_job == last_job));
  wire [`BXM_STATUS_W-1:0] status = pipe_status_reg[CPL_DELAY-1];

  assign cpl_valid       = pipe_valid_reg[CPL_DELAY-1];
  assign cpl_ring        = pipe_ring_reg[CPL_DELAY-1];
  assign err_count_valid = cpl_valid && ((status != `BXM_ST_OK) || bus);
  assign err_count_code  = bus ? `BXM_ST_BUS : status;

endmodule
