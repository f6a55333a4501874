// ============================================================================
// bxm_cmd_sb.v : versioned scoreboard of completed LP reads and writes
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_cmd_defs.vh"

module bxm_cmd_sb #(
    parameter NQ = 8
) (
    input  wire                     clk,
    input  wire                     rst,
    // Fresh region for a job
    input  wire                     clear_valid,
    input  wire                     clear_job,
    // Completions
    input  wire [           NQ-1:0] bump_valid,
    input  wire [           NQ-1:0] bump_job,
    input  wire [NQ*`BXM_SBT_W-1:0] bump_sbt,
    // Head checks, one per queue
    input  wire [           NQ-1:0] chk_job,
    input  wire [NQ*`BXM_SBT_W-1:0] chk_sbt,
    output wire [           NQ-1:0] chk_ok
);

  localparam LLPS = `BXM_CMD_LLPS;
  localparam ENTRIES = 2 * LLPS;
  localparam LW = `BXM_CMD_LLP_W;
  localparam EW = LW + 1;
  localparam CW = `BXM_CMD_CNT_W;
  localparam BW = $clog2(4 * NQ + 1);

  reg [CW-1:0] wcnt_reg[0:ENTRIES-1];
  reg [CW-1:0] rcnt_reg[0:ENTRIES-1];
  reg [NQ-1:0] ok_reg;

  integer e, q, c, k, h;

  // ==========================================================================
  // Member masks of the completed and the head micro-ops
  // ==========================================================================
  // Completions are registered once before they reach the counters. A count
  // that lags by a cycle only delays an issue.
  reg  [           NQ-1:0] bump_valid_reg;
  reg  [           NQ-1:0] bump_job_reg;
  reg  [NQ*`BXM_SBT_W-1:0] bump_sbt_reg;

  wire [         LLPS-1:0] b_s0           [0:NQ-1];
  wire [         LLPS-1:0] b_s1           [0:NQ-1];
  wire [         LLPS-1:0] b_s2           [0:NQ-1];
  wire [         LLPS-1:0] b_d            [0:NQ-1];
  wire [         LLPS-1:0] c_s0           [0:NQ-1];
  wire [         LLPS-1:0] c_s1           [0:NQ-1];
  wire [         LLPS-1:0] c_s2           [0:NQ-1];
  wire [         LLPS-1:0] c_d            [0:NQ-1];

  always @(posedge clk) begin
    if (rst) begin
      bump_valid_reg <= {NQ{1'b0}};
    end else begin
      bump_valid_reg <= bump_valid;
    end
    bump_job_reg <= bump_job;
    bump_sbt_reg <= bump_sbt;
  end

  // Each side reads the set fields of a tag and leaves the other fields
  /* verilator lint_off UNUSEDSIGNAL */
  genvar g;
  generate
    for (g = 0; g < NQ; g = g + 1) begin : g_mask
      wire [`BXM_SBT_W-1:0] btag = bump_sbt_reg[g*`BXM_SBT_W+:`BXM_SBT_W];
      wire [`BXM_SBT_W-1:0] ctag = chk_sbt[g*`BXM_SBT_W+:`BXM_SBT_W];

      bxm_cmd_set u_b_s0 (
          .valid (bump_valid_reg[g] && btag[`BXM_SBT_S0V]),
          .first (btag[`BXM_SBT_S0LP]),
          .count (btag[`BXM_SBT_S0N]),
          .stride(btag[`BXM_SBT_S0ST]),
          .mask  (b_s0[g])
      );
      bxm_cmd_set u_b_s1 (
          .valid (bump_valid_reg[g] && btag[`BXM_SBT_S1V]),
          .first (btag[`BXM_SBT_S1LP]),
          .count (btag[`BXM_SBT_S1N]),
          .stride(btag[`BXM_SBT_S1ST]),
          .mask  (b_s1[g])
      );
      bxm_cmd_set u_b_s2 (
          .valid (bump_valid_reg[g] && btag[`BXM_SBT_S2V]),
          .first (btag[`BXM_SBT_S2LP]),
          .count (4'd1),
          .stride(5'd1),
          .mask  (b_s2[g])
      );
      bxm_cmd_set u_b_d (
          .valid (bump_valid_reg[g] && btag[`BXM_SBT_DV]),
          .first (btag[`BXM_SBT_DLP]),
          .count (btag[`BXM_SBT_DN]),
          .stride(btag[`BXM_SBT_DST]),
          .mask  (b_d[g])
      );
      bxm_cmd_set u_c_s0 (
          .valid (ctag[`BXM_SBT_S0V]),
          .first (ctag[`BXM_SBT_S0LP]),
          .count (ctag[`BXM_SBT_S0N]),
          .stride(ctag[`BXM_SBT_S0ST]),
          .mask  (c_s0[g])
      );
      bxm_cmd_set u_c_s1 (
          .valid (ctag[`BXM_SBT_S1V]),
          .first (ctag[`BXM_SBT_S1LP]),
          .count (ctag[`BXM_SBT_S1N]),
          .stride(ctag[`BXM_SBT_S1ST]),
          .mask  (c_s1[g])
      );
      bxm_cmd_set u_c_s2 (
          .valid (ctag[`BXM_SBT_S2V]),
          .first (ctag[`BXM_SBT_S2LP]),
          .count (4'd1),
          .stride(5'd1),
          .mask  (c_s2[g])
      );
      bxm_cmd_set u_c_d (
          .valid (ctag[`BXM_SBT_DV]),
          .first (ctag[`BXM_SBT_DLP]),
          .count (ctag[`BXM_SBT_DN]),
          .stride(ctag[`BXM_SBT_DST]),
          .mask  (c_d[g])
      );
    end
  endgenerate
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Count update
  // ==========================================================================
  reg [BW-1:0] reads [0:ENTRIES-1];
  reg [BW-1:0] writes[0:ENTRIES-1];

  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      reads[e]  = {BW{1'b0}};
      writes[e] = {BW{1'b0}};
      for (q = 0; q < NQ; q = q + 1) begin
        if (bump_job_reg[q] == e[EW-1]) begin
          reads[e] = reads[e] + {{(BW - 1) {1'b0}}, b_s0[q][e%LLPS]} +
              {{(BW - 1) {1'b0}}, b_s1[q][e%LLPS]} + {{(BW - 1) {1'b0}}, b_s2[q][e%LLPS]};
          writes[e] = writes[e] + {{(BW - 1) {1'b0}}, b_d[q][e%LLPS]};
        end
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < ENTRIES; c = c + 1) begin
      if (rst || (clear_valid && (clear_job == c[EW-1]))) begin
        wcnt_reg[c] <= {CW{1'b0}};
        rcnt_reg[c] <= {CW{1'b0}};
      end else begin
        wcnt_reg[c] <= wcnt_reg[c] + {{(CW - BW) {1'b0}}, writes[c]};
        rcnt_reg[c] <= rcnt_reg[c] + {{(CW - BW) {1'b0}}, reads[c]};
      end
    end
  end

  // ==========================================================================
  // Head checks, registered
  // ==========================================================================
  // A count has reached its target when the modular difference is below half
  // the count range, so counts may wrap inside one program.
  function automatic reached;
    input [CW-1:0] count;
    input [CW-1:0] target;
    reg [CW-1:0] diff;
    begin
      diff    = count - target;
      reached = !diff[CW-1];
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  reg [`BXM_SBT_W-1:0] tag;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [CW-1:0] wcnt;
  reg [CW-1:0] rcnt;
  reg [NQ-1:0] ok;

  always @(*) begin
    for (h = 0; h < NQ; h = h + 1) begin
      tag   = chk_sbt[h*`BXM_SBT_W+:`BXM_SBT_W];
      ok[h] = 1'b1;
      for (k = 0; k < LLPS; k = k + 1) begin
        wcnt = wcnt_reg[{chk_job[h], k[LW-1:0]}];
        rcnt = rcnt_reg[{chk_job[h], k[LW-1:0]}];
        if ((c_s0[h][k] && !reached(
                wcnt, tag[`BXM_SBT_S0W]
            )) || (c_s1[h][k] && !reached(
                wcnt, tag[`BXM_SBT_S1W]
            )) || (c_s2[h][k] && !reached(
                wcnt, tag[`BXM_SBT_S2W]
            )) || (c_d[h][k] && !(reached(
                wcnt, tag[`BXM_SBT_DW]
            ) && reached(
                rcnt, tag[`BXM_SBT_DR]
            )))) begin
          ok[h] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ok_reg <= {NQ{1'b0}};
    end else begin
      ok_reg <= ok;
    end
  end

  assign chk_ok = ok_reg;

endmodule
