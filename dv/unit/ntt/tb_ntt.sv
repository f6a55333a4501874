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
  localparam integer VEC_MAX = 1_000_000;
  localparam integer RD_LAT = `BXM_SPAD_RD_LAT;
  localparam integer WATCHDOG_CYCLES = 3_000_000;
  localparam integer KILL_BOUND = 100;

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
  // Vectors and scratchpad image
  // --------------------------------------------------------------------------
  logic [63:0] slot_words[0:`BXM_SLOT_WORDS-1];
  logic [63:0] vec[0:VEC_MAX-1];
  logic [35:0] lp_mem[0:LPS-1][0:NMAX-1];
  logic [35:0] expect_mem[0:LPS-1][0:NMAX-1];
  int          grant_percent = 75;
  string       vec_dir;

  // Coefficient held by lane j of a row, in row or stride mode
  function automatic int coefficient(input logic mode, input logic [1:0] logn, input int row,
                                     input int lane);
    int n;
    int group;
    int groups;
    int rows_per_group;
    n = 4096 << logn;
    group = (n == 4096) ? 64 : 128;
    groups = n / group;
    rows_per_group = groups / LANES;
    if (mode == `BXM_SPAD_ROW) return row * LANES + lane;
    return ((row % rows_per_group) * LANES + lane) * group + row / rows_per_group;
  endfunction

  // --------------------------------------------------------------------------
  // Scratchpad responder, fixed read latency and random grant gaps
  // --------------------------------------------------------------------------
  logic [ ROW_W-1:0] rd_pipe      [RD_LAT];
  logic [RD_LAT-1:0] rd_pipe_valid;

  always @(posedge clk) begin
    if (rst) begin
      req_ready     <= 1'b0;
      rd_pipe_valid <= '0;
    end else begin
      if (req_valid && req_ready) begin
        if (int'(req_lp) >= LPS) $fatal(1, "LP %0d outside the bench", req_lp);
        if ((int'(req_row) + 1) * LANES > (4096 << req_logn)) $fatal(1, "row %0d out of range", req_row);
        for (int j = 0; j < LANES; j++) begin
          int c;
          c = coefficient(req_mode, req_logn, int'(req_row), j);
          if (req_write) lp_mem[req_lp][c] = req_wdata[j*MW+:MW];
          else rd_pipe[0][j*MW+:MW] <= lp_mem[req_lp][c];
        end
      end
      rd_pipe_valid[0] <= req_valid && req_ready && !req_write;
      for (int s = 1; s < RD_LAT; s++) begin
        rd_pipe[s]       <= rd_pipe[s-1];
        rd_pipe_valid[s] <= rd_pipe_valid[s-1];
      end
      req_ready <= ($urandom_range(0, 99) < grant_percent);
    end
  end

  assign rd_valid = rd_pipe_valid[RD_LAT-1];
  assign rd_data  = rd_pipe[RD_LAT-1];

  // --------------------------------------------------------------------------
  // Constant responder, in order, three cycles
  // --------------------------------------------------------------------------
  logic [63:0] c_pipe      [3];
  logic [ 2:0] c_pipe_valid;

  always @(posedge clk) begin
    if (rst) begin
      c_req_ready  <= 1'b0;
      c_pipe_valid <= '0;
    end else begin
      if (c_req_valid && c_req_ready && (c_req_addr[14:12] != 3'd2)) begin
        $fatal(1, "constant read from slot %0d", c_req_addr[14:12]);
      end
      c_pipe[0]       <= slot_words[c_req_addr[11:0]];
      c_pipe_valid[0] <= c_req_valid && c_req_ready;
      c_pipe[1]       <= c_pipe[0];
      c_pipe_valid[1] <= c_pipe_valid[0];
      c_pipe[2]       <= c_pipe[1];
      c_pipe_valid[2] <= c_pipe_valid[1];
      c_req_ready     <= ($urandom_range(0, 3) != 0);
    end
  end

  assign c_rsp_valid = c_pipe_valid[2];
  assign c_rsp_data  = c_pipe[2];

  // --------------------------------------------------------------------------
  // Done, kill and lane-use monitors
  // --------------------------------------------------------------------------
  int done_count = 0;
  int ack_count = 0;
  int active_cycles = 0;
  int fire_cycles = 0;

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

  task automatic send_uop(input logic [`BXM_UOP_W-1:0] word);
    uop       <= word;
    uop_valid <= 1'b1;
    do @(posedge clk); while (!uop_ready);
    uop_valid <= 1'b0;
  endtask

  task automatic load_case;
    int count;
    int lp;
    int base;
    for (int f = 0; f < 5; f++) case_fields[f] = int'(vec[position+f]);
    position += 5;
    case_n = 4096 << case_fields[4];
    foreach (slot_words[i]) slot_words[i] = 64'hBAD0_0000_0000_0000 + 64'(i);
    base = `BXM_SLOT_MOD_BASE + case_fields[3] * `BXM_SLOT_MOD_STRIDE;
    slot_words[base+`BXM_MREC_P]    = vec[position++];
    slot_words[base+`BXM_MREC_MU]   = vec[position++];
    slot_words[base+`BXM_MREC_NINV] = vec[position++];
    slot_words[`BXM_SLOT_W_T]       = vec[position++];
    for (int k = 0; k < 14; k++) slot_words[base+`BXM_MREC_PSI_FWD+k] = vec[position++];
    for (int k = 0; k < 14; k++) slot_words[base+`BXM_MREC_PSI_INV+k] = vec[position++];
    for (int l = 0; l < LPS; l++) begin
      for (int i = 0; i < case_n; i++) lp_mem[l][i] = 36'(l * 7919 + i);
    end
    count = int'(vec[position++]);
    for (int k = 0; k < count; k++) begin
      lp = int'(vec[position++]);
      for (int i = 0; i < case_n; i++) lp_mem[lp][i] = vec[position++][35:0];
    end
    expect_mem = lp_mem;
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
        if (lp_mem[l][i] !== expect_mem[l][i]) begin
          if (errors < 8) begin
            $display("case %0d: LP %0d coefficient %0d expected %0h got %0h", index, l, i,
                     expect_mem[l][i], lp_mem[l][i]);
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
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    int cases;
    int rc;
    int start;
    int first_position;
    string command;

    uop_valid  = 1'b0;
    uop        = '0;
    kill_valid = 1'b0;
    kill_job   = 1'b0;

    // Vectors go to the run folder. The generator is found by walking up from
    // there, because the simulation runs inside the build tree.
    if (!$value$plusargs("outdir=%s", vec_dir)) vec_dir = ".";
    command = {
      "d=$PWD; while [ ! -f $d/dv/unit/ntt/gen_vectors.py ] && [ $d != / ]; do d=$(dirname $d); done; ",
      $sformatf("python3 $d/dv/unit/ntt/gen_vectors.py --logn-max %0d --out %s", LOGN_MAX, vec_dir)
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

    // Full grant rate for the lane-use figure
    grant_percent = 100;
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
    grant_percent = 75;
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
      for (int i = 0; i < case_n; i++) original[i] = lp_mem[case_fields[1]][i];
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
        if (lp_mem[6][i] !== original[i]) begin
          $fatal(1, "round trip: coefficient %0d expected %0h got %0h", i, original[i], lp_mem[6][i]);
        end
      end
      $display("round trip N=%0d passed", case_n);
    end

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
