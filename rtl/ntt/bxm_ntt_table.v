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
    output wire                  table_near,
    output wire                  busy,
    // Contiguous operation of this micro-op in this cycle, for the step
    input  wire                  issue,
    input  wire [           4:0] issue_index,
    input  wire [           2:0] issue_loge,
    input  wire [           2:0] issue_stage,
    // Contiguous operation of the next cycle, for the group-scale read
    input  wire                  prefetch,
    input  wire [           4:0] prefetch_index,
    input  wire [           2:0] prefetch_loge,
    input  wire [           2:0] prefetch_stage,
    // Table reads for the twiddle lanes, group scales a cycle after the issue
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
  localparam integer SCALAR_LAT = MUL_LAT + 1;
  localparam integer BANK_DEPTH = 4 * TAB_GROUPS;
  localparam integer BANK_AW = LOG_TAB + 2;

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
  // psi^(2^(n-1-s)). The contiguous pass scale of group beta is entry
  // (s, j) of the group-scale RAMs, psi^(2^(e-1-s)) psi^(2^(e-s) beta), with
  // j the group's slot in the batch, stepped on by GB groups after every use.
  // Entries of even j sit in bank 0 and odd j in bank 1, so each scalar
  // multiplier reads and writes its own bank.
  reg [MW-1:0] base_reg[0:63];

  wire [2:0] contig_loge = (logn == 4'd12) ? 3'd6 : 3'd7;
  wire [2:0] contig_groups_log = LOG_BUF[2:0] - contig_loge;

  // Stages reach pair 2^(e-1) - 1 for the largest group of 2^e, so the
  // base table stops at 2^(e-1) entries
  wire [2:0] base_round_final = contig_loge - 3'd2;

  // --------------------------------------------------------------------------
  // Table build
  // --------------------------------------------------------------------------
  // Round i doubles a table: entry 2^i + j comes from entry j. The base
  // table and the group scales are built side by side, the group scales in
  // the cycles the base build leaves free while it waits for a round. The
  // stride pass may start on the base table before either is complete.
  // The group build first writes the seeds of entry 0, one stage a cycle.
  reg base_busy_reg;
  reg base_wait_reg;
  reg [2:0] base_round_reg;
  reg [4:0] base_item_reg;
  reg [3:0] base_count_reg;
  reg base_done_reg;
  reg [2:0] base_rounds_reg;

  reg group_busy_reg;
  reg group_seeding_reg;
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
  wire group_issue = group_busy_reg && !group_seeding_reg && !group_wait_reg && !base_issue;
  wire group_stage_last = (group_stage_reg == contig_loge - 3'd1);
  wire [3:0] base_seed = logn - 4'd1 - {1'b0, base_round_reg};
  wire [3:0] group_seed = {1'b0, contig_loge} - {1'b0, group_stage_reg} + {1'b0, group_round_reg};
  wire [3:0] entry_seed = {1'b0, contig_loge} - 4'd1 - {1'b0, group_stage_reg};

  // Results of a round are written back before the next round reads them
  wire base_wait_over = (base_count_reg == SCALAR_LAT[3:0]);
  wire group_wait_over = (group_count_reg == SCALAR_LAT[3:0]);
  wire base_round_last = (base_round_reg == base_round_final);
  wire group_round_last = (group_round_reg == contig_groups_log - 3'd1);
  wire base_finish = base_busy_reg && base_wait_reg && base_wait_over && base_round_last;
  wire group_finish = group_busy_reg && !group_seeding_reg && group_wait_reg && group_wait_over &&
                      group_round_last;

  // Round r + 1 reads an entry of round r no sooner than 2^r items of
  // contiguous stages after its issue, which for r >= 1 is longer than the
  // multiplier latency. Only round 0 and the last round wait for results.
  wire group_wait_needed = (group_round_reg == 3'd0) || group_round_last;

  // Base table
  always @(posedge clk) begin
    if (rst || abort) begin
      base_busy_reg   <= 1'b0;
      base_wait_reg   <= 1'b0;
      base_round_reg  <= 3'd0;
      base_item_reg   <= 5'd0;
      base_count_reg  <= 4'd0;
      base_done_reg   <= 1'b0;
      base_rounds_reg <= 3'd0;
    end else if (init) begin
      base_busy_reg   <= 1'b1;
      base_wait_reg   <= 1'b0;
      base_round_reg  <= 3'd0;
      base_item_reg   <= 5'd0;
      base_count_reg  <= 4'd0;
      base_done_reg   <= 1'b0;
      base_rounds_reg <= 3'd0;
    end else if (base_busy_reg) begin
      if (base_wait_reg) begin
        base_count_reg <= base_count_reg + 4'd1;
        if (base_wait_over) begin
          base_wait_reg   <= 1'b0;
          base_count_reg  <= 4'd0;
          base_round_reg  <= base_round_reg + 3'd1;
          base_rounds_reg <= base_round_last ? 3'd7 : base_round_reg + 3'd1;
          if (base_round_last) begin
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
      group_busy_reg    <= 1'b0;
      group_seeding_reg <= 1'b0;
      group_wait_reg    <= 1'b0;
      group_round_reg   <= 3'd0;
      group_item_reg    <= 5'd0;
      group_stage_reg   <= 3'd0;
      group_count_reg   <= 4'd0;
      group_done_reg    <= 1'b0;
    end else if (init) begin
      group_busy_reg    <= 1'b1;
      group_seeding_reg <= 1'b1;
      group_wait_reg    <= 1'b0;
      group_round_reg   <= 3'd0;
      group_item_reg    <= 5'd0;
      group_stage_reg   <= 3'd0;
      group_count_reg   <= 4'd0;
      group_done_reg    <= 1'b0;
    end else if (group_busy_reg) begin
      if (group_seeding_reg) begin
        group_stage_reg <= group_stage_reg + 3'd1;
        if (group_stage_last) begin
          group_stage_reg   <= 3'd0;
          group_seeding_reg <= 1'b0;
        end
      end else if (group_wait_reg) begin
        group_count_reg <= group_count_reg + 4'd1;
        if (group_wait_over) begin
          group_wait_reg  <= 1'b0;
          group_count_reg <= 4'd0;
          group_round_reg <= group_round_reg + 3'd1;
          if (group_round_last) begin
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
            if (group_wait_needed) begin
              group_wait_reg <= 1'b1;
            end else begin
              group_round_reg <= group_round_reg + 3'd1;
            end
          end
        end
      end
    end
  end

  // Both builds complete, or near it, the base in its last three rounds and
  // the group scales in their last two, about a batch load or more ahead
  reg table_done_reg;
  reg table_near_reg;

  wire base_near = base_done_reg || (base_busy_reg && (base_round_reg + 3'd2 >= base_round_final));
  wire group_near = group_done_reg || (group_busy_reg && !group_seeding_reg &&
                                       (group_round_reg + 3'd2 >= contig_groups_log));

  always @(posedge clk) begin
    if (rst || abort || init) begin
      table_done_reg <= 1'b0;
      table_near_reg <= 1'b0;
    end else begin
      table_done_reg <= (base_done_reg || base_finish) && (group_done_reg || group_finish);
      table_near_reg <= base_near && group_near;
    end
  end

  // --------------------------------------------------------------------------
  // Group-scale RAMs
  // --------------------------------------------------------------------------
  // Both banks are read at one address. An operation spanning two groups
  // reads the even slot from bank 0 and the odd one from bank 1, an
  // operation of one group uses the bank of its slot. The scales of a
  // contiguous operation are read in the cycle before its issue, so the step
  // takes them at the issue and the twiddle lanes a cycle later, from the
  // output registers. A build read is one cycle ahead of its multiply
  // instead. The sequencer also asks for reads that no issue follows, which
  // are dropped until both builds are complete, so they never meet a build
  // write.
  wire [2:0] issue_gpb_log = (issue_loge < LOG_BEAT[2:0]) ? LOG_BEAT[2:0] - issue_loge : 3'd0;
  wire issue_two = (issue_gpb_log != 3'd0);
  wire [3:0] issue_groups_log = LOG_BUF[3:0] - {1'b0, issue_loge};
  wire [3:0] step_seed = {1'b0, issue_loge} - {1'b0, issue_stage} + issue_groups_log;
  wire group_step = issue && !abort;
  wire prefetch_two = (prefetch_loge < LOG_BEAT[2:0]);
  wire [LOG_TAB-1:0] prefetch_slot = group_slot(prefetch_index, prefetch_loge, 0);
  wire [BANK_AW-1:0] prefetch_addr = {prefetch_stage, prefetch_slot[LOG_TAB-1:1]};
  wire [BANK_AW-1:0] build_addr = {group_stage_reg, group_item_reg[LOG_TAB-2:0]};
  wire group_read = group_issue || (prefetch && table_done_reg && !abort);
  wire [BANK_AW-1:0] read_addr = group_issue ? build_addr : prefetch_addr;

  // Read cycle
  reg read_two_reg;
  reg read_odd_reg;

  always @(posedge clk) begin
    read_two_reg <= group_issue || prefetch_two;
    read_odd_reg <= prefetch_slot[0];
  end

  wire [MW-1:0] bank_data[0:1];
  wire [MW-1:0] slot_low = (read_two_reg || !read_odd_reg) ? bank_data[0] : bank_data[1];
  wire [MW-1:0] slot_high = read_two_reg ? bank_data[1] : slot_low;

  // Writes, seeds first, then one result of each scalar multiplier
  wire [1:0] result_valid;
  wire [LOG_TAB+2:0] result_dest[0:1];
  wire [MW-1:0] result[0:1];
  wire [1:0] result_group;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire from_seed = group_seeding_reg && (bank == 0);
      wire from_low = result_group[0] && (result_dest[0][0] == bank);
      wire from_high = result_group[1] && (result_dest[1][0] == bank);
      wire [BANK_AW-1:0] dest = from_low ? {result_dest[0][LOG_TAB+2:LOG_TAB], result_dest[0][LOG_TAB-1:1]} :
                                           {result_dest[1][LOG_TAB+2:LOG_TAB], result_dest[1][LOG_TAB-1:1]};
      wire [BANK_AW-1:0] write_addr = from_seed ? {group_stage_reg, {(LOG_TAB - 1) {1'b0}}} : dest;
      wire write_en = from_seed || from_low || from_high;
      wire [MW-1:0] write_data = from_seed ? seed_reg[entry_seed] : from_low ? result[0] : result[1];

      bxm_ram_tp #(
          .WIDTH(MW),
          .DEPTH(BANK_DEPTH),
          .AW   (BANK_AW)
      ) u_ram (
          .clk    (clk),
          .wr_en  (write_en),
          .wr_addr(write_addr),
          .wr_data(write_data),
          .rd_en  (group_read),
          .rd_addr(read_addr),
          .rd_data(bank_data[bank])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Scalar multipliers: table build, then group-scale steps
  // --------------------------------------------------------------------------
  // Build operands are registered while their RAM read is out. A step
  // takes its prefetched scale at the issue, and no build runs then.
  genvar scalar;
  generate
    for (scalar = 0; scalar < 2; scalar = scalar + 1) begin : g_scalar
      wire [LOG_TAB-1:0] slot = group_slot(issue_index, issue_loge, scalar * (LANES / 2));
      wire [LOG_TAB+2:0] group_index = {issue_stage, slot};
      wire [5:0] base_from = {1'b0, base_item_reg} + ((scalar == 1) ? {1'b0, base_half} : 6'd0);
      wire [5:0] group_item = (group_round_reg == 3'd0) ? 6'd0 : {group_item_reg, scalar[0]};
      wire [LOG_TAB+2:0] group_from = {group_stage_reg, group_item[LOG_TAB-1:0]};
      wire base_build = base_issue && ((scalar == 0) || (base_round_reg != 3'd0));
      wire group_build = group_issue && ((scalar == 0) || (group_round_reg != 3'd0));
      wire step = group_step && ((scalar == 0) || issue_two);
      wire [LOG_TAB+8:0] group_wide = {{(LOG_TAB + 3) {1'b0}}, group_size};
      wire [LOG_TAB+8:0] base_wide = {{(LOG_TAB + 3) {1'b0}}, base_size + base_from};
      wire [LOG_TAB+2:0] dest = base_build ? base_wide[LOG_TAB+2:0] :
                                group_from + group_wide[LOG_TAB+2:0];

      reg valid_reg;
      reg [MUL_LAT-2:0] valid_pipe_reg;
      reg from_base_reg;
      reg [MW-1:0] base_operand_reg;
      reg [MW-1:0] seed_operand_reg;
      reg [LOG_TAB+2:0] dest_reg;
      reg [LOG_TAB+2:0] dest_pipe_reg[0:MUL_LAT-1];
      reg [MUL_LAT-1:0] base_pipe_reg;
      integer stage_index;

      // Only the table index bits of the widened sizes are used
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_wide = &{1'b0, group_wide[LOG_TAB+8:LOG_TAB+3], base_wide[LOG_TAB+8:LOG_TAB+3],
                           group_item[5:LOG_TAB]};
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (rst) begin
          valid_reg      <= 1'b0;
          valid_pipe_reg <= {(MUL_LAT - 1) {1'b0}};
        end else begin
          valid_reg      <= base_build || group_build;
          valid_pipe_reg <= {valid_pipe_reg[MUL_LAT-3:0], valid_reg || step};
        end
      end

      always @(posedge clk) begin
        from_base_reg <= base_build;
        base_operand_reg <= base_reg[base_from];
        seed_operand_reg <= base_build ? seed_reg[base_seed] : seed_reg[group_seed];
        dest_reg <= dest;
      end

      wire [MW-1:0] ram_operand = (scalar == 0) ? slot_low : slot_high;
      wire [MW-1:0] out_r;
      wire out_valid;

      bxm_mulred #(
          .MW(MW)
      ) u_scalar (
          .clk      (clk),
          .rst      (rst),
          .en       (1'b1),
          .p        (p),
          .mu       (mu),
          .in_valid (valid_reg || step),
          .in_a     ((from_base_reg && !step) ? base_operand_reg : ram_operand),
          .in_b     (step ? seed_reg[step_seed] : seed_operand_reg),
          .out_valid(out_valid),
          .out_r    (out_r)
      );

      always @(posedge clk) begin
        dest_pipe_reg[0] <= step ? group_index : dest_reg;
        base_pipe_reg    <= {base_pipe_reg[MUL_LAT-2:0], from_base_reg && !step};
        for (stage_index = 1; stage_index < MUL_LAT; stage_index = stage_index + 1) begin
          dest_pipe_reg[stage_index] <= dest_pipe_reg[stage_index-1];
        end
      end

      wire base_out = base_pipe_reg[MUL_LAT-1];

      assign result_valid[scalar] = out_valid;
      assign result_group[scalar] = out_valid && !base_out;
      assign result_dest[scalar]  = dest_pipe_reg[MUL_LAT-1];
      assign result[scalar]       = out_r;
    end
  endgenerate

  // Base table writes
  always @(posedge clk) begin
    if (init) begin
      base_reg[0] <= {{(MW - 1) {1'b0}}, 1'b1};
    end
    if (result_valid[0] && !result_group[0]) begin
      base_reg[result_dest[0][5:0]] <= result[0];
    end
    if (result_valid[1] && !result_group[1]) begin
      base_reg[result_dest[1][5:0]] <= result[1];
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

  // Group scales to the compute block
  reg [MW-1:0] scale_low_reg;
  reg [MW-1:0] scale_high_reg;

  always @(posedge clk) begin
    scale_low_reg  <= slot_low;
    scale_high_reg <= slot_high;
  end

  assign group_scale_low  = scale_low_reg;
  assign group_scale_high = scale_high_reg;

  // Busy while a scalar multiplier holds an operation. The flag is a
  // register, so each valid pipe stops one stage short of the result.
  reg busy_reg;

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
    end else begin
      busy_reg <= base_issue || group_issue || group_step ||
                  g_scalar[0].valid_reg || g_scalar[1].valid_reg ||
                  (g_scalar[0].valid_pipe_reg != {(MUL_LAT - 1) {1'b0}}) ||
                  (g_scalar[1].valid_pipe_reg != {(MUL_LAT - 1) {1'b0}});
    end
  end

  // Stage s of the stride pass may issue once rounds 0 to s-1 are written
  assign base_rounds = base_rounds_reg;
  assign table_done  = table_done_reg;
  assign table_near  = table_near_reg;
  assign busy        = busy_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, MODE_CT, MODE_GS, MODE_SCALE};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
