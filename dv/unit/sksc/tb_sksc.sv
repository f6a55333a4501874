// ============================================================================
// tb_sksc.sv : bxm_sksc unit bench
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_regs_defs.vh"
`include "bxm_sksc_defs.vh"

module tb_sksc;

  parameter integer LANES = 64;
  parameter integer AXI_DW = 512;
  parameter integer LOGN_MAX = 14;
  parameter integer LMAX = 8;
  parameter integer MAC_LANES = 64;

  localparam integer MW = `BXM_MW;
  localparam integer TOY_MW = 10;
  localparam integer ROW_W = LANES * MW;
  localparam integer N = 4096;
  localparam integer LPS = 48;
  localparam integer SLOTS = 3;
  localparam integer TOY_SLOT = 2;
  localparam integer VEC_MAX = 2_000_000;
  localparam integer WATCHDOG_CYCLES = 5_000_000;
  localparam integer WATCHDOG_FULL = 400_000_000;
  localparam integer KILL_BOUND = 100;
  localparam integer FOLD_KILL_DELAY = 150;
  localparam integer SRC0_LP = 2;
  localparam integer SRC1_LP = 12;
  localparam integer DST_LP = 26;
  localparam logic [35:0] MARK = 36'hFFFFFFFFF;

  // --------------------------------------------------------------------------
  // Clock, reset, watchdog
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst = 1'b1;
  int   cycle = 0;
  int   watchdog = WATCHDOG_CYCLES;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // --------------------------------------------------------------------------
  // Devices under test, 36-bit and 10-bit residues
  // --------------------------------------------------------------------------
  // Index 0 is the 36-bit unit and index 1 the 10-bit one. Only the active
  // unit sees grants, data and micro-ops.
  logic                  toy;
  logic                  uop_valid  [2];
  logic                  uop_ready  [2];
  logic [`BXM_UOP_W-1:0] uop;
  logic                  uop_done   [2];
  logic                  kill_valid;
  logic                  kill_job;
  logic                  kill_ack   [2];
  logic                  req_valid  [2];
  logic                  req_write  [2];
  logic                  req_mode   [2];
  logic                  req_job    [2];
  logic [ `BXM_LP_W-1:0] req_lp     [2];
  logic [           9:0] req_row    [2];
  logic [           1:0] req_logn   [2];
  logic [     ROW_W-1:0] req_wdata  [2];
  logic                  c_req_valid[2];
  logic [          14:0] c_req_addr [2];
  logic                  req_ready;
  logic                  rd_valid;
  logic [     ROW_W-1:0] rd_data;
  logic                  c_req_ready;
  logic                  c_rsp_valid;
  logic [          63:0] c_rsp_data;

  bxm_sksc #(
      .LANES    (LANES),
      .MAC_LANES(MAC_LANES),
      .LMAX     (LMAX),
      .MW       (MW)
  ) u_dut (
      .clk        (clk),
      .rst        (rst),
      .uop_valid  (uop_valid[0]),
      .uop_ready  (uop_ready[0]),
      .uop        (uop),
      .uop_done   (uop_done[0]),
      .kill_valid (kill_valid && !toy),
      .kill_job   (kill_job),
      .kill_ack   (kill_ack[0]),
      .req_valid  (req_valid[0]),
      .req_ready  (req_ready && !toy),
      .req_write  (req_write[0]),
      .req_mode   (req_mode[0]),
      .req_job    (req_job[0]),
      .req_lp     (req_lp[0]),
      .req_row    (req_row[0]),
      .req_logn   (req_logn[0]),
      .req_wdata  (req_wdata[0]),
      .rd_valid   (rd_valid && !toy),
      .rd_data    (rd_data),
      .c_req_valid(c_req_valid[0]),
      .c_req_ready(c_req_ready && !toy),
      .c_req_addr (c_req_addr[0]),
      .c_rsp_valid(c_rsp_valid && !toy),
      .c_rsp_data (c_rsp_data)
  );

  bxm_sksc #(
      .LANES    (LANES),
      .MAC_LANES(MAC_LANES),
      .LMAX     (LMAX),
      .MW       (TOY_MW)
  ) u_toy (
      .clk        (clk),
      .rst        (rst),
      .uop_valid  (uop_valid[1]),
      .uop_ready  (uop_ready[1]),
      .uop        (uop),
      .uop_done   (uop_done[1]),
      .kill_valid (kill_valid && toy),
      .kill_job   (kill_job),
      .kill_ack   (kill_ack[1]),
      .req_valid  (req_valid[1]),
      .req_ready  (req_ready && toy),
      .req_write  (req_write[1]),
      .req_mode   (req_mode[1]),
      .req_job    (req_job[1]),
      .req_lp     (req_lp[1]),
      .req_row    (req_row[1]),
      .req_logn   (req_logn[1]),
      .req_wdata  (req_wdata[1]),
      .rd_valid   (rd_valid && toy),
      .rd_data    (rd_data),
      .c_req_valid(c_req_valid[1]),
      .c_req_ready(c_req_ready && toy),
      .c_req_addr (c_req_addr[1]),
      .c_rsp_valid(c_rsp_valid && toy),
      .c_rsp_data (c_rsp_data)
  );

  // --------------------------------------------------------------------------
  // Requests of the active unit
  // --------------------------------------------------------------------------
  logic                 side_req_valid;
  logic                 side_req_write;
  logic                 side_req_mode;
  logic [`BXM_LP_W-1:0] side_req_lp;
  logic [          9:0] side_req_row;
  logic [          1:0] side_req_logn;
  logic [    ROW_W-1:0] side_req_wdata;
  logic                 side_c_req_valid;
  logic [         14:0] side_c_req_addr;

  assign side_req_valid   = toy ? req_valid[1] : req_valid[0];
  assign side_req_write   = toy ? req_write[1] : req_write[0];
  assign side_req_mode    = toy ? req_mode[1] : req_mode[0];
  assign side_req_lp      = toy ? req_lp[1] : req_lp[0];
  assign side_req_row     = toy ? req_row[1] : req_row[0];
  assign side_req_logn    = toy ? req_logn[1] : req_logn[0];
  assign side_req_wdata   = toy ? req_wdata[1] : req_wdata[0];
  assign side_c_req_valid = toy ? c_req_valid[1] : c_req_valid[0];
  assign side_c_req_addr  = toy ? c_req_addr[1] : c_req_addr[0];

  always @(posedge clk) begin
    if (!rst && (toy ? req_valid[0] : req_valid[1])) $fatal(1, "request from the idle unit");
  end

  // --------------------------------------------------------------------------
  // Scratchpad and constant port
  // --------------------------------------------------------------------------
  bxm_unit_resp #(
      .LANES(LANES),
      .LPS  (LPS),
      .NMAX (N),
      .UNIT ("bxm_sksc")
  ) u_resp (
      .clk        (clk),
      .rst        (rst),
      .req_valid  (side_req_valid),
      .req_ready  (req_ready),
      .req_write  (side_req_write),
      .req_mode   (side_req_mode),
      .req_lp     (side_req_lp),
      .req_row    (side_req_row),
      .req_logn   (side_req_logn),
      .req_wdata  (side_req_wdata),
      .rd_valid   (rd_valid),
      .rd_data    (rd_data),
      .c_req_valid(side_c_req_valid),
      .c_req_ready(c_req_ready),
      .c_req_addr (side_c_req_addr),
      .c_rsp_valid(c_rsp_valid),
      .c_rsp_data (c_rsp_data)
  );

  initial begin
    u_resp.allow_stride = 1'b0;
    u_resp.logn_code    = 0;
    u_resp.slots_used   = SLOTS;
  end

  // Readable sources and the written destination of the current micro-op
  function automatic void set_windows(input int limbs, input int bsk);
    u_resp.read_window(SRC0_LP, SRC0_LP + limbs - 1);
    for (int k = 0; k < bsk; k++) u_resp.readable[SRC1_LP+k] = 1'b1;
    u_resp.write_window(DST_LP, DST_LP + limbs - 1);
  endfunction

  // --------------------------------------------------------------------------
  // Done and kill_ack counters
  // --------------------------------------------------------------------------
  int done_count;
  int ack_count;

  always @(posedge clk) begin
    if (!rst && (uop_done[0] || uop_done[1])) done_count++;
    if (!rst && (kill_ack[0] || kill_ack[1])) ack_count++;
  end

  // --------------------------------------------------------------------------
  // Micro-op tasks
  // --------------------------------------------------------------------------
  function automatic logic [`BXM_UOP_W-1:0] make_uop(input int slot, input int limbs,
                                                     input bit job);
    logic [`BXM_UOP_W-1:0] word;
    word = '0;
    word[`BXM_UOP_JOB]   = job;
    word[`BXM_UOP_SRC0]  = 9'(SRC0_LP);
    word[`BXM_UOP_SRC1]  = 9'(SRC1_LP);
    word[`BXM_UOP_DST]   = 9'(DST_LP);
    word[`BXM_UOP_LOGN]  = 2'd0;
    word[`BXM_UOP_SLOT]  = slot[2:0];
    word[`BXM_UOP_LIMBS] = limbs[3:0];
    return word;
  endfunction

  task automatic send_uop(input logic [`BXM_UOP_W-1:0] word);
    int side;
    side = toy ? 1 : 0;
    uop_valid[side] <= 1'b1;
    uop             <= word;
    @(posedge clk);
    while (!uop_ready[side]) @(posedge clk);
    uop_valid[side] <= 1'b0;
  endtask

  // A reset of one cycle, with the next micro-op offered so that the unit
  // must take it in the first cycle after the reset
  task automatic reset_with_uop(input logic [`BXM_UOP_W-1:0] word);
    rst          <= 1'b1;
    uop_valid[0] <= 1'b1;
    uop          <= word;
    @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    if (!uop_ready[0]) $fatal(1, "micro-op not taken in the first cycle after reset");
    uop_valid[0] <= 1'b0;
  endtask

  // Windows, counters and marked destination of the next micro-op
  task automatic prepare_uop(input int limbs, input int bsk);
    set_windows(limbs, bsk);
    done_count = 0;
    u_resp.row_reads  = 0;
    u_resp.row_writes = 0;
    for (int i = 0; i < limbs; i++) begin
      for (int c = 0; c < N; c++) u_resp.mem[DST_LP+i][c] = MARK;
    end
  endtask

  task automatic run_uop(input int slot, input int limbs, input int bsk, input bit job);
    prepare_uop(limbs, bsk);
    send_uop(make_uop(slot, limbs, job));
    finish_uop(limbs, bsk);
  endtask

  // One done pulse and the row counts of a whole micro-op
  task automatic finish_uop(input int limbs, input int bsk);
    int start;
    start = cycle;
    while (done_count == 0) begin
      @(posedge clk);
      if (cycle - start > 400_000) $fatal(1, "no uop_done within 400000 cycles");
    end
    repeat (2) @(posedge clk);
    if (done_count != 1) $fatal(1, "%0d uop_done pulses", done_count);
    if (u_resp.row_reads != (limbs + bsk) * N / LANES) $fatal(1, "%0d row reads", u_resp.row_reads);
    if (u_resp.row_writes != limbs * N / LANES) $fatal(1, "%0d row writes", u_resp.row_writes);
  endtask

  // --------------------------------------------------------------------------
  // 36-bit cases from the reference model
  // --------------------------------------------------------------------------
  logic [63:0] vec[VEC_MAX];
  int          position;
  int          case_slot, case_limbs, case_bsk;
  int          expect_position;

  task automatic load_case();
    int in_position;
    case_slot   = int'(vec[position]);
    case_limbs  = int'(vec[position+1]);
    case_bsk    = int'(vec[position+3]);
    in_position = position + 4;
    for (int i = 0; i < case_limbs; i++) begin
      for (int c = 0; c < N; c++) u_resp.mem[SRC0_LP+i][c] = vec[in_position+i*N+c][35:0];
    end
    in_position += case_limbs * N;
    for (int k = 0; k < case_bsk; k++) begin
      for (int c = 0; c < N; c++) u_resp.mem[SRC1_LP+k][c] = vec[in_position+k*N+c][35:0];
    end
    expect_position = in_position + case_bsk * N;
    position = expect_position + case_limbs * N;
  endtask

  task automatic check_case(input int index);
    int errors;
    errors = 0;
    for (int i = 0; i < case_limbs; i++) begin
      for (int c = 0; c < N; c++) begin
        logic [35:0] got, want;
        got  = u_resp.mem[DST_LP+i][c];
        want = vec[expect_position+i*N+c][35:0];
        if (got !== want) begin
          if (errors < 8) $display("case %0d: limb %0d coef %0d got %h want %h", index, i, c, got, want);
          errors++;
        end
      end
    end
    if (errors != 0) $fatal(1, "case %0d: %0d wrong residues", index, errors);
  endtask

  // --------------------------------------------------------------------------
  // 10-bit toy set, expected values computed here
  // --------------------------------------------------------------------------
  longint toy_q, toy_b, toy_s, toy_t, toy_h, toy_big;
  longint crt_q, crt_b, crt_s;
  longint qinv_b, qinv_s, binv_s, nminv_s, mq, nmq;
  longint tuple_q[N], tuple_b[N], tuple_s[N];
  int     exact_count;

  function automatic longint pow_mod(input longint base, input longint exponent, input longint p);
    longint result;
    result = 1;
    base   = base % p;
    while (exponent > 0) begin
      if (exponent[0]) result = result * base % p;
      base = base * base % p;
      exponent = exponent >> 1;
    end
    return result;
  endfunction

  function automatic longint inv_mod(input longint value, input longint p);
    return pow_mod(((value % p) + p) % p, p - 2, p);
  endfunction

  function automatic longint floor_div(input longint a, input longint b);
    if (a >= 0) return a / b;
    return -((-a + b - 1) / b);
  endfunction

  task automatic toy_setup();
    toy_h   = (toy_q - 1) / 2;
    toy_big = toy_q * toy_b * toy_s;
    crt_q   = (toy_b * toy_s) * inv_mod(toy_b * toy_s, toy_q) % toy_big;
    crt_b   = (toy_q * toy_s) * inv_mod(toy_q * toy_s, toy_b) % toy_big;
    crt_s   = (toy_q * toy_b) * inv_mod(toy_q * toy_b, toy_s) % toy_big;
    qinv_b  = inv_mod(toy_q, toy_b);
    qinv_s  = inv_mod(toy_q, toy_s);
    binv_s  = inv_mod(toy_b, toy_s);
    nminv_s = (toy_s - inv_mod(toy_b, toy_s)) % toy_s;
    mq      = toy_b % toy_q;
    nmq     = (toy_q - mq) % toy_q;
  endtask

  // Scale and round, then Shenoy-Kumaresan, written from the formulas
  function automatic longint toy_formula(input longint eq, input longint eb, input longint es);
    longint s, fb, fs, w, gamma, fix;
    s     = (eq * toy_t + toy_h) % toy_q;
    fb    = (eb * toy_t % toy_b * qinv_b + toy_h * qinv_b + (toy_b - s % toy_b) * qinv_b) % toy_b;
    fs    = (es * toy_t % toy_s * qinv_s + toy_h * qinv_s + (toy_s - s % toy_s) * qinv_s) % toy_s;
    w     = fb;
    gamma = (w * binv_s + fs * nminv_s) % toy_s;
    if (2 * gamma > toy_s) fix = (toy_s - gamma) * mq;
    else fix = gamma * nmq;
    return (w + fix) % toy_q;
  endfunction

  // Where 2 |F| < M the output must be F modulo q exactly
  function automatic bit toy_exact(input longint eq, input longint eb, input longint es,
                                   output longint value);
    longint e, f;
    e = (eq * crt_q + eb * crt_b + es * crt_s) % toy_big;
    if (2 * e > toy_big) e = e - toy_big;
    f = floor_div(toy_t * e + toy_h, toy_q);
    value = ((f % toy_q) + toy_q) % toy_q;
    return (2 * (f < 0 ? -f : f) < toy_b);
  endfunction

  task automatic toy_run(input int index);
    int errors;
    for (int c = 0; c < N; c++) begin
      u_resp.mem[SRC0_LP][c]     = 36'(tuple_q[c]);
      u_resp.mem[SRC1_LP][c]     = 36'(tuple_b[c]);
      u_resp.mem[SRC1_LP+1][c] = 36'(tuple_s[c]);
    end
    run_uop(TOY_SLOT, 1, 2, index[0]);
    errors = 0;
    for (int c = 0; c < N; c++) begin
      longint got, want, exact;
      got  = longint'(u_resp.mem[DST_LP][c]);
      want = toy_formula(tuple_q[c], tuple_b[c], tuple_s[c]);
      if (toy_exact(tuple_q[c], tuple_b[c], tuple_s[c], exact)) begin
        exact_count++;
        if (want != exact) $fatal(1, "toy formula disagrees with CRT at (%0d %0d %0d)",
                                  tuple_q[c], tuple_b[c], tuple_s[c]);
      end
      if (got != want) begin
        if (errors < 8) begin
          $display("toy %0d: (%0d %0d %0d) got %0d want %0d", index, tuple_q[c], tuple_b[c],
                   tuple_s[c], got, want);
        end
        errors++;
      end
    end
    if (errors != 0) $fatal(1, "toy run %0d: %0d wrong residues", index, errors);
  endtask

  // Tuple number index of a sweep: integers E from -limit upward, or every
  // (eb, es) pair for the chosen eq values, or every tuple in order
  localparam int SWEEP_E = 0;
  localparam int SWEEP_PAIRS = 1;
  localparam int SWEEP_ALL = 2;

  longint e_limit;
  longint pair_eq[4];

  task automatic toy_tuple(input int mode, input longint index, output longint eq,
                           output longint eb, output longint es);
    longint value;
    case (mode)
      SWEEP_E: begin
        value = index - e_limit;
        eq = ((value % toy_q) + toy_q) % toy_q;
        eb = ((value % toy_b) + toy_b) % toy_b;
        es = ((value % toy_s) + toy_s) % toy_s;
      end
      SWEEP_PAIRS: begin
        eq = pair_eq[index/(toy_b*toy_s)];
        eb = (index / toy_s) % toy_b;
        es = index % toy_s;
      end
      default: begin
        eq = index / (toy_s * toy_b);
        eb = (index / toy_s) % toy_b;
        es = index % toy_s;
      end
    endcase
  endtask

  task automatic toy_sweep(input int mode, input longint count, inout int index);
    longint done;
    done = 0;
    while (done < count) begin
      for (int c = 0; c < N; c++) begin
        longint number;
        number = (done + c < count) ? done + c : count - 1;
        toy_tuple(mode, number, tuple_q[c], tuple_b[c], tuple_s[c]);
      end
      toy_run(index);
      index++;
      done += N;
    end
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    logic [63:0] toy_words[4];
    int    cases;
    int    rc;
    int    start;
    int    first_position;
    int    index;
    longint span;
    string command;
    string vec_dir;

    toy        = 1'b0;
    uop_valid[0] = 1'b0;
    uop_valid[1] = 1'b0;
    uop        = '0;
    kill_valid = 1'b0;
    kill_job   = 1'b0;
    done_count = 0;
    ack_count  = 0;
    set_windows(0, 0);

    // Vectors go to the run folder. The generator is found by walking up from
    // there, because the simulation runs inside the build tree.
    if (!$value$plusargs("outdir=%s", vec_dir)) vec_dir = ".";
    command = {
      "d=$PWD; while [ ! -f $d/dv/unit/sksc/gen_vectors.py ] && [ $d != / ]; do d=$(dirname $d); done; ",
      $sformatf("python3 $d/dv/unit/sksc/gen_vectors.py --lmax %0d --out %s", LMAX, vec_dir)
    };
    rc = $system(command);
    if (rc != 0) $fatal(1, "vector generator failed (%0d)", rc);
    $readmemh({vec_dir, "/slots.hex"}, u_resp.words);
    $readmemh({vec_dir, "/cases.hex"}, vec);
    $readmemh({vec_dir, "/toy.hex"}, toy_words);
    if ($test$plusargs("toy_full")) watchdog = WATCHDOG_FULL;
    toy_q = longint'(toy_words[0]);
    toy_b = longint'(toy_words[1]);
    toy_s = longint'(toy_words[2]);
    toy_t = longint'(toy_words[3]);
    toy_setup();

    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (3) @(posedge clk);

    // 36-bit cases with random grant gaps
    cases = int'(vec[0]);
    position = 1;
    first_position = position;
    for (int c = 0; c < cases; c++) begin
      load_case();
      start = cycle;
      run_uop(case_slot, case_limbs, case_bsk, c[0]);
      check_case(c);
      $display("case %2d slot %0d l=%0d |Bsk|=%2d: %6d cycles", c, case_slot, case_limbs, case_bsk,
               cycle - start);
    end

    // Full grant rate, largest limb count of the first slot, for throughput
    u_resp.grant_percent = 100;
    position = first_position;
    for (int c = 0; c < LMAX; c++) load_case();
    start = cycle;
    run_uop(case_slot, case_limbs, case_bsk, 1'b0);
    check_case(100);
    $display("l=%0d |Bsk|=%0d N=%0d at full grant: %0d cycles", case_limbs, case_bsk, N,
             cycle - start);

    // Kill during the constant load, in mid-operation, and while the Bsk
    // factors are folded after the last slot word has arrived
    u_resp.grant_percent = 70;
    for (int trial = 0; trial < 3; trial++) begin
      done_count = 0;
      ack_count  = 0;
      send_uop(make_uop(case_slot, case_limbs, 1'b1));
      if (trial < 2) begin
        repeat (trial == 0 ? 30 : 4000) @(posedge clk);
      end else begin
        while (!c_req_valid[0]) @(posedge clk);
        while (c_req_valid[0]) @(posedge clk);
        repeat (FOLD_KILL_DELAY) @(posedge clk);
        if (!u_dut.u_const.loaded || u_dut.u_const.fold_done_reg) begin
          $fatal(1, "kill outside the fold of the Bsk factors");
        end
      end
      kill_valid <= 1'b1;
      kill_job   <= 1'b1;
      @(posedge clk);
      kill_valid <= 1'b0;
      start = cycle;
      while (ack_count == 0) begin
        @(posedge clk);
        if (cycle - start > KILL_BOUND) $fatal(1, "no kill_ack within %0d cycles", KILL_BOUND);
      end
      repeat (50) @(posedge clk);
      if (done_count != 0) $fatal(1, "uop_done after kill");
      if (ack_count != 1) $fatal(1, "%0d kill_ack pulses", ack_count);
    end

    // Kill of a job the unit does not hold
    ack_count = 0;
    kill_valid <= 1'b1;
    kill_job   <= 1'b0;
    @(posedge clk);
    kill_valid <= 1'b0;
    repeat (5) @(posedge clk);
    if (ack_count != 1) $fatal(1, "idle kill answered %0d times", ack_count);

    // The killed case again, complete
    position = first_position;
    for (int c = 0; c < LMAX; c++) load_case();
    run_uop(case_slot, case_limbs, case_bsk, 1'b0);
    check_case(101);

    // Resets of one cycle while slot words stream in at one a cycle, and
    // while the lanes issue every cycle. The micro-op taken in the first
    // cycle after each reset must give the reference result.
    for (int trial = 0; trial < 2; trial++) begin
      prepare_uop(case_limbs, case_bsk);
      u_resp.const_percent = (trial == 0) ? 100 : 60;
      send_uop(make_uop(case_slot, case_limbs, 1'b1));
      if (trial == 0) begin
        repeat (40) @(posedge clk);
      end else begin
        while (u_dut.phase_reg != `BXM_SKSC_PH_V) @(posedge clk);
        repeat (5) @(posedge clk);
      end
      reset_with_uop(make_uop(case_slot, case_limbs, 1'b0));
      prepare_uop(case_limbs, case_bsk);
      u_resp.const_percent = 60;
      finish_uop(case_limbs, case_bsk);
      check_case(102 + trial);
    end
    $display("reset in the constant load and in the lanes: both results exact");

    // Toy set: every E whose F lies in the exact range with a margin of q on
    // each side, then every (eb, es) pair for four values of eq. With
    // +toy_full every residue tuple of the three primes is run, which takes
    // about twenty minutes.
    toy = 1'b1;
    @(posedge clk);
    index = 0;
    exact_count = 0;
    e_limit = toy_q * toy_b / (2 * toy_t) + toy_q;
    pair_eq[0] = 0;
    pair_eq[1] = 1;
    pair_eq[2] = (toy_q - 1) / 2;
    pair_eq[3] = toy_q - 1;
    start = cycle;
    toy_sweep(SWEEP_E, 2 * e_limit + 1, index);
    $display("toy E sweep: %0d integers, %0d in the exact range, %0d micro-ops, %0d cycles",
             2 * e_limit + 1, exact_count, index, cycle - start);
    if (exact_count == 0) $fatal(1, "toy E sweep never reached the exact range");
    span = 4 * toy_b * toy_s;
    toy_sweep(SWEEP_PAIRS, span, index);
    $display("toy pair sweep: %0d tuples, %0d micro-ops so far, %0d cycles", span, index,
             cycle - start);
    if ($test$plusargs("toy_full")) begin
      toy_sweep(SWEEP_ALL, toy_big, index);
      $display("toy full sweep: %0d tuples, %0d in the exact range", toy_big, exact_count);
    end

    $display("TEST PASSED");
    $finish;
  end

endmodule
