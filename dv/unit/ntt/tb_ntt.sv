// ============================================================================
// tb_ntt.sv : bxm_ntt unit bench
// ============================================================================
`include "bxm_defs.vh"

module tb_ntt;

  parameter integer LANES = 64;
  parameter integer AXI_DW = 512;
  parameter integer LOGN_MAX = 14;
  parameter integer LMAX = 8;
  parameter integer MAC_LANES = 64;

  localparam integer MW = `BXM_MW;
  localparam integer ROW_W = LANES * MW;
  localparam integer NMAX = 1 << LOGN_MAX;
  localparam integer LPS = 8;
  localparam integer VEC_MAX = 1_500_000;
  localparam integer WATCHDOG_CYCLES = 3_000_000;
  localparam integer KILL_BOUND = 100;
  localparam integer CHAIN_MAX = 16;
  localparam integer LANE_USE_MIN = 750;

  // --------------------------------------------------------------------------
  // Clock, reset, watchdog
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst = 1'b1;
  int   cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  logic                  uop_valid;
  logic                  uop_ready;
  logic [`BXM_UOP_W-1:0] uop;
  logic                  uop_done;
  logic                  kill_valid;
  logic                  kill_job;
  logic                  kill_ack;
  logic                  req_valid;
  logic                  req_ready;
  logic                  req_write;
  logic                  req_mode;
  logic                  req_job;
  logic [ `BXM_LP_W-1:0] req_lp;
  logic [           9:0] req_row;
  logic [           1:0] req_logn;
  logic [     ROW_W-1:0] req_wdata;
  logic                  rd_valid;
  logic [     ROW_W-1:0] rd_data;
  logic                  c_req_valid;
  logic                  c_req_ready;
  logic [          14:0] c_req_addr;
  logic                  c_rsp_valid;
  logic [          63:0] c_rsp_data;
  logic                  ntt_active;
  logic                  ntt_fire;

  bxm_ntt #(
      .LANES   (LANES),
      .LOGN_MAX(LOGN_MAX)
  ) u_dut (
      .clk        (clk),
      .rst        (rst),
      .uop_valid  (uop_valid),
      .uop_ready  (uop_ready),
      .uop        (uop),
      .uop_done   (uop_done),
      .kill_valid (kill_valid),
      .kill_job   (kill_job),
      .kill_ack   (kill_ack),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req_write  (req_write),
      .req_mode   (req_mode),
      .req_job    (req_job),
      .req_lp     (req_lp),
      .req_row    (req_row),
      .req_logn   (req_logn),
      .req_wdata  (req_wdata),
      .rd_valid   (rd_valid),
      .rd_data    (rd_data),
      .c_req_valid(c_req_valid),
      .c_req_ready(c_req_ready),
      .c_req_addr (c_req_addr),
      .c_rsp_valid(c_rsp_valid),
      .c_rsp_data (c_rsp_data),
      .ntt_active (ntt_active),
      .ntt_fire   (ntt_fire)
  );

  // --------------------------------------------------------------------------
  // Scratchpad and constant port
  // --------------------------------------------------------------------------
  bxm_unit_resp #(
      .LANES(LANES),
      .LPS  (LPS),
      .NMAX (NMAX),
      .UNIT ("bxm_ntt")
  ) u_resp (
      .clk        (clk),
      .rst        (rst),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req_write  (req_write),
      .req_mode   (req_mode),
      .req_lp     (req_lp),
      .req_row    (req_row),
      .req_logn   (req_logn),
      .req_wdata  (req_wdata),
      .rd_valid   (rd_valid),
      .rd_data    (rd_data),
      .c_req_valid(c_req_valid),
      .c_req_ready(c_req_ready),
      .c_req_addr (c_req_addr),
      .c_rsp_valid(c_rsp_valid),
      .c_rsp_data (c_rsp_data)
  );

  initial begin
    u_resp.grant_percent = 75;
    u_resp.const_percent = 75;
    u_resp.only_slot     = 2;
  end

  // --------------------------------------------------------------------------
  // Vectors and scratchpad image
  // --------------------------------------------------------------------------
  logic [63:0] vec[0:VEC_MAX-1];
  logic [35:0] expect_mem[0:LPS-1][0:NMAX-1];
  logic [35:0] middle_mem[0:LPS-1][0:NMAX-1];
  string       vec_dir;

  // --------------------------------------------------------------------------
  // Done, kill and lane-use monitors
  // --------------------------------------------------------------------------
  int done_count = 0;
  int ack_count = 0;
  int active_cycles = 0;
  int fire_cycles = 0;

  // Younger first pass listed ahead of an older inverse still short of its
  // tables
  int ahead_count = 0;

  always @(posedge clk) begin
    if (u_dut.pass_pick && (u_dut.pick_ctx != u_dut.head_reg) && (u_dut.older_pass == 2'd0) &&
        !u_dut.ctx_first_ready[u_dut.head_reg])
      ahead_count++;
  end

  always @(posedge clk) begin
    if (uop_done) done_count++;
    if (kill_ack) ack_count++;
    if (ntt_active) active_cycles++;
    if (ntt_fire) fire_cycles++;
  end

  // --------------------------------------------------------------------------
  // Tasks
  // --------------------------------------------------------------------------
  int position;
  int case_fields[5];
  int case_n;

  function automatic logic [`BXM_UOP_W-1:0] make_uop(input logic job);
    logic [`BXM_UOP_W-1:0] word;
    word                 = '0;
    word[`BXM_UOP_JOB]   = job;
    word[`BXM_UOP_OP]    = 4'(case_fields[0]);
    word[`BXM_UOP_SRC0]  = 9'(case_fields[1]);
    word[`BXM_UOP_SRC1]  = 9'h1FF;
    word[`BXM_UOP_DST]   = 9'(case_fields[2]);
    word[`BXM_UOP_MI]    = 5'(case_fields[3]);
    word[`BXM_UOP_LOGN]  = 2'(case_fields[4]);
    word[`BXM_UOP_SLOT]  = 3'd2;
    word[`BXM_UOP_LIMBS] = 4'd3;
    word[`BXM_UOP_COUNT] = 9'd1;
    return word;
  endfunction

  // Micro-ops are driven from a clocked process, so an offer and its
  // acceptance are seen on the same edge by the bench and the unit
  logic [`BXM_UOP_W-1:0] offer_queue[$];
  int accepted_count = 0;

  always @(posedge clk) begin
    if (rst) begin
      uop_valid <= 1'b0;
      uop       <= '0;
    end else begin
      if (uop_valid && uop_ready) accepted_count <= accepted_count + 1;
      if (!uop_valid || uop_ready) begin
        if (offer_queue.size() != 0) begin
          uop       <= offer_queue.pop_front();
          uop_valid <= 1'b1;
        end else begin
          uop_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst && uop_valid && uop_ready) $fatal(1, "micro-op accepted in reset");
  end

  task automatic send_uop(input logic [`BXM_UOP_W-1:0] word);
    int target;
    target = accepted_count + offer_queue.size() + int'(uop_valid) + 1;
    offer_queue.push_back(word);
    while (accepted_count < target) @(posedge clk);
  endtask

  task automatic load_case;
    int count;
    int lp;
    int base;
    for (int f = 0; f < 5; f++) case_fields[f] = int'(vec[position+f]);
    position += 5;
    case_n = 4096 << case_fields[4];
    foreach (u_resp.words[i]) u_resp.words[i] = 64'hBAD0_0000_0000_0000 + 64'(i);
    base = `BXM_SLOT_MOD_BASE + case_fields[3] * `BXM_SLOT_MOD_STRIDE;
    u_resp.words[base+`BXM_MREC_P]    = vec[position++];
    u_resp.words[base+`BXM_MREC_MU]   = vec[position++];
    u_resp.words[base+`BXM_MREC_NINV] = vec[position++];
    u_resp.words[`BXM_SLOT_W_T]       = vec[position++];
    for (int k = 0; k < 14; k++) u_resp.words[base+`BXM_MREC_PSI_FWD+k] = vec[position++];
    for (int k = 0; k < 14; k++) u_resp.words[base+`BXM_MREC_PSI_INV+k] = vec[position++];
    for (int l = 0; l < LPS; l++) begin
      for (int i = 0; i < case_n; i++) u_resp.mem[l][i] = 36'(l * 7919 + i);
    end
    count = int'(vec[position++]);
    for (int k = 0; k < count; k++) begin
      lp = int'(vec[position++]);
      for (int i = 0; i < case_n; i++) u_resp.mem[lp][i] = vec[position++][35:0];
    end
    expect_mem = u_resp.mem;
    count = int'(vec[position++]);
    for (int k = 0; k < count; k++) begin
      lp = int'(vec[position++]);
      for (int i = 0; i < case_n; i++) expect_mem[lp][i] = vec[position++][35:0];
    end
  endtask

  task automatic check_memory(input int index);
    int errors;
    errors = 0;
    for (int l = 0; l < LPS; l++) begin
      for (int i = 0; i < case_n; i++) begin
        if (u_resp.mem[l][i] !== expect_mem[l][i]) begin
          if (errors < 8) begin
            $display("case %0d: LP %0d coefficient %0d expected %0h got %0h", index, l, i,
                     expect_mem[l][i], u_resp.mem[l][i]);
          end
          errors++;
        end
      end
    end
    if (errors != 0) $fatal(1, "case %0d op %0d N=%0d: %0d wrong coefficients", index,
                            case_fields[0], case_n, errors);
  endtask

  task automatic wait_done(input int limit);
    int start;
    start = cycle;
    while (done_count == 0) begin
      @(posedge clk);
      if (cycle - start > limit) $fatal(1, "no uop_done after %0d cycles", limit);
    end
  endtask

  // --------------------------------------------------------------------------
  // Back-to-back runs
  // --------------------------------------------------------------------------
  int chain_fields[CHAIN_MAX][5];
  int chain_uops;

  task automatic load_chain;
    int logn_code;
    int base;
    logn_code = int'(vec[position++]);
    case_n = 4096 << logn_code;
    foreach (u_resp.words[i]) u_resp.words[i] = 64'hBAD0_0000_0000_0000 + 64'(i);
    for (int mi = 0; mi < 4; mi++) begin
      base = `BXM_SLOT_MOD_BASE + mi * `BXM_SLOT_MOD_STRIDE;
      u_resp.words[base+`BXM_MREC_P]    = vec[position++];
      u_resp.words[base+`BXM_MREC_MU]   = vec[position++];
      u_resp.words[base+`BXM_MREC_NINV] = vec[position++];
      u_resp.words[`BXM_SLOT_W_T]       = vec[position++];
      for (int k = 0; k < 14; k++) u_resp.words[base+`BXM_MREC_PSI_FWD+k] = vec[position++];
      for (int k = 0; k < 14; k++) u_resp.words[base+`BXM_MREC_PSI_INV+k] = vec[position++];
    end
    chain_uops = int'(vec[position++]);
    for (int u = 0; u < chain_uops; u++) begin
      for (int f = 0; f < 5; f++) chain_fields[u][f] = int'(vec[position++]);
    end
    for (int l = 0; l < LPS; l++) begin
      for (int i = 0; i < case_n; i++) u_resp.mem[l][i] = vec[position++][35:0];
    end
    for (int l = 0; l < LPS; l++) begin
      for (int i = 0; i < case_n; i++) middle_mem[l][i] = vec[position++][35:0];
    end
    for (int l = 0; l < LPS; l++) begin
      for (int i = 0; i < case_n; i++) expect_mem[l][i] = vec[position++][35:0];
    end
  endtask

  // Offers the micro-ops as a scoreboard would, each once every earlier one
  // that shares an LP with it is done, and checks each LP at its uop_done
  task automatic run_chain(input int percent, input int gap_max, input logic job,
                           input int first_offer, input bit foreign_kill, output int cycles,
                           output int use_permille, output int forward_permille,
                           output int inverse_permille);
    int start;
    int half_fire;
    int half_active;
    int last_shared;
    int lp;
    int errors;
    u_resp.grant_percent = percent;
    done_count    = 0;
    active_cycles = 0;
    fire_cycles   = 0;
    start         = cycle;
    fork
      begin
        for (int offer = first_offer; offer < chain_uops; offer++) begin
          last_shared = -1;
          for (int e = 0; e < offer; e++) begin
            if ((chain_fields[e][1] == chain_fields[offer][1]) ||
                (chain_fields[e][2] == chain_fields[offer][1]) ||
                (chain_fields[e][1] == chain_fields[offer][2]) ||
                (chain_fields[e][2] == chain_fields[offer][2]))
              last_shared = e;
          end
          while (done_count <= last_shared) @(posedge clk);
          if (gap_max > 0) repeat ($urandom_range(0, gap_max)) @(posedge clk);
          case_fields = chain_fields[offer];
          send_uop(make_uop(job));
        end
      end
      begin
        for (int u = 0; u < chain_uops; u++) begin
          while (done_count <= u) begin
            @(posedge clk);
            if (cycle - start > 400_000) $fatal(1, "back-to-back run: micro-op %0d not done", u);
          end
          lp = chain_fields[u][2];
          errors = 0;
          for (int i = 0; i < case_n; i++) begin
            if (u_resp.mem[lp][i] !== ((u < chain_uops / 2) ? middle_mem[lp][i] : expect_mem[lp][i])) begin
              if (errors < 8) begin
                $display("back-to-back micro-op %0d LP %0d coefficient %0d: got %0h", u, lp, i,
                         u_resp.mem[lp][i]);
              end
              errors++;
            end
          end
          if (errors != 0) begin
            $fatal(1, "back-to-back N=%0d micro-op %0d: %0d wrong coefficients", case_n, u, errors);
          end
          if (u == chain_uops / 2 - 1) begin
            half_fire   = fire_cycles;
            half_active = active_cycles;
          end
        end
      end
      // A kill of the other job must not disturb the held micro-ops
      if (foreign_kill) begin
        repeat (200) @(posedge clk);
        ack_count = 0;
        kill_valid <= 1'b1;
        kill_job   <= !job;
        @(posedge clk);
        kill_valid <= 1'b0;
        repeat (4) @(posedge clk);
        if (ack_count != 1) $fatal(1, "kill of the other job answered %0d times", ack_count);
      end
    join
    repeat (2) @(posedge clk);
    if (done_count != chain_uops) $fatal(1, "%0d uop_done pulses for %0d micro-ops", done_count, chain_uops);
    cycles = cycle - start;
    use_permille = fire_cycles * 1000 / active_cycles;
    forward_permille = half_fire * 1000 / half_active;
    inverse_permille = (fire_cycles - half_fire) * 1000 / (active_cycles - half_active);
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    int cases;
    int rc;
    int start;
    int first_position;
    int chain_position;
    int chains;
    int run_cycles;
    int use_full;
    int use_gaps;
    int use_forward;
    int use_inverse;
    string command;
    string python;

    kill_valid = 1'b0;
    kill_job   = 1'b0;

    // Vectors go to the run folder. The generator is found by walking up from
    // there, because the simulation runs inside the build tree.
    if (!$value$plusargs("outdir=%s", vec_dir)) vec_dir = ".";
    if (!$value$plusargs("python=%s", python)) python = "python3";
    command = {
      "d=$PWD; while [ ! -f $d/dv/unit/ntt/gen_vectors.py ] && [ $d != / ]; do d=$(dirname $d); done; ",
      $sformatf("%s $d/dv/unit/ntt/gen_vectors.py --logn-max %0d --out %s", python, LOGN_MAX, vec_dir)
    };
    rc = $system(command);
    if (rc != 0) $fatal(1, "vector generator failed (%0d)", rc);
    $readmemh({vec_dir, "/cases.hex"}, vec);

    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (3) @(posedge clk);

    cases = int'(vec[0]);
    position = 1;
    first_position = position;
    chain_position = position;
    for (int c = 0; c < cases; c++) begin
      load_case();
      done_count = 0;
      active_cycles = 0;
      fire_cycles = 0;
      start = cycle;
      send_uop(make_uop(c[0]));
      wait_done(200_000);
      repeat (2) @(posedge clk);
      if (done_count != 1) $fatal(1, "case %0d: %0d uop_done pulses", c, done_count);
      check_memory(c);
      $display("case %2d op %0d N=%5d: %6d cycles, lane use %0d.%0d%%", c, case_fields[0], case_n,
               cycle - start, fire_cycles * 100 / active_cycles,
               (fire_cycles * 1000 / active_cycles) % 10);
    end
    chain_position = position;

    // Full grant rate for the lane-use figure
    u_resp.grant_percent = 100;
    position = first_position;
    load_case();
    done_count = 0;
    active_cycles = 0;
    fire_cycles = 0;
    start = cycle;
    send_uop(make_uop(1'b0));
    wait_done(200_000);
    check_memory(100);
    $display("full grant, op %0d N=%0d: %0d cycles, lane use %0d%%", case_fields[0], case_n,
             cycle - start, fire_cycles * 100 / active_cycles);

    // Kill in mid-transform, then the same case again
    u_resp.grant_percent = 75;
    position = first_position;
    load_case();
    done_count = 0;
    ack_count = 0;
    send_uop(make_uop(1'b1));
    repeat (400) @(posedge clk);
    kill_valid <= 1'b1;
    kill_job   <= 1'b1;
    @(posedge clk);
    kill_valid <= 1'b0;
    start = cycle;
    while (ack_count == 0) begin
      @(posedge clk);
      if (cycle - start > KILL_BOUND) $fatal(1, "no kill_ack within %0d cycles", KILL_BOUND);
    end
    repeat (30) @(posedge clk);
    if (done_count != 0) $fatal(1, "uop_done after kill");

    position = first_position;
    load_case();
    done_count = 0;
    send_uop(make_uop(1'b0));
    wait_done(200_000);
    check_memory(101);

    // Round trip through both transforms of the design
    position = first_position;
    load_case();
    begin
      logic [35:0] original[];
      original = new[case_n];
      for (int i = 0; i < case_n; i++) original[i] = u_resp.mem[case_fields[1]][i];
      case_fields[0] = `BXM_NTT_FWD;
      case_fields[2] = 5;
      done_count = 0;
      send_uop(make_uop(1'b0));
      wait_done(200_000);
      case_fields[0] = `BXM_NTT_INV;
      case_fields[1] = 5;
      case_fields[2] = 6;
      done_count = 0;
      send_uop(make_uop(1'b1));
      wait_done(200_000);
      for (int i = 0; i < case_n; i++) begin
        if (u_resp.mem[6][i] !== original[i]) begin
          $fatal(1, "round trip: coefficient %0d expected %0h got %0h", i, original[i], u_resp.mem[6][i]);
        end
      end
      $display("round trip N=%0d passed", case_n);
    end

    // Back-to-back runs at every N, full grant and then random gaps
    position = chain_position;
    chains = int'(vec[position++]);
    for (int c = 0; c < chains; c++) begin
      int chain_start;
      int gap_cycles;
      chain_start = position;
      load_chain();
      run_chain(100, 0, c[0], 0, 1'b0, run_cycles, use_full, use_forward, use_inverse);
      $display("back-to-back N=%5d, full grant:  %6d cycles, lane use %0d.%0d%% (forward %0d.%0d%%, inverse %0d.%0d%%)",
               case_n, run_cycles, use_full / 10, use_full % 10, use_forward / 10, use_forward % 10,
               use_inverse / 10, use_inverse % 10);
      position = chain_start;
      load_chain();
      run_chain(75, 24, !c[0], 0, 1'b1, gap_cycles, use_gaps, use_forward, use_inverse);
      $display("back-to-back N=%5d, random gaps: %6d cycles, lane use %0d.%0d%% (forward %0d.%0d%%, inverse %0d.%0d%%)",
               case_n, gap_cycles, use_gaps / 10, use_gaps % 10, use_forward / 10, use_forward % 10,
               use_inverse / 10, use_inverse % 10);
      if (use_full < LANE_USE_MIN) begin
        $fatal(1, "back-to-back N=%0d: lane use %0d.%0d%% below %0d%%", case_n, use_full / 10,
               use_full % 10, LANE_USE_MIN / 10);
      end
    end

    // Inverse then forward on another modulus, the forward pass first
    load_chain();
    ahead_count = 0;
    run_chain(100, 0, 1'b0, 0, 1'b0, run_cycles, use_full, use_forward, use_inverse);
    if (ahead_count == 0) $fatal(1, "inverse and forward pair: forward first pass never went ahead");
    $display("inverse and forward pair N=%0d: %0d cycles, forward first pass ahead %0d times", case_n,
             run_cycles, ahead_count);

    // Kill with two micro-ops held, then the run again from the start
    position = chain_position + 1;
    load_chain();
    fork
      begin
        for (int u = 0; u < 2; u++) begin
          case_fields = chain_fields[u];
          send_uop(make_uop(1'b1));
        end
      end
    join_none
    repeat (300) @(posedge clk);
    if (u_dut.ctx_valid_reg != 2'b11) $fatal(1, "kill test: two micro-ops not held");
    ack_count  = 0;
    done_count = 0;
    kill_valid <= 1'b1;
    kill_job   <= 1'b1;
    @(posedge clk);
    kill_valid <= 1'b0;
    start = cycle;
    while (ack_count == 0) begin
      @(posedge clk);
      if (cycle - start > KILL_BOUND) $fatal(1, "no kill_ack within %0d cycles", KILL_BOUND);
    end
    repeat (30) @(posedge clk);
    if (done_count != 0) $fatal(1, "uop_done after kill");
    position = chain_position + 1;
    load_chain();
    run_chain(75, 8, 1'b0, 0, 1'b0, run_cycles, use_gaps, use_forward, use_inverse);
    $display("kill with two held, then back-to-back N=%0d passed", case_n);

    // Reset with two micro-ops held, then an offer in the first cycle after it
    position = chain_position + 1;
    load_chain();
    fork
      begin
        for (int u = 0; u < 2; u++) begin
          case_fields = chain_fields[u];
          send_uop(make_uop(1'b0));
        end
      end
    join_none
    repeat (300) @(posedge clk);
    if (u_dut.ctx_valid_reg != 2'b11) $fatal(1, "reset test: two micro-ops not held");
    rst <= 1'b1;
    repeat (4) @(posedge clk);
    position = chain_position + 1;
    load_chain();
    case_fields = chain_fields[0];
    offer_queue.push_back(make_uop(1'b1));
    rst <= 1'b0;
    start = cycle;
    run_chain(75, 8, 1'b1, 1, 1'b0, run_cycles, use_gaps, use_forward, use_inverse);
    $display("reset with two held, then back-to-back N=%0d passed", case_n);

    // Kill of a job the unit does not hold
    ack_count = 0;
    kill_valid <= 1'b1;
    kill_job   <= 1'b1;
    @(posedge clk);
    kill_valid <= 1'b0;
    repeat (5) @(posedge clk);
    if (ack_count != 1) $fatal(1, "idle kill answered %0d times", ack_count);

    $display("%0d cases passed", cases);
    $display("TEST PASSED");
    $finish;
  end

endmodule
