// ============================================================================
// bxm_cmd_queue.v : in-order micro-op queue with completion tracker
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_cmd_defs.vh"

module bxm_cmd_queue #(
    parameter PW     = 96,
    parameter DEPTH  = 4,
    parameter TDEPTH = 8,
    parameter BUMP   = 1
) (
    input  wire                  clk,
    input  wire                  rst,
    // Push from the program generator or a job
    input  wire                  push_valid,
    output wire                  push_ready,
    input  wire                  push_job,
    input  wire                  push_free,
    input  wire [        PW-1:0] push_data,
    input  wire [`BXM_SBT_W-1:0] push_sbt,
    input  wire [           1:0] push_cls,
    // Kill bus
    input  wire                  kill_valid,
    input  wire                  kill_job,
    // Issue gate and scoreboard check of the head
    input  wire [           1:0] issue_enable,
    output wire                  sb_hold,
    output wire                  sb_job,
    output wire [`BXM_SBT_W-1:0] sb_tag,
    input  wire                  sb_ok,
    // Unit side
    output wire                  uop_valid,
    input  wire                  uop_ready,
    output wire [        PW-1:0] uop,
    output wire                  head_job,
    output wire                  head_free,
    output wire [           1:0] head_cls,
    input  wire                  unit_done,
    // Events
    output wire                  issued,
    output wire                  issued_job,
    output wire                  done_valid,
    output wire                  done_job,
    output wire                  done_free,
    output wire [           1:0] done_cls,
    // Completed entries held for the scoreboard
    output wire                  bump_valid,
    output wire                  bump_job,
    output wire [`BXM_SBT_W-1:0] bump_sbt,
    input  wire                  bump_ack
);

  localparam AW = (DEPTH <= 2) ? 1 : $clog2(DEPTH);
  localparam TW = $clog2(TDEPTH + 1);
  localparam IW = $clog2(TDEPTH);
  localparam integer LAST_I = DEPTH - 1;
  localparam [AW-1:0] LAST_V = LAST_I[AW-1:0];
  localparam integer DEPTH_I = DEPTH;
  localparam integer TDEPTH_I = TDEPTH;
  localparam [AW:0] DEPTH_V = DEPTH_I[AW:0];
  localparam [TW-1:0] TDEPTH_V = TDEPTH_I[TW-1:0];

  // ==========================================================================
  // Pending entries
  // ==========================================================================
  reg [PW-1:0] data_reg[0:DEPTH-1];
  reg [`BXM_SBT_W-1:0] sbt_reg[0:DEPTH-1];
  reg [1:0] cls_reg[0:DEPTH-1];
  reg [DEPTH-1:0] job_reg;
  reg [DEPTH-1:0] free_reg;
  reg [DEPTH-1:0] killed_reg;
  reg [AW-1:0] wr_ptr_reg;
  reg [AW-1:0] rd_ptr_reg;
  reg [AW:0] count_reg;
  reg seen_reg;
  reg offered_reg;
  reg room_reg;
  reg check_job_reg;
  reg [`BXM_SBT_W-1:0] check_tag_reg;

  // ==========================================================================
  // Tracker of issued entries, oldest at index 0
  // ==========================================================================
  // With BUMP set, a completed entry stays until the scoreboard has taken its
  // tag, so the tracker depth also bounds the completions waiting there.
  reg [`BXM_SBT_W-1:0] t_sbt_reg[0:TDEPTH-1];
  reg [1:0] t_cls_reg[0:TDEPTH-1];
  reg [TDEPTH-1:0] t_job_reg;
  reg [TDEPTH-1:0] t_free_reg;
  reg [TDEPTH-1:0] t_dead_reg;
  reg [TDEPTH-1:0] t_done_reg;
  reg [TW-1:0] t_count_reg;

  reg [`BXM_SBT_W-1:0] t_sbt_next[0:TDEPTH-1];
  reg [1:0] t_cls_next[0:TDEPTH-1];
  reg [TDEPTH-1:0] t_job_next;
  reg [TDEPTH-1:0] t_free_next;
  reg [TDEPTH-1:0] t_dead_next;
  reg [TDEPTH-1:0] t_done_next;
  reg [TW-1:0] t_count_next;

  wire head_valid = (count_reg != {(AW + 1) {1'b0}});
  wire head_killed = killed_reg[rd_ptr_reg];
  wire head_job_w = job_reg[rd_ptr_reg];
  wire head_free_w = free_reg[rd_ptr_reg];
  wire kill_head = kill_valid && (kill_job == head_job_w) && !head_free_w;
  wire track_room = (t_count_reg != TDEPTH_V);

  // An offered micro-op is withdrawn in the cycle that kills its job, because
  // the unit would take it after its own kill handling and run it. The issue
  // gate only holds back new offers. An entry without a job (free) is never
  // killed or gated.
  assign uop_valid = head_valid && !head_killed && !kill_head && seen_reg && sb_ok &&
      (issue_enable[head_job_w] || offered_reg || head_free_w) && track_room;
  assign uop = data_reg[rd_ptr_reg];
  assign head_job = head_job_w;
  assign head_free = head_free_w;
  assign head_cls = cls_reg[rd_ptr_reg];
  assign sb_hold = seen_reg;
  assign sb_job = check_job_reg;
  assign sb_tag = check_tag_reg;
  assign push_ready = room_reg;

  wire issue = uop_valid && uop_ready;
  wire drop = head_valid && head_killed;
  wire pop = issue || drop;
  wire push = push_valid && room_reg;
  wire [AW:0] count_next = count_reg + {{AW{1'b0}}, push} - {{AW{1'b0}}, pop};
  wire [AW-1:0] rd_next = pop ? ((rd_ptr_reg == LAST_V) ? {AW{1'b0}} : rd_ptr_reg + 1'b1) : rd_ptr_reg;

  assign issued     = issue;
  assign issued_job = head_job_w;

  // Oldest live tracker entry
  reg     [IW-1:0] live_index;
  reg              live_found;
  integer          li;
  integer          pi;
  integer          ti;
  integer          si;

  always @(*) begin
    live_index = {IW{1'b0}};
    live_found = 1'b0;
    for (li = TDEPTH - 1; li >= 0; li = li - 1) begin
      if ((li < t_count_reg) && !t_dead_reg[li] && !t_done_reg[li]) begin
        live_index = li[IW-1:0];
        live_found = 1'b1;
      end
    end
  end

  assign done_valid = unit_done && live_found;
  assign done_job = t_job_reg[live_index];
  assign done_free = t_free_reg[live_index];
  assign done_cls = t_cls_reg[live_index];

  assign bump_valid = (BUMP != 0) && (t_count_reg != {TW{1'b0}}) && t_done_reg[0] && !t_dead_reg[0];
  assign bump_job = t_job_reg[0];
  assign bump_sbt = t_sbt_reg[0];

  // Pending pointers and kill marks
  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {AW{1'b0}};
      rd_ptr_reg <= {AW{1'b0}};
      count_reg <= {(AW + 1) {1'b0}};
      room_reg <= 1'b1;
      killed_reg <= {DEPTH{1'b0}};
      seen_reg <= 1'b0;
      offered_reg <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST_V) ? {AW{1'b0}} : wr_ptr_reg + 1'b1;
      end
      rd_ptr_reg <= rd_next;
      count_reg <= count_next;
      room_reg <= (count_next != DEPTH_V);
      seen_reg <= head_valid && !pop;
      offered_reg <= uop_valid && !uop_ready;
      for (pi = 0; pi < DEPTH; pi = pi + 1) begin
        if (push && (wr_ptr_reg == pi[AW-1:0])) begin
          killed_reg[pi] <= kill_valid && (kill_job == push_job) && !push_free;
        end else if (kill_valid && (job_reg[pi] == kill_job) && !free_reg[pi]) begin
          killed_reg[pi] <= 1'b1;
        end
      end
    end
  end

  // The scoreboard reads a copy of the head's job and tag. The copy is taken
  // from the entry that heads the queue in the next cycle, or from the push
  // when that entry is written in this one.
  always @(posedge clk) begin
    if (push && (wr_ptr_reg == rd_next)) begin
      check_job_reg <= push_job;
      check_tag_reg <= push_sbt;
    end else begin
      check_job_reg <= job_reg[rd_next];
      check_tag_reg <= sbt_reg[rd_next];
    end
  end

  // Pending payload, no reset
  always @(posedge clk) begin
    if (push) begin
      data_reg[wr_ptr_reg] <= push_data;
      sbt_reg[wr_ptr_reg]  <= push_sbt;
      cls_reg[wr_ptr_reg]  <= push_cls;
      job_reg[wr_ptr_reg]  <= push_job;
      free_reg[wr_ptr_reg] <= push_free;
    end
  end

  // ==========================================================================
  // Tracker update
  // ==========================================================================
  reg          remove;
  reg [IW-1:0] remove_index;
  reg [IW-1:0] mark_index;
  reg [TW-1:0] kept;

  always @(*) begin
    remove       = 1'b0;
    remove_index = {IW{1'b0}};
    if ((BUMP == 0) && done_valid) begin
      remove       = 1'b1;
      remove_index = live_index;
    end else if ((t_count_reg != {TW{1'b0}}) &&
                 (t_dead_reg[0] || ((BUMP != 0) && t_done_reg[0] && bump_ack))) begin
      remove = 1'b1;
    end

    // Compact over the removed entry
    for (ti = 0; ti < TDEPTH; ti = ti + 1) begin
      if (remove && (ti >= remove_index) && (ti < TDEPTH - 1)) begin
        t_sbt_next[ti]  = t_sbt_reg[ti+1];
        t_cls_next[ti]  = t_cls_reg[ti+1];
        t_job_next[ti]  = t_job_reg[ti+1];
        t_free_next[ti] = t_free_reg[ti+1];
        t_dead_next[ti] = t_dead_reg[ti+1];
        t_done_next[ti] = t_done_reg[ti+1];
      end else begin
        t_sbt_next[ti]  = t_sbt_reg[ti];
        t_cls_next[ti]  = t_cls_reg[ti];
        t_job_next[ti]  = t_job_reg[ti];
        t_free_next[ti] = t_free_reg[ti];
        t_dead_next[ti] = t_dead_reg[ti];
        t_done_next[ti] = t_done_reg[ti];
      end
    end
    kept = t_count_reg - {{(TW - 1) {1'b0}}, remove};

    // Completion mark. The live entry is never the removed one, so it moves
    // down by one when entry 0 leaves.
    mark_index = live_index - {{(IW - 1) {1'b0}}, remove};
    for (ti = 0; ti < TDEPTH; ti = ti + 1) begin
      if ((BUMP != 0) && done_valid && (mark_index == ti[IW-1:0])) begin
        t_done_next[ti] = 1'b1;
      end
    end

    // Append the issued entry
    for (ti = 0; ti < TDEPTH; ti = ti + 1) begin
      if (issue && (kept == ti[TW-1:0])) begin
        t_sbt_next[ti]  = sbt_reg[rd_ptr_reg];
        t_cls_next[ti]  = cls_reg[rd_ptr_reg];
        t_job_next[ti]  = head_job_w;
        t_free_next[ti] = head_free_w;
        t_dead_next[ti] = 1'b0;
        t_done_next[ti] = 1'b0;
      end
    end
    t_count_next = kept + {{(TW - 1) {1'b0}}, issue};

    // Kill marks
    for (ti = 0; ti < TDEPTH; ti = ti + 1) begin
      if (kill_valid && (t_job_next[ti] == kill_job) && !t_free_next[ti]) begin
        t_dead_next[ti] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      t_count_reg <= {TW{1'b0}};
      t_dead_reg  <= {TDEPTH{1'b0}};
      t_done_reg  <= {TDEPTH{1'b0}};
    end else begin
      t_count_reg <= t_count_next;
      t_dead_reg  <= t_dead_next;
      t_done_reg  <= t_done_next;
    end
  end

  always @(posedge clk) begin
    for (si = 0; si < TDEPTH; si = si + 1) begin
      t_sbt_reg[si]  <= t_sbt_next[si];
      t_cls_reg[si]  <= t_cls_next[si];
      t_job_reg[si]  <= t_job_next[si];
      t_free_reg[si] <= t_free_next[si];
    end
  end

endmodule
