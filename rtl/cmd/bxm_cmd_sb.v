// ============================================================================
// bxm_cmd_sb.v : versioned scoreboard of completed LP reads and writes
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_cmd_defs.vh"

module bxm_cmd_sb #(
    parameter NQ   = 8,
    parameter LLPS = 128
) (
    input  wire                     clk,
    input  wire                     rst,
    // Fresh region for a job
    input  wire                     clear_valid,
    input  wire                     clear_job,
    // Completed micro-op picked by bxm_cmd_issue, registered there
    input  wire                     pick_valid,
    input  wire                     pick_job,
    // The count update reads the set fields of a tag and leaves the versions
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `BXM_SBT_W-1:0] pick_sbt,
    /* verilator lint_on UNUSEDSIGNAL */
    // Head checks, one per queue
    input  wire [           NQ-1:0] chk_hold,
    input  wire [           NQ-1:0] chk_job,
    input  wire [NQ*`BXM_SBT_W-1:0] chk_sbt,
    output wire [           NQ-1:0] chk_ok
);

  localparam SW = `BXM_SBT_W;
  localparam ENTRIES = 2 * LLPS;
  localparam LW = `BXM_CMD_LLP_W;
  localparam LB = $clog2(LLPS);
  localparam EW = LB + 1;
  localparam CW = `BXM_CMD_CNT_W;
  localparam NW = `BXM_CMD_SETN_W;
  localparam STW = `BXM_CMD_SETS_W;

  // Counts of every entry, job 1 above job 0
  reg [ENTRIES*CW-1:0] wcnt_reg;
  reg [ENTRIES*CW-1:0] rcnt_reg;

  // ==========================================================================
  // Member masks of the picked micro-op
  // ==========================================================================
  wire [LLPS-1:0] s0_mask;
  wire [LLPS-1:0] s1_mask;
  wire [LLPS-1:0] s2_mask;
  wire [LLPS-1:0] d_mask;

  bxm_cmd_set #(
      .LLPS(LLPS)
  ) u_s0 (
      .valid (pick_sbt[`BXM_SBT_S0V]),
      .first (pick_sbt[`BXM_SBT_S0LP]),
      .count (pick_sbt[`BXM_SBT_S0N]),
      .stride(pick_sbt[`BXM_SBT_S0ST]),
      .mask  (s0_mask)
  );
  bxm_cmd_set #(
      .LLPS(LLPS)
  ) u_s1 (
      .valid (pick_sbt[`BXM_SBT_S1V]),
      .first (pick_sbt[`BXM_SBT_S1LP]),
      .count (pick_sbt[`BXM_SBT_S1N]),
      .stride(pick_sbt[`BXM_SBT_S1ST]),
      .mask  (s1_mask)
  );
  bxm_cmd_set #(
      .LLPS(LLPS)
  ) u_s2 (
      .valid (pick_sbt[`BXM_SBT_S2V]),
      .first (pick_sbt[`BXM_SBT_S2LP]),
      .count (4'd1),
      .stride(5'd1),
      .mask  (s2_mask)
  );
  bxm_cmd_set #(
      .LLPS(LLPS)
  ) u_d (
      .valid (pick_sbt[`BXM_SBT_DV]),
      .first (pick_sbt[`BXM_SBT_DLP]),
      .count (pick_sbt[`BXM_SBT_DN]),
      .stride(pick_sbt[`BXM_SBT_DST]),
      .mask  (d_mask)
  );

  // Increments per entry, registered
  reg     [LLPS-1:0] rd_lo_reg;
  reg     [LLPS-1:0] rd_hi_reg;
  reg     [LLPS-1:0] wr_reg;
  reg                inc_valid_reg;
  reg                inc_job_reg;
  integer            m;

  always @(posedge clk) begin
    if (rst) begin
      inc_valid_reg <= 1'b0;
    end else begin
      inc_valid_reg <= pick_valid;
    end
    inc_job_reg <= pick_job;
    for (m = 0; m < LLPS; m = m + 1) begin
      {rd_hi_reg[m], rd_lo_reg[m]} <= {1'b0, s0_mask[m]} + {1'b0, s1_mask[m]} + {1'b0, s2_mask[m]};
      wr_reg[m] <= d_mask[m];
    end
  end

  // ==========================================================================
  // Count update
  // ==========================================================================
  genvar c;
  generate
    for (c = 0; c < ENTRIES; c = c + 1) begin : g_count
      localparam integer LOCAL = c % LLPS;
      localparam [0:0] JOB = (c >= LLPS) ? 1'b1 : 1'b0;
      wire bump = inc_valid_reg && (inc_job_reg == JOB);
      wire [CW-1:0] rd_step = {{(CW - 2) {1'b0}}, rd_hi_reg[LOCAL], rd_lo_reg[LOCAL]};
      wire [CW-1:0] wr_step = {{(CW - 1) {1'b0}}, wr_reg[LOCAL]};

      always @(posedge clk) begin
        if (rst || (clear_valid && (clear_job == JOB))) begin
          wcnt_reg[c*CW+:CW] <= {CW{1'b0}};
          rcnt_reg[c*CW+:CW] <= {CW{1'b0}};
        end else if (bump) begin
          wcnt_reg[c*CW+:CW] <= wcnt_reg[c*CW+:CW] + wr_step;
          rcnt_reg[c*CW+:CW] <= rcnt_reg[c*CW+:CW] + rd_step;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Head checks, one member per cycle
  // ==========================================================================
  // Each queue walks the members of its head's sets in the order S0, S1, S2,
  // D and moves on once a member's count is reached. A reached count stays
  // reached while the micro-op waits, because the later versions of that LP
  // depend on this micro-op, so a member is never checked twice.
  function automatic reached;
    input [CW-1:0] count;
    input [CW-1:0] target;
    reg [CW-1:0] diff;
    begin
      diff    = count - target;
      reached = !diff[CW-1];
    end
  endfunction

  localparam [1:0] SET_S0 = 2'd0, SET_S1 = 2'd1, SET_S2 = 2'd2, SET_D = 2'd3;

  genvar h;
  generate
    for (h = 0; h < NQ; h = h + 1) begin : g_scan
      wire [SW-1:0] tag = chk_sbt[h*SW+:SW];

      // Sets with members, in walk order
      wire [3:0] live = {
        tag[`BXM_SBT_DV] && (tag[`BXM_SBT_DN] != {NW{1'b0}}),
        tag[`BXM_SBT_S2V],
        tag[`BXM_SBT_S1V] && (tag[`BXM_SBT_S1N] != {NW{1'b0}}),
        tag[`BXM_SBT_S0V] && (tag[`BXM_SBT_S0N] != {NW{1'b0}})
      };

      reg ok_reg;
      reg walk_reg;
      reg [1:0] set_reg;
      reg [NW-1:0] left_reg;
      reg [LW-1:0] lp_reg;
      reg [STW-1:0] stride_reg;
      reg [CW-1:0] wtarget_reg;
      reg [CW-1:0] rtarget_reg;

      // First live set of a new head, or the next one after the walked set
      reg next_found;
      reg [1:0] next_set;
      integer t;

      always @(*) begin
        next_found = 1'b0;
        next_set   = SET_S0;
        for (t = 3; t >= 0; t = t - 1) begin
          if (live[t] && (!chk_hold[h] || (t > set_reg))) begin
            next_found = 1'b1;
            next_set   = t[1:0];
          end
        end
      end

      reg [ NW-1:0] next_left;
      reg [ LW-1:0] next_lp;
      reg [STW-1:0] next_stride;
      reg [ CW-1:0] next_wtarget;
      reg [ CW-1:0] next_rtarget;

      always @(*) begin
        next_rtarget = tag[`BXM_SBT_DR];
        case (next_set)
          SET_S0: begin
            next_left    = tag[`BXM_SBT_S0N];
            next_lp      = tag[`BXM_SBT_S0LP];
            next_stride  = tag[`BXM_SBT_S0ST];
            next_wtarget = tag[`BXM_SBT_S0W];
          end
          SET_S1: begin
            next_left    = tag[`BXM_SBT_S1N];
            next_lp      = tag[`BXM_SBT_S1LP];
            next_stride  = tag[`BXM_SBT_S1ST];
            next_wtarget = tag[`BXM_SBT_S1W];
          end
          SET_S2: begin
            next_left    = {{(NW - 1) {1'b0}}, 1'b1};
            next_lp      = tag[`BXM_SBT_S2LP];
            next_stride  = {{(STW - 1) {1'b0}}, 1'b1};
            next_wtarget = tag[`BXM_SBT_S2W];
          end
          default: begin
            next_left    = tag[`BXM_SBT_DN];
            next_lp      = tag[`BXM_SBT_DLP];
            next_stride  = tag[`BXM_SBT_DST];
            next_wtarget = tag[`BXM_SBT_DW];
          end
        endcase
      end

      // Counts of the member being walked
      wire [EW-1:0] entry = {chk_job[h], lp_reg[LB-1:0]};

      if (LB < LW) begin : g_high
        wire unused_high = ^lp_reg[LW-1:LB];
      end
      wire [CW-1:0] wcnt = wcnt_reg[entry*CW+:CW];
      wire [CW-1:0] rcnt = rcnt_reg[entry*CW+:CW];
      wire member_ok = reached(
          wcnt, wtarget_reg
      ) && ((set_reg != SET_D) || reached(
          rcnt, rtarget_reg
      ));
      wire set_end = (left_reg == {{(NW - 1) {1'b0}}, 1'b1});

      // A new head loads its first set in the cycle before it is held
      wire load = !chk_hold[h] || (walk_reg && member_ok && set_end);

      always @(posedge clk) begin
        if (rst) begin
          ok_reg   <= 1'b0;
          walk_reg <= 1'b0;
        end else if (load) begin
          ok_reg   <= !next_found;
          walk_reg <= next_found;
        end
      end

      always @(posedge clk) begin
        if (load) begin
          set_reg     <= next_set;
          left_reg    <= next_left;
          lp_reg      <= next_lp;
          stride_reg  <= next_stride;
          wtarget_reg <= next_wtarget;
          rtarget_reg <= next_rtarget;
        end else if (walk_reg && member_ok) begin
          left_reg <= left_reg - 1'b1;
          lp_reg   <= lp_reg + {{(LW - STW) {1'b0}}, stride_reg};
        end
      end

      assign chk_ok[h] = ok_reg;
    end
  endgenerate

endmodule
