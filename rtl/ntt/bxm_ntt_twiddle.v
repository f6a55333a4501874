// ============================================================================
// bxm_ntt_twiddle.v : NTT twiddles generated from per-stage seeds
// ============================================================================
`include "bxm_defs.vh"

module bxm_ntt_twiddle #(
    parameter LANES = 64
) (
    input  wire                     clk,
    input  wire                     rst,
    // Constants of the micro-op
    input  wire [      `BXM_MW-1:0] p,
    input  wire [      `BXM_MW+4:0] mu,
    input  wire [      `BXM_MW-1:0] ninv,
    input  wire [   14*`BXM_MW-1:0] seeds,
    input  wire [              3:0] logn,
    // Table build
    input  wire                     init,
    input  wire                     enable,
    input  wire                     abort,
    output wire [              2:0] base_rounds,
    output wire                     table_done,
    output wire                     busy,
    // Butterfly operations
    input  wire                     issue,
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
  localparam integer TAB_GROUPS = (1 << LOG_BUF) / 64;
  localparam integer LOG_TAB = LOG_BUF - 6;
  localparam integer MUL_LAT = 8;

  `include "bxm_ntt_defs.vh"

  // Function temporaries are plain integers holding narrow values
  /* verilator lint_off UNUSEDSIGNAL */

  // Index r = k mod 2^s into the base table
  function automatic [5:0] twiddle_index;
    input [4:0] op_index;
    input [2:0] loge;
    input [2:0] stage;
    input integer lane;
    integer e;
    integer index;
    begin
      e = {29'd0, loge};
      index = kappa_of({27'd0, op_index}, e, lane) & ((1 << (e - 1)) - 1) & ((1 << stage) - 1);
      twiddle_index = index[5:0];
    end
  endfunction

  // Group of the batch that a lane works on
  function automatic [LOG_TAB-1:0] group_slot;
    input [4:0] op_index;
    input [2:0] loge;
    input integer lane;
    integer op;
    integer e;
    integer slot;
    begin
      op = {27'd0, op_index};
      e = {29'd0, loge};
      slot = ((op >> (block_log(e) - LOG_BEAT)) << (block_log(e) - e)) +
          (kappa_of(op, e, lane) >> (e - 1));
      group_slot = slot[LOG_TAB-1:0];
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  wire [MW-1:0] seed_reg[0:SEEDS-1];

  genvar seed;
  generate
    for (seed = 0; seed < SEEDS; seed = seed + 1) begin : g_seed
      assign seed_reg[seed] = seeds[seed*MW+:MW];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------
  // The twiddle of stage s for pair k is base_reg[k mod 2^s] times a scale.
  // base_reg[r] = psi^brv_n(r) for r < 64. The stride pass scale is the seed
  // psi^(2^(n-1-s)). The contiguous pass scale of group beta is
  // group_reg[s][j] = psi^(2^(e-1-s)) psi^(2^(e-s) beta), with j the group's
  // slot in the batch, stepped on by GB groups after every use.
  reg [MW-1:0] base_reg[0:63];
  reg [MW-1:0] group_reg[0:8*TAB_GROUPS-1];

  wire [2:0] contig_loge = (logn == 4'd12) ? 3'd6 : 3'd7;
  wire [2:0] contig_groups_log = LOG_BUF[2:0] - contig_loge;

  // --------------------------------------------------------------------------
  // Table build
  // --------------------------------------------------------------------------
  // Round i doubles a table: entry 2^i + j comes from entry j. The base
  // table is built first and the group scales after it, while the stride
  // pass may already run. Each scalar multiplier takes half a round.
  reg build_busy_reg;
  reg build_group_reg;
  reg build_wait_reg;
  reg [2:0] build_round_reg;
  reg [4:0] build_item_reg;
  reg [2:0] build_stage_reg;
  reg [3:0] build_count_reg;
  reg base_done_reg;
  reg table_done_reg;

  wire [5:0] round_size = 6'd1 << build_round_reg;
  wire [4:0] round_half = (build_round_reg == 3'd0) ? 5'd1 : round_size[5:1];
  wire [2:0] last_round = build_group_reg ? contig_groups_log - 3'd1 : 3'd5;
  wire build_issue = build_busy_reg && enable && !build_wait_reg;
  wire item_last = (build_item_reg == round_half - 5'd1);
  wire stage_last = !build_group_reg || (build_stage_reg == contig_loge - 3'd1);
  wire [3:0] base_seed = logn - 4'd1 - {1'b0, build_round_reg};
  wire [3:0] group_seed = {1'b0, contig_loge} - {1'b0, build_stage_reg} + {1'b0, build_round_reg};

  always @(posedge clk) begin
    if (rst || abort) begin
      build_busy_reg  <= 1'b0;
      build_group_reg <= 1'b0;
      build_wait_reg  <= 1'b0;
      build_round_reg <= 3'd0;
      build_item_reg  <= 5'd0;
      build_stage_reg <= 3'd0;
      build_count_reg <= 4'd0;
      base_done_reg   <= 1'b0;
      table_done_reg  <= 1'b0;
    end else if (init) begin
      build_busy_reg  <= 1'b1;
      build_group_reg <= 1'b0;
      build_wait_reg  <= 1'b0;
      build_round_reg <= 3'd0;
      build_item_reg  <= 5'd0;
      build_stage_reg <= 3'd0;
      build_count_reg <= 4'd0;
      base_done_reg   <= 1'b0;
      table_done_reg  <= 1'b0;
    end else if (build_busy_reg && enable) begin
      if (build_wait_reg) begin
        // Results of a round are written back before the next round reads them
        build_count_reg <= build_count_reg + 4'd1;
        if (build_count_reg == MUL_LAT[3:0] + 4'd1) begin
          build_wait_reg  <= 1'b0;
          build_count_reg <= 4'd0;
          build_round_reg <= build_round_reg + 3'd1;
          if (build_round_reg == last_round) begin
            build_round_reg <= 3'd0;
            build_group_reg <= 1'b1;
            base_done_reg   <= 1'b1;
            if (build_group_reg) begin
              build_busy_reg <= 1'b0;
              table_done_reg <= 1'b1;
            end
          end
        end
      end else begin
        build_stage_reg <= build_stage_reg + 3'd1;
        if (stage_last) begin
          build_stage_reg <= 3'd0;
          build_item_reg  <= build_item_reg + 5'd1;
          if (item_last) begin
            build_item_reg <= 5'd0;
            build_wait_reg <= 1'b1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Scalar multipliers: table build, then group-scale steps
  // --------------------------------------------------------------------------
  wire [2:0] issue_gpb_log = (issue_loge < LOG_BEAT[2:0]) ? LOG_BEAT[2:0] - issue_loge : 3'd0;
  wire [3:0] issue_groups_log = LOG_BUF[3:0] - {1'b0, issue_loge};
  wire [3:0] step_seed = {1'b0, issue_loge} - {1'b0, issue_stage} + issue_groups_log;
  wire       group_step = issue && !issue_stride && !issue_scale;

  genvar scalar;
  generate
    for (scalar = 0; scalar < 2; scalar = scalar + 1) begin : g_scalar
      wire [LOG_TAB-1:0] slot = group_slot(issue_index, issue_loge, scalar * (LANES / 2));
      wire [LOG_TAB+2:0] group_index = {issue_stage, slot};
      wire [5:0] from_item = {1'b0, build_item_reg} + ((scalar == 1) ? {1'b0, round_half} : 6'd0);
      wire [LOG_TAB+2:0] group_from = {build_stage_reg, from_item[LOG_TAB-1:0]};
      wire build = build_issue && ((scalar == 0) || (build_round_reg != 3'd0));
      wire step = group_step && ((scalar == 0) || (issue_gpb_log != 3'd0));
      wire [     MW-1:0] in_a = !build ? group_reg[group_index] :
                                build_group_reg ? group_reg[group_from] : base_reg[from_item];
      wire [     MW-1:0] in_b = !build ? seed_reg[step_seed] :
                                build_group_reg ? seed_reg[group_seed] : seed_reg[base_seed];
      wire [LOG_TAB+8:0] round_wide = {{(LOG_TAB + 3) {1'b0}}, round_size};
      wire [LOG_TAB+8:0] base_wide = {{(LOG_TAB + 3) {1'b0}}, round_size + from_item};
      wire [LOG_TAB+2:0] dest = !build ? group_index :
                                build_group_reg ? group_from + round_wide[LOG_TAB+2:0] :
                                base_wide[LOG_TAB+2:0];
      wire to_base = build && !build_group_reg;
      wire [MW-1:0] result;
      wire out_valid;
      reg [LOG_TAB+2:0] dest_pipe_reg[0:MUL_LAT-1];
      reg [MUL_LAT-1:0] base_pipe_reg;
      integer stage_index;

      // Only the table index bits of the widened sizes are used
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_wide = &{1'b0, round_wide[LOG_TAB+8:LOG_TAB+3], base_wide[LOG_TAB+8:LOG_TAB+3]};
      /* verilator lint_on UNUSEDSIGNAL */

      bxm_mulred #(
          .MW(MW)
      ) u_scalar (
          .clk      (clk),
          .rst      (rst),
          .en       (1'b1),
          .p        (p),
          .mu       (mu),
          .in_valid (build || step),
          .in_a     (in_a),
          .in_b     (in_b),
          .out_valid(out_valid),
          .out_r    (result)
      );

      always @(posedge clk) begin
        dest_pipe_reg[0] <= dest;
        base_pipe_reg    <= {base_pipe_reg[MUL_LAT-2:0], to_base};
        for (stage_index = 1; stage_index < MUL_LAT; stage_index = stage_index + 1) begin
          dest_pipe_reg[stage_index] <= dest_pipe_reg[stage_index-1];
        end
      end

      wire [LOG_TAB+2:0] dest_out = dest_pipe_reg[MUL_LAT-1];
      wire               base_out = base_pipe_reg[MUL_LAT-1];
    end
  endgenerate

  // Table writes
  integer seed_stage;

  always @(posedge clk) begin
    if (init) begin
      base_reg[0] <= {{(MW - 1) {1'b0}}, 1'b1};
      for (seed_stage = 0; seed_stage < 7; seed_stage = seed_stage + 1) begin
        if (seed_stage < {29'd0, contig_loge}) begin
          group_reg[seed_stage*TAB_GROUPS] <= seed_reg[{1'b0, contig_loge-3'd1-seed_stage[2:0]}];
        end
      end
    end
    if (g_scalar[0].out_valid) begin
      if (g_scalar[0].base_out) begin
        base_reg[g_scalar[0].dest_out[5:0]] <= g_scalar[0].result;
      end else begin
        group_reg[g_scalar[0].dest_out] <= g_scalar[0].result;
      end
    end
    if (g_scalar[1].out_valid) begin
      if (g_scalar[1].base_out) begin
        base_reg[g_scalar[1].dest_out[5:0]] <= g_scalar[1].result;
      end else begin
        group_reg[g_scalar[1].dest_out] <= g_scalar[1].result;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lane twiddles, ready MUL_LAT cycles after the issue
  // --------------------------------------------------------------------------
  // A beat spans one group, or two when E is below 2 LANES (upper half of
  // the lanes on the second), so two table reads serve every lane
  wire [MW-1:0] stride_scale = seed_reg[logn-4'd1-{1'b0, issue_stage}];
  wire [MW-1:0] group_scale_low = group_reg[g_scalar[0].group_index];
  wire [MW-1:0] group_scale_high = group_reg[g_scalar[1].group_index];
  wire          two_groups = (issue_gpb_log != 3'd0);

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [5:0] base_index = twiddle_index(issue_index, issue_loge, issue_stage, lane);
      wire high = two_groups && (lane >= LANES / 2);
      wire [MW-1:0] scale = issue_scale ? ninv : issue_stride ? stride_scale :
                            high ? group_scale_high : group_scale_low;
      wire unused_valid;

      bxm_mulred #(
          .MW(MW)
      ) u_twiddle (
          .clk      (clk),
          .rst      (rst),
          .en       (1'b1),
          .p        (p),
          .mu       (mu),
          .in_valid (1'b0),
          .in_a     (issue_scale ? {{(MW - 1) {1'b0}}, 1'b1} : base_reg[base_index]),
          .in_b     (scale),
          .out_valid(unused_valid),
          .out_r    (twiddle[lane*MW+:MW])
      );
    end
  endgenerate

  // Stage s of the stride pass may issue once rounds 0 to s-1 are written
  assign base_rounds = base_done_reg ? 3'd7 : build_round_reg;
  assign table_done  = table_done_reg;
  assign busy        = g_scalar[0].out_valid || g_scalar[1].out_valid;

  // Lane timing is tracked by the caller
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, g_lane[0].unused_valid, MODE_CT, MODE_GS, MODE_SCALE};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
