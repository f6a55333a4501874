// ============================================================================
// tb_bconv.sv : bxm_bconv unit bench
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_regs_defs.vh"

module tb_bconv;

  parameter integer LANES = 64;
  parameter integer AXI_DW = 512;
  parameter integer LOGN_MAX = 14;
  parameter integer LMAX = 8;
  parameter integer MAC_LANES = 64;

  localparam integer MW = `BXM_MW;
  localparam integer ROW_W = LANES * MW;
  localparam integer NMAX = 1 << 13;
  localparam integer LPS = 40;
  localparam integer SLOTS = 2;
  localparam integer VEC_MAX = 2_000_000;
  localparam integer WATCHDOG_CYCLES = 3_000_000;
  localparam integer KILL_BOUND = 100;
  localparam integer SRC_LP = 3;
  localparam integer DST_LP = 20;
  localparam logic [35:0] MARK = 36'hFFFFFFFFF;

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
  logic                   uop_valid;
  logic                   uop_ready;
  logic [ `BXM_UOP_W-1:0] uop;
  logic                   uop_done;
  logic                   kill_valid;
  logic                   kill_job;
  logic                   kill_ack;
  logic                   req_valid;
  logic                   req_ready;
  logic                   req_write;
  logic                   req_mode;
  logic                   req_job;
  logic [  `BXM_LP_W-1:0] req_lp;
  logic [            9:0] req_row;
  logic [            1:0] req_logn;
  logic [      ROW_W-1:0] req_wdata;
  logic                   rd_valid;
  logic [      ROW_W-1:0] rd_data;
  logic                   c_req_valid;
  logic                   c_req_ready;
  logic [           14:0] c_req_addr;
  logic                   c_rsp_valid;
  logic [           63:0] c_rsp_data;

  bxm_bconv #(
      .LANES    (LANES),
      .MAC_LANES(MAC_LANES),
      .LMAX     (LMAX),
      .MW       (MW)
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
      .c_rsp_data (c_rsp_data)
  );

  // --------------------------------------------------------------------------
  // Scratchpad and constant port
  // --------------------------------------------------------------------------
  bxm_unit_resp #(
      .LANES(LANES),
      .LPS  (LPS),
      .NMAX (NMAX),
      .UNIT ("bxm_bconv")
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
    u_resp.allow_stride = 1'b0;
    u_resp.slots_used   = SLOTS;
    u_resp.read_window(0, 0);
    u_resp.write_window(0, 0);
  end

  int case_n;

  // --------------------------------------------------------------------------
  // Done and kill_ack counters
  // --------------------------------------------------------------------------
  int done_count;
  int ack_count;

  always @(posedge clk) begin
    if (!rst && uop_done) done_count++;
    if (!rst && kill_ack) ack_count++;
  end

  // --------------------------------------------------------------------------
  // Traffic met by a reset
  // --------------------------------------------------------------------------
  int reset_slot_words;
  int reset_lane_strobes;

  always @(posedge clk) begin
    if (rst && c_rsp_valid) reset_slot_words++;
    if (rst && u_dut.group_mul_valid[0]) reset_lane_strobes++;
  end

  // --------------------------------------------------------------------------
  // Vectors and tasks
  // --------------------------------------------------------------------------
  logic [63:0] vec[VEC_MAX];
  int          position;
  int          case_slot, case_limbs, case_logn, case_outs;
  int          input_position, expect_position;
  string       vec_dir;

  task automatic load_case();
    case_slot      = int'(vec[position]);
    case_limbs     = int'(vec[position+1]);
    case_logn      = int'(vec[position+2]);
    case_outs      = int'(vec[position+3]);
    case_n         = 4096 << case_logn;
    u_resp.logn_code = case_logn;
    input_position = position + 4;
    expect_position = input_position + case_limbs * case_n;
    position       = expect_position + case_outs * case_n;
  endtask

  task automatic place_case(input int src, input int dst);
    for (int i = 0; i < case_limbs; i++) begin
      for (int c = 0; c < case_n; c++) begin
        u_resp.mem[src+i][c] = vec[input_position+i*case_n+c][35:0];
      end
    end
    for (int k = 0; k < case_outs; k++) begin
      for (int c = 0; c < case_n; c++) u_resp.mem[dst+k][c] = MARK;
    end
    u_resp.read_window(src, src + case_limbs - 1);
    u_resp.write_window(dst, dst + case_outs - 1);
  endtask

  function automatic logic [`BXM_UOP_W-1:0] make_uop(input int src, input int dst, input bit job);
    logic [`BXM_UOP_W-1:0] word;
    word = '0;
    word[`BXM_UOP_JOB]   = job;
    word[`BXM_UOP_SRC0]  = src[8:0];
    word[`BXM_UOP_DST]   = dst[8:0];
    word[`BXM_UOP_LOGN]  = case_logn[1:0];
    word[`BXM_UOP_SLOT]  = case_slot[2:0];
    word[`BXM_UOP_LIMBS] = case_limbs[3:0];
    return word;
  endfunction

  task automatic send_uop(input logic [`BXM_UOP_W-1:0] word);
    uop_valid <= 1'b1;
    uop       <= word;
    @(posedge clk);
    while (!uop_ready) @(posedge clk);
    uop_valid <= 1'b0;
  endtask

  // A reset of one cycle, with the next micro-op offered so that the unit
  // must take it in the first cycle after the reset
  task automatic reset_with_uop(input logic [`BXM_UOP_W-1:0] word);
    rst       <= 1'b1;
    uop_valid <= 1'b1;
    uop       <= word;
    @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    if (!uop_ready) $fatal(1, "micro-op not taken in the first cycle after reset");
    uop_valid <= 1'b0;
  endtask

  task automatic wait_done(input int limit);
    int start;
    start = cycle;
    while (done_count == 0) begin
      @(posedge clk);
      if (cycle - start > limit) $fatal(1, "no uop_done within %0d cycles", limit);
    end
  endtask

  task automatic check_memory(input int index, input int dst);
    int errors;
    errors = 0;
    for (int k = 0; k < case_outs; k++) begin
      for (int c = 0; c < case_n; c++) begin
        logic [35:0] got, want;
        got  = u_resp.mem[dst+k][c];
        want = vec[expect_position+k*case_n+c][35:0];
        if (got !== want) begin
          if (errors < 8) begin
            $display("case %0d: output %0d coef %0d got %h want %h", index, k, c, got, want);
          end
          errors++;
        end
      end
    end
    if (errors != 0) $fatal(1, "case %0d: %0d wrong residues", index, errors);
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    int    cases;
    int    rc;
    int    start;
    int    first_position;
    int    rows;
    string command;

    uop_valid  = 1'b0;
    uop        = '0;
    kill_valid = 1'b0;
    kill_job   = 1'b0;
    case_n     = 4096;
    u_resp.logn_code = 0;
    done_count = 0;
    ack_count  = 0;

    // Vectors go to the run folder. The generator is found by walking up from
    // there, because the simulation runs inside the build tree.
    if (!$value$plusargs("outdir=%s", vec_dir)) vec_dir = ".";
    command = {
      "d=$PWD; while [ ! -f $d/dv/unit/bconv/gen_vectors.py ] && [ $d != / ]; do d=$(dirname $d); done; ",
      $sformatf("python3 $d/dv/unit/bconv/gen_vectors.py --lmax %0d --logn-max %0d --out %s",
                LMAX, LOGN_MAX, vec_dir)
    };
    rc = $system(command);
    if (rc != 0) $fatal(1, "vector generator failed (%0d)", rc);
    $readmemh({vec_dir, "/slots.hex"}, u_resp.words);
    $readmemh({vec_dir, "/cases.hex"}, vec);

    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (3) @(posedge clk);

    // Every case with random grant gaps
    cases = int'(vec[0]);
    position = 1;
    first_position = position;
    for (int c = 0; c < cases; c++) begin
      int src, dst;
      load_case();
      src = SRC_LP + (c % 3);
      dst = DST_LP + (c % 5);
      place_case(src, dst);
      done_count = 0;
      u_resp.row_reads  = 0;
      u_resp.row_writes = 0;
      start      = cycle;
      send_uop(make_uop(src, dst, c[0]));
      wait_done(400_000);
      repeat (2) @(posedge clk);
      if (done_count != 1) $fatal(1, "case %0d: %0d uop_done pulses", c, done_count);
      check_memory(c, dst);
      rows = case_n / LANES;
      if (u_resp.row_reads != rows * case_limbs) $fatal(1, "case %0d: %0d row reads", c, u_resp.row_reads);
      if (u_resp.row_writes != rows * case_outs) $fatal(1, "case %0d: %0d row writes", c, u_resp.row_writes);
      $display("case %2d slot %0d l=%0d N=%5d |Bsk|=%2d: %6d cycles", c, case_slot, case_limbs,
               case_n, case_outs, cycle - start);
    end

    // Full grant rate, largest limb count of the first slot, for throughput
    u_resp.grant_percent = 100;
    position = first_position;
    for (int c = 0; c < LMAX; c++) load_case();
    place_case(SRC_LP, DST_LP);
    done_count = 0;
    start = cycle;
    send_uop(make_uop(SRC_LP, DST_LP, 1'b0));
    wait_done(400_000);
    check_memory(100, DST_LP);
    $display("l=%0d |Bsk|=%0d N=%0d at full grant: %0d cycles", case_limbs, case_outs, case_n,
             cycle - start);

    // Kill during the constant load and in mid-operation, then run again
    u_resp.grant_percent = 70;
    for (int trial = 0; trial < 2; trial++) begin
      position = first_position;
      for (int c = 0; c < LMAX; c++) load_case();
      place_case(SRC_LP, DST_LP);
      done_count = 0;
      ack_count  = 0;
      send_uop(make_uop(SRC_LP, DST_LP, 1'b1));
      repeat (trial == 0 ? 20 : 2500) @(posedge clk);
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
    place_case(SRC_LP, DST_LP);
    done_count = 0;
    send_uop(make_uop(SRC_LP, DST_LP, 1'b0));
    wait_done(400_000);
    check_memory(101, DST_LP);

    // Resets of one cycle while slot words stream in at one a cycle, and
    // while the lanes of group 0 issue. The micro-op taken in the first
    // cycle after each reset must give the reference result.
    reset_slot_words   = 0;
    reset_lane_strobes = 0;
    for (int trial = 0; trial < 2; trial++) begin
      place_case(SRC_LP, DST_LP);
      u_resp.const_percent = (trial == 0) ? 100 : 60;
      send_uop(make_uop(SRC_LP, DST_LP, 1'b1));
      if (trial == 0) begin
        while (!c_rsp_valid) @(posedge clk);
        repeat (4) @(posedge clk);
      end else begin
        while (!u_dut.group_mul_valid[0]) @(posedge clk);
        repeat (5) @(posedge clk);
      end
      reset_with_uop(make_uop(SRC_LP, DST_LP, 1'b0));

      // Rows written before the reset are marked again
      place_case(SRC_LP, DST_LP);
      u_resp.const_percent = 60;
      u_resp.row_reads  = 0;
      u_resp.row_writes = 0;
      done_count = 0;
      wait_done(400_000);
      repeat (2) @(posedge clk);
      if (done_count != 1) $fatal(1, "reset trial %0d: %0d uop_done pulses", trial, done_count);
      check_memory(102 + trial, DST_LP);
      rows = case_n / LANES;
      if (u_resp.row_reads != rows * case_limbs) begin
        $fatal(1, "reset trial %0d: %0d row reads", trial, u_resp.row_reads);
      end
      if (u_resp.row_writes != rows * case_outs) begin
        $fatal(1, "reset trial %0d: %0d row writes", trial, u_resp.row_writes);
      end
    end
    if (reset_slot_words == 0) $fatal(1, "no reset met a slot word");
    if (reset_lane_strobes == 0) $fatal(1, "no reset met a lane strobe");
    $display("reset in the constant load and in the lanes: both results exact");

    $display("TEST PASSED");
    $finish;
  end

endmodule
