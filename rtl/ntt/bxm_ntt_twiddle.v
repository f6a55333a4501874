// ============================================================================
// bxm_ntt_twiddle.v : NTT lane twiddles from table entries and scales
// ============================================================================
`include "bxm_defs.vh"

module bxm_ntt_twiddle #(
    parameter LANES = 64
) (
    input  wire                     clk,
    input  wire                     rst,
    // Constants and tables of the issuing micro-op
    input  wire [      `BXM_MW-1:0] p,
    input  wire [      `BXM_MW+4:0] mu,
    input  wire [      `BXM_MW-1:0] ninv,
    input  wire [   14*`BXM_MW-1:0] seeds,
    input  wire [              3:0] logn,
    input  wire [   64*`BXM_MW-1:0] base_table,
    input  wire [      `BXM_MW-1:0] group_scale_low,
    input  wire [      `BXM_MW-1:0] group_scale_high,
    // Butterfly operations
    input  wire [              4:0] issue_index,
    input  wire [              2:0] issue_loge,
    input  wire [              2:0] issue_stage,
    input  wire                     issue_stride,
    input  wire                     issue_scale,
    output wire [LANES*`BXM_MW-1:0] twiddle
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam integer MW = `BXM_MW;
  localparam integer SEEDS = 14;
  localparam integer LOG_LANES = $clog2(LANES);
  localparam integer LOG_BEAT = LOG_LANES + 1;
  localparam integer LOG_BUF = LOG_BEAT + 4;

  `include "bxm_ntt_defs.vh"

  wire [MW-1:0] seed_reg[0:SEEDS-1];
  wire [MW-1:0] base_reg[0:63];

  genvar seed;
  generate
    for (seed = 0; seed < SEEDS; seed = seed + 1) begin : g_seed
      assign seed_reg[seed] = seeds[seed*MW+:MW];
    end
    for (seed = 0; seed < 64; seed = seed + 1) begin : g_base
      assign base_reg[seed] = base_table[seed*MW+:MW];
    end
  endgenerate

  wire [   2:0] issue_gpb_log = (issue_loge < LOG_BEAT[2:0]) ? LOG_BEAT[2:0] - issue_loge : 3'd0;

  // --------------------------------------------------------------------------
  // Lane twiddles, ready MUL_LAT cycles after the issue
  // --------------------------------------------------------------------------
  // A beat spans one group, or two when E is below 2 LANES (upper half of
  // the lanes on the second), so two table reads serve every lane
  wire [MW-1:0] stride_scale = seed_reg[logn-4'd1-{1'b0, issue_stage}];
  wire          two_groups = (issue_gpb_log != 3'd0);

  wire [   2:0] entry_stage = issue_scale ? 3'd7 : issue_stage;

  genvar lane;
  genvar stage;
  genvar beat;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire high = two_groups && (lane >= LANES / 2);
      wire [MW-1:0] scale = issue_scale ? ninv : issue_stride ? stride_scale :
                            high ? group_scale_high : group_scale_low;
      wire unused_valid;

      // Base entry k mod 2^s of pair k = c LANES + lane. Up to stage
      // LOG_LANES it is a fixed entry of the lane, above it the beat c picks
      // one of 2^(s - LOG_LANES). Stage 7 marks a scale beat, whose factor is
      // one.
      wire [MW-1:0] stage_entry[0:7];

      for (stage = 0; stage < 8; stage = stage + 1) begin : g_stage
        if (stage == 7) begin : g_scale
          assign stage_entry[stage] = {{(MW - 1) {1'b0}}, 1'b1};
        end else if (stage <= LOG_LANES) begin : g_fixed
          assign stage_entry[stage] = base_reg[lane%(1<<stage)];
        end else begin : g_beat
          localparam integer BEATS = 1 << (stage - LOG_LANES);
          wire [MW-1:0] beat_entry[0:BEATS-1];

          for (beat = 0; beat < BEATS; beat = beat + 1) begin : g_entry
            assign beat_entry[beat] = base_reg[beat*LANES+lane];
          end

          assign stage_entry[stage] = beat_entry[issue_index[stage-LOG_LANES-1:0]];
        end
      end

      bxm_mulred #(
          .MW(MW)
      ) u_twiddle (
          .clk      (clk),
          .rst      (rst),
          .en       (1'b1),
          .p        (p),
          .mu       (mu),
          .in_valid (1'b0),
          .in_a     (stage_entry[entry_stage]),
          .in_b     (scale),
          .out_valid(unused_valid),
          .out_r    (twiddle[lane*MW+:MW])
      );
    end
  endgenerate

  // Lane timing is tracked by the caller, and the beat bits above the base
  // table are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, g_lane[0].unused_valid, issue_index, MODE_CT, MODE_GS, MODE_SCALE};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
