// ============================================================================
// bxm_ntt_table.v : twiddle base and group-scale tables of one micro-op
// ============================================================================
`include "bxm_defs.vh"

module bxm_ntt_table #(
    parameter LANES = 64
) (
    input  wire                  clk,
    input  wire                  rst,
    // Constants of the micro-op
    input  wire [   `BXM_MW-1:0] p,
    input  wire [   `BXM_MW+4:0] mu,
    input  wire [14*`BXM_MW-1:0] seeds,
    input  wire [           3:0] logn,
    // Table build
    input  wire                  init,
    input  wire                  abort,
    output wire [           2:0] base_rounds,
    output wire                  table_done,
    output wire                  busy,
    // Butterfly operations of this micro-op
    input  wire                  issue,
    input  wire [           4:0] issue_index,
    input  wire [           2:0] issue_loge,
    input  wire [           2:0] issue_stage,
    input  wire                  issue_stride,
    input  wire                  issue_scale,
    // Table reads for the twiddle lanes
    output wire [64*`BXM_MW-1:0] base_table,
    output wire [   `BXM_MW-1:0] group_scale_low,
    output wire [   `BXM_MW-1:0] group_scale_high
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
  // table and the group scales are built side by side, the group scales in
  // the cycles the base build leaves free while it waits for a round. The
  // stride pass may start on the base table before either is complete.
  reg base_busy_reg;
  reg base_wait_reg;
  reg [2:0] base_round_reg;
  reg [4:0] base_item_reg;
  reg [3:0] base_count_reg;
  reg base_done_reg;

  reg group_busy_reg;
  reg group_wait_reg;
  reg [2:0] group_round_reg;
  reg [4:0] group_item_reg;
  reg [2:0] group_stage_reg;
  reg [3:0] group_count_reg;
  reg group_done_reg;

  wire [5:0] base_size = 6'd1 << base_round_reg;
  wire [4:0] base_half = (base_round_reg == 3'd0) ? 5'd1 : base_size[5:1];
  wire [5:0] group_size = 6'd1 << group_round_reg;
  wire [4:0] group_half = (group_round_reg == 3'd0) ? 5'd1 : group_size[5:1];
  wire base_issue = base_busy_reg && !base_wait_reg;
  wire group_issue = group_busy_reg && !group_wait_reg && !base_issue;
  wire group_stage_last = (group_stage_reg == contig_loge - 3'd1);
  wire [3:0] base_seed = logn - 4'd1 - {1'b0, base_round_reg};
  wire [3:0] group_seed = {1'b0, contig_loge} - {1'b0, group_stage_reg} + {1'b0, group_round_reg};

  // Results of a round are written back before the next round reads them
  wire base_wait_over = (base_count_reg == MUL_LAT[3:0] + 4'd1);
  wire group_wait_over = (group_count_reg == MUL_LAT[3:0] + 4'd1);

  // Base table
  always @(posedge clk) begin
    if (rst || abort) begin
      base_busy_reg  <= 1'b0;
      base_wait_reg  <= 1'b0;
      base_round_reg <= 3'd0;
      base_item_reg  <= 5'd0;
      base_count_reg <= 4'd0;
      base_done_reg  <= 1'b0;
    end else if (init) begin
      base_busy_reg  <= 1'b1;
      base_wait_reg  <= 1'b0;
      base_round_reg <= 3'd0;
      base_item_reg  <= 5'd0;
      base_count_reg <= 4'd0;
      base_done_reg  <= 1'b0;
    end else if (base_busy_reg) begin
      if (base_wait_reg) begin
        base_count_reg <= base_count_reg + 4'd1;
        if (base_wait_over) begin
          base_wait_reg  <= 1'b0;
          base_count_reg <= 4'd0;
          base_round_reg <= base_round_reg + 3'd1;
          if (base_round_reg == 3'd5) begin
            base_busy_reg <= 1'b0;
            base_done_reg <= 1'b1;
          end
        end
      end else begin
        base_item_reg <= base_item_reg + 5'd1;
        if (base_item_reg == base_half - 5'd1) begin
          base_item_reg <= 5'd0;
          base_wait_reg <= 1'b1;
        end
      end
    end
  end

  // Group scales
  always @(posedge clk) begin
    if (rst || abort) begin
      group_busy_reg  <= 1'b0;
      group_wait_reg  <= 1'b0;
      group_round_reg <= 3'd0;
      group_item_reg  <= 5'd0;
      group_stage_reg <= 3'd0;
      group_count_reg <= 4'd0;
      group_done_reg  <= 1'b0;
    end else if (init) begin
      group_busy_reg  <= 1'b1;
      group_wait_reg  <= 1'b0;
      group_round_reg <= 3'd0;
      group_item_reg  <= 5'd0;
      group_stage_reg <= 3'd0;
      group_count_reg <= 4'd0;
      group_done_reg  <= 1'b0;
    end else if (group_busy_reg) begin
      if (group_wait_reg) begin
        group_count_reg <= group_count_reg + 4'd1;
        if (group_wait_over) begin
          group_wait_reg  <= 1'b0;
          group_count_reg <= 4'd0;
          group_round_reg <= group_round_reg + 3'd1;
          if (group_round_reg == contig_groups_log - 3'd1) begin
            group_busy_reg <= 1'b0;
            group_done_reg <= 1'b1;
          end
        end
      end else if (group_issue) begin
        group_stage_reg <= group_stage_reg + 3'd1;
        if (group_stage_last) begin
          group_stage_reg <= 3'd0;
          group_item_reg  <= group_item_reg + 5'd1;
          if (group_item_reg == group_half - 5'd1) begin
            group_item_reg <= 5'd0;
            group_wait_reg <= 1'b1;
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
      wire [5:0] base_from = {1'b0, base_item_reg} + ((scalar == 1) ? {1'b0, base_half} : 6'd0);
      wire [5:0] group_item = {1'b0, group_item_reg} + ((scalar == 1) ? {1'b0, group_half} : 6'd0);
      wire [LOG_TAB+2:0] group_from = {group_stage_reg, group_item[LOG_TAB-1:0]};
      wire base_build = base_issue && ((scalar == 0) || (base_round_reg != 3'd0));
      wire group_build = group_issue && ((scalar == 0) || (group_round_reg != 3'd0));
      wire step = group_step && ((scalar == 0) || (issue_gpb_log != 3'd0));
      wire [     MW-1:0] in_a = base_build ? base_reg[base_from] :
                                group_build ? group_reg[group_from] : group_reg[group_index];
      wire [     MW-1:0] in_b = base_build ? seed_reg[base_seed] :
                                group_build ? seed_reg[group_seed] : seed_reg[step_seed];
      wire [LOG_TAB+8:0] group_wide = {{(LOG_TAB + 3) {1'b0}}, group_size};
      wire [LOG_TAB+8:0] base_wide = {{(LOG_TAB + 3) {1'b0}}, base_size + base_from};
      wire [LOG_TAB+2:0] dest = base_build ? base_wide[LOG_TAB+2:0] :
                                group_build ? group_from + group_wide[LOG_TAB+2:0] : group_index;
      wire to_base = base_build;
      wire [MW-1:0] result;
      wire out_valid;
      reg [LOG_TAB+2:0] dest_pipe_reg[0:MUL_LAT-1];
      reg [MUL_LAT-1:0] base_pipe_reg;
      integer stage_index;

      // Only the table index bits of the widened sizes are used
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_wide = &{1'b0, group_wide[LOG_TAB+8:LOG_TAB+3], base_wide[LOG_TAB+8:LOG_TAB+3],
                           group_item[5:LOG_TAB]};
      /* verilator lint_on UNUSEDSIGNAL */

      bxm_mulred #(
          .MW(MW)
      ) u_scalar (
          .clk      (clk),
          .rst      (rst),
          .en       (1'b1),
          .p        (p),
          .mu       (mu),
          .in_valid (base_build || group_build || step),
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
  // Reads
  // --------------------------------------------------------------------------
  genvar entry;
  generate
    for (entry = 0; entry < 64; entry = entry + 1) begin : g_base
      assign base_table[entry*MW+:MW] = base_reg[entry];
    end
  endgenerate

  assign group_scale_low  = group_reg[g_scalar[0].group_index];
  assign group_scale_high = group_reg[g_scalar[1].group_index];

  // Stage s of the stride pass may issue once rounds 0 to s-1 are written
  assign base_rounds      = base_done_reg ? 3'd7 : base_round_reg;
  assign table_done       = base_done_reg && group_done_reg;
  assign busy             = g_scalar[0].out_valid || g_scalar[1].out_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, MODE_CT, MODE_GS, MODE_SCALE};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
