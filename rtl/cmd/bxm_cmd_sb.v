// ============================================================================
// bxm_cmd_sb.v : versioned scoreboard of completed LP reads and writes
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_cmd_defs.vh"

module bxm_cmd_sb #(
    parameter NQ = 4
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

  localparam ENTRIES = 2 * `BXM_CMD_LLPS;
  localparam EW = `BXM_CMD_LLP_W + 1;
  localparam CW = `BXM_CMD_CNT_W;
  localparam BW = $clog2(2 * NQ + 1);

  reg [CW-1:0] wcnt_reg[0:ENTRIES-1];
  reg [CW-1:0] rcnt_reg[0:ENTRIES-1];
  reg [NQ-1:0] ok_reg;

  integer e, q;

  // ==========================================================================
  // Count update
  // ==========================================================================
  reg  [            NQ-1:0] s0_hit         [0:ENTRIES-1];
  reg  [            NQ-1:0] s1_hit         [0:ENTRIES-1];
  reg  [            NQ-1:0] d_hit          [0:ENTRIES-1];
  reg  [            BW-1:0] reads          [0:ENTRIES-1];
  reg  [            BW-1:0] writes         [0:ENTRIES-1];

  wire [            NQ-1:0] bump_s0v;
  wire [            NQ-1:0] bump_s1v;
  wire [            NQ-1:0] bump_dv;
  wire [`BXM_CMD_LLP_W-1:0] bump_s0        [     0:NQ-1];
  wire [`BXM_CMD_LLP_W-1:0] bump_s1        [     0:NQ-1];
  wire [`BXM_CMD_LLP_W-1:0] bump_d         [     0:NQ-1];

  // Completions are registered once before they reach the counters. A count
  // that lags by a cycle only delays an issue.
  reg  [            NQ-1:0] bump_valid_reg;
  reg  [            NQ-1:0] bump_job_reg;
  reg  [ NQ*`BXM_SBT_W-1:0] bump_sbt_reg;

  always @(posedge clk) begin
    if (rst) begin
      bump_valid_reg <= {NQ{1'b0}};
    end else begin
      bump_valid_reg <= bump_valid;
    end
    bump_job_reg <= bump_job;
    bump_sbt_reg <= bump_sbt;
  end

  genvar g;
  generate
    for (g = 0; g < NQ; g = g + 1) begin : g_bump
      wire [`BXM_SBT_W-1:0] tag = bump_sbt_reg[g*`BXM_SBT_W+:`BXM_SBT_W];
      wire [`BXM_SBT_W-1:0] unused_tag = tag;
      assign bump_s0v[g] = bump_valid_reg[g] && tag[`BXM_SBT_S0V];
      assign bump_s1v[g] = bump_valid_reg[g] && tag[`BXM_SBT_S1V];
      assign bump_dv[g]  = bump_valid_reg[g] && tag[`BXM_SBT_DV];
      assign bump_s0[g]  = tag[`BXM_SBT_S0LP];
      assign bump_s1[g]  = tag[`BXM_SBT_S1LP];
      assign bump_d[g]   = tag[`BXM_SBT_DLP];
    end
  endgenerate

  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      reads[e]  = {BW{1'b0}};
      writes[e] = {BW{1'b0}};
      for (q = 0; q < NQ; q = q + 1) begin
        s0_hit[e][q] = bump_s0v[q] && ({bump_job_reg[q], bump_s0[q]} == e[EW-1:0]);
        s1_hit[e][q] = bump_s1v[q] && ({bump_job_reg[q], bump_s1[q]} == e[EW-1:0]);
        d_hit[e][q] = bump_dv[q] && ({bump_job_reg[q], bump_d[q]} == e[EW-1:0]);
        reads[e] = reads[e] + {{(BW - 1) {1'b0}}, s0_hit[e][q]} + {{(BW - 1) {1'b0}}, s1_hit[e][q]};
        writes[e] = writes[e] + {{(BW - 1) {1'b0}}, d_hit[e][q]};
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (rst || (clear_valid && (clear_job == e[EW-1]))) begin
        wcnt_reg[e] <= {CW{1'b0}};
        rcnt_reg[e] <= {CW{1'b0}};
      end else begin
        wcnt_reg[e] <= wcnt_reg[e] + {{(CW - BW) {1'b0}}, writes[e]};
        rcnt_reg[e] <= rcnt_reg[e] + {{(CW - BW) {1'b0}}, reads[e]};
      end
    end
  end

  // ==========================================================================
  // Head checks, registered
  // ==========================================================================
  wire [            NQ-1:0] chk_s0v;
  wire [            NQ-1:0] chk_s1v;
  wire [            NQ-1:0] chk_dv;
  wire [`BXM_CMD_LLP_W-1:0] chk_s0  [0:NQ-1];
  wire [`BXM_CMD_LLP_W-1:0] chk_s1  [0:NQ-1];
  wire [`BXM_CMD_LLP_W-1:0] chk_d   [0:NQ-1];
  wire [            CW-1:0] chk_s0w [0:NQ-1];
  wire [            CW-1:0] chk_s1w [0:NQ-1];
  wire [            CW-1:0] chk_dw  [0:NQ-1];
  wire [            CW-1:0] chk_dr  [0:NQ-1];

  generate
    for (g = 0; g < NQ; g = g + 1) begin : g_check
      wire [`BXM_SBT_W-1:0] tag = chk_sbt[g*`BXM_SBT_W+:`BXM_SBT_W];
      assign chk_s0v[g] = tag[`BXM_SBT_S0V];
      assign chk_s1v[g] = tag[`BXM_SBT_S1V];
      assign chk_dv[g]  = tag[`BXM_SBT_DV];
      assign chk_s0[g]  = tag[`BXM_SBT_S0LP];
      assign chk_s1[g]  = tag[`BXM_SBT_S1LP];
      assign chk_d[g]   = tag[`BXM_SBT_DLP];
      assign chk_s0w[g] = tag[`BXM_SBT_S0W];
      assign chk_s1w[g] = tag[`BXM_SBT_S1W];
      assign chk_dw[g]  = tag[`BXM_SBT_DW];
      assign chk_dr[g]  = tag[`BXM_SBT_DR];
    end
  endgenerate

  // A count has reached its target when the modular difference is below half
  // the count range, so counts may wrap inside one program.
  function reached;
    input [CW-1:0] count;
    input [CW-1:0] target;
    reg [CW-1:0] diff;
    begin
      diff    = count - target;
      reached = !diff[CW-1];
    end
  endfunction

  reg [NQ-1:0] ok;

  always @(*) begin
    for (q = 0; q < NQ; q = q + 1) begin
      ok[q] = 1'b1;
      if (chk_s0v[q] && !reached(wcnt_reg[{chk_job[q], chk_s0[q]}], chk_s0w[q])) begin
        ok[q] = 1'b0;
      end
      if (chk_s1v[q] && !reached(wcnt_reg[{chk_job[q], chk_s1[q]}], chk_s1w[q])) begin
        ok[q] = 1'b0;
      end
      if (chk_dv[q] && !(reached(
              wcnt_reg[{chk_job[q], chk_d[q]}], chk_dw[q]
          ) && reached(
              rcnt_reg[{chk_job[q], chk_d[q]}], chk_dr[q]
          ))) begin
        ok[q] = 1'b0;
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
