// ============================================================================
// tb_mmul.sv : bxm_mmul unit bench
// ============================================================================
`include "bxm_defs.vh"

module tb_mmul;

  parameter integer LANES = 64;
  parameter integer AXI_DW = 512;
  parameter integer LOGN_MAX = 14;
  parameter integer LMAX = 8;
  parameter integer MAC_LANES = 64;

  localparam integer MW = `BXM_MW;
  localparam integer ROW_W = LANES * MW;
  localparam integer NMAX = 1 << LOGN_MAX;
  localparam integer LPS = 32;
  localparam integer VEC_MAX = 2_000_000;
  localparam integer COEF_PER_BEAT = AXI_DW / 64;
  localparam integer WATCHDOG_CYCLES = 5_000_000;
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
  logic                     uop_valid;
  logic                     uop_ready;
  logic [   `BXM_UOP_W-1:0] uop;
  logic                     uop_done;
  logic                     kill_valid;
  logic                     kill_job;
  logic                     kill_ack;
  logic                     req_valid;
  logic                     req_ready;
  logic                     req_write;
  logic                     req_mode;
  logic                     req_job;
  logic [    `BXM_LP_W-1:0] req_lp;
  logic [              9:0] req_row;
  logic [              1:0] req_logn;
  logic [        ROW_W-1:0] req_wdata;
  logic                     rd_valid;
  logic [        ROW_W-1:0] rd_data;
  logic                     c_req_valid;
  logic                     c_req_ready;
  logic [             14:0] c_req_addr;
  logic                     c_rsp_valid;
  logic [             63:0] c_rsp_data;
  logic                     ks_valid;
  logic                     ks_ready;
  logic [       AXI_DW-1:0] ks_data;

  bxm_mmul #(
      .LANES (LANES),
      .AXI_DW(AXI_DW)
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
      .ks_valid   (ks_valid),
      .ks_ready   (ks_ready),
      .ks_data    (ks_data)
  );

  // Every lane's result valid matches the issue-side count that the unit
  // writes its results by
  always @(posedge clk) begin
    if (!rst && (u_dut.lane_valid !== {LANES{u_dut.result_out}})) begin
      $fatal(1, "lane result valids %0h against the issue-side count %0d at cycle %0d",
             u_dut.lane_valid, u_dut.result_out, cycle);
    end
  end

  // --------------------------------------------------------------------------
  // Vectors
  // --------------------------------------------------------------------------
  logic [63:0] vec[0:VEC_MAX-1];
  logic [35:0] expect_mem[0:LPS-1][0:NMAX-1];
  logic [35:0] key_words[$];
  int          key_percent = 80;
  string       vec_dir;

  // --------------------------------------------------------------------------
  // Scratchpad and constant port
  // --------------------------------------------------------------------------
  bxm_unit_resp #(
      .LANES(LANES),
      .LPS  (LPS),
      .NMAX (NMAX),
      .UNIT ("bxm_mmul")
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
    u_resp.allow_stride  = 1'b0;
    u_resp.only_slot     = 5;
  end

  // --------------------------------------------------------------------------
  // Key stream source with random gaps
  // --------------------------------------------------------------------------
  logic key_enable;

  always @(posedge clk) begin
    if (rst || !key_enable) begin
      ks_valid <= 1'b0;
    end else begin
      if (ks_valid && ks_ready) begin
        for (int c = 0; c < COEF_PER_BEAT; c++) void'(key_words.pop_front());
      end
      if ((!ks_valid || ks_ready) && ($urandom_range(0, 99) < key_percent) &&
          (key_words.size() >= COEF_PER_BEAT)) begin
        ks_valid <= 1'b1;
        for (int c = 0; c < COEF_PER_BEAT; c++) begin
          // Upper word bits carry noise the unit must ignore
          ks_data[c*64+:64] <= {28'hABCDEF1, key_words[c]};
        end
      end else if (ks_valid && ks_ready) begin
        ks_valid <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Done and kill monitors
  // --------------------------------------------------------------------------
  int done_count = 0;
  int ack_count = 0;

  always @(posedge clk) begin
    if (uop_done) done_count++;
    if (kill_ack) ack_count++;
  end

  // --------------------------------------------------------------------------
  // Tasks
  // --------------------------------------------------------------------------
  task automatic send_uop(input logic [`BXM_UOP_W-1:0] word);
    uop       <= word;
    uop_valid <= 1'b1;
    do @(posedge clk); while (!uop_ready);
    uop_valid <= 1'b0;
  endtask

  function automatic logic [`BXM_UOP_W-1:0] make_uop(input int fields[9], input logic job);
    logic [`BXM_UOP_W-1:0] word;
    word                  = '0;
    word[`BXM_UOP_JOB]    = job;
    word[`BXM_UOP_OP]     = 4'(fields[0]);
    word[`BXM_UOP_SRC0]   = 9'(fields[1]);
    word[`BXM_UOP_SRC1]   = 9'(fields[2]);
    word[`BXM_UOP_DST]    = 9'(fields[3]);
    word[`BXM_UOP_MI]     = 5'(fields[4]);
    word[`BXM_UOP_LOGN]   = 2'(fields[5]);
    word[`BXM_UOP_SLOT]   = 3'd5;
    word[`BXM_UOP_LIMBS]  = 4'(fields[6]);
    word[`BXM_UOP_IDX]    = 4'(fields[7]);
    word[`BXM_UOP_COUNT]  = 9'(fields[8]);
    word[`BXM_UOP_AUX]    = 32'hDEAD_BEEF;
    return word;
  endfunction

  function automatic int expect_writes(input int op);
    case (op)
      `BXM_MMUL_TENSOR: return 3;
      `BXM_MMUL_KEYMAC: return 2;
      default:          return 1;
    endcase
  endfunction

  function automatic int expect_reads(input int op, input int count);
    case (op)
      `BXM_MMUL_COPY:   return 1;
      `BXM_MMUL_TENSOR: return 4;
      `BXM_MMUL_KEYMAC: return count;
      default:          return 2;
    endcase
  endfunction

  int position;
  int case_fields[9];
  int case_n;

  // Loads one case into the scratchpad and the expected image
  task automatic load_case;
    int inputs;
    int outputs;
    int keys;
    int lp;
    for (int f = 0; f < 9; f++) case_fields[f] = int'(vec[position+f]);
    position += 9;
    case_n = 4096 << case_fields[5];
    for (int l = 0; l < LPS; l++) begin
      for (int i = 0; i < case_n; i++) u_resp.mem[l][i] = 36'(l * 7919 + i);
    end
    inputs = int'(vec[position++]);
    for (int k = 0; k < inputs; k++) begin
      lp = int'(vec[position++]);
      for (int i = 0; i < case_n; i++) u_resp.mem[lp][i] = vec[position++][35:0];
    end
    expect_mem = u_resp.mem;
    key_words.delete();
    keys = int'(vec[position++]);
    for (int k = 0; k < keys; k++) key_words.push_back(vec[position++][35:0]);
    outputs = int'(vec[position++]);
    for (int k = 0; k < outputs; k++) begin
      lp = int'(vec[position++]);
      for (int i = 0; i < case_n; i++) expect_mem[lp][i] = vec[position++][35:0];
    end
  endtask

  task automatic check_memory(input int index);
    for (int l = 0; l < LPS; l++) begin
      for (int i = 0; i < case_n; i++) begin
        if (u_resp.mem[l][i] !== expect_mem[l][i]) begin
          $fatal(1, "case %0d op %0d: LP %0d coefficient %0d expected %0h got %0h", index,
                 case_fields[0], l, i, expect_mem[l][i], u_resp.mem[l][i]);
        end
      end
    end
  endtask

  task automatic wait_done(input int limit);
    int start;
    start = cycle;
    while (done_count == 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $fatal(1, "no uop_done after %0d cycles (state %0d, read row %0d, term row %0d, write row %0d, keys left %0d)",
               limit, u_dut.state_reg, u_dut.rd_row_reg, u_dut.term_row_reg, u_dut.wr_row_reg,
               key_words.size());
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    int cases;
    int rc;
    int start;
    int first_case_position;
    int keymac_position;
    int case_position;
    string command;

    uop_valid  = 1'b0;
    uop        = '0;
    kill_valid = 1'b0;
    kill_job   = 1'b0;
    key_enable = 1'b0;

    // Vectors go to the run folder. The generator is found by walking up from
    // there, because the simulation runs inside the build tree.
    if (!$value$plusargs("outdir=%s", vec_dir)) vec_dir = ".";
    command = {
      "d=$PWD; while [ ! -f $d/dv/unit/mmul/gen_vectors.py ] && [ $d != / ]; do d=$(dirname $d); done; ",
      $sformatf("python3 $d/dv/unit/mmul/gen_vectors.py --lanes %0d --logn-max %0d --out %s",
                LANES, LOGN_MAX, vec_dir)
    };
    rc = $system(command);
    if (rc != 0) $fatal(1, "vector generator failed (%0d)", rc);
    $readmemh({vec_dir, "/slot.hex"}, u_resp.words);
    $readmemh({vec_dir, "/cases.hex"}, vec);

    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (3) @(posedge clk);

    // Every case with random grant gaps
    cases = int'(vec[0]);
    position = 1;
    first_case_position = position;
    for (int c = 0; c < cases; c++) begin
      logic [`BXM_UOP_W-1:0] word;
      int rows;
      case_position = position;
      load_case();
      if (case_fields[0] == `BXM_MMUL_KEYMAC) keymac_position = case_position;
      word = make_uop(case_fields, c[0]);
      done_count = 0;
      u_resp.row_reads = 0;
      u_resp.row_writes = 0;
      key_enable = 1'b1;
      start = cycle;
      send_uop(word);
      wait_done(400_000);
      repeat (2) @(posedge clk);
      if (done_count != 1) $fatal(1, "case %0d: %0d uop_done pulses", c, done_count);
      if (key_words.size() != 0) $fatal(1, "case %0d: %0d key words left", c, key_words.size());
      key_enable = 1'b0;
      check_memory(c);
      rows = case_n / LANES;
      if (u_resp.row_writes != rows * expect_writes(case_fields[0])) begin
        $fatal(1, "case %0d: %0d row writes", c, u_resp.row_writes);
      end
      if (u_resp.row_reads != rows * expect_reads(case_fields[0], case_fields[8])) begin
        $fatal(1, "case %0d: %0d row reads", c, u_resp.row_reads);
      end
      $display("case %2d op %0d N=%5d: %6d cycles, %0d rows, %0d reads, %0d writes", c,
               case_fields[0], case_n, cycle - start, rows, u_resp.row_reads, u_resp.row_writes);
    end

    // Full grant rate, one ADD, for the row-port throughput
    u_resp.grant_percent = 100;
    position = first_case_position;
    load_case();
    done_count = 0;
    start = cycle;
    send_uop(make_uop(case_fields, 1'b0));
    wait_done(100_000);
    check_memory(100);
    $display("ADD at full grant: %0d cycles for %0d rows", cycle - start, case_n / LANES);

    // Kill in mid-operation, then the same case again
    u_resp.grant_percent = 75;
    position = first_case_position;
    load_case();
    done_count = 0;
    ack_count = 0;
    send_uop(make_uop(case_fields, 1'b1));
    repeat (150) @(posedge clk);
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
    if (ack_count != 1) $fatal(1, "%0d kill_ack pulses", ack_count);

    // Kill of a job the unit does not hold
    ack_count = 0;
    kill_valid <= 1'b1;
    kill_job   <= 1'b0;
    @(posedge clk);
    kill_valid <= 1'b0;
    repeat (5) @(posedge clk);
    if (ack_count != 1) $fatal(1, "idle kill answered %0d times", ack_count);

    position = first_case_position;
    load_case();
    done_count = 0;
    send_uop(make_uop(case_fields, 1'b0));
    wait_done(100_000);
    check_memory(101);

    // Kill during the key stream; the key source stops as bxm_dma would
    position = keymac_position;
    load_case();
    done_count = 0;
    ack_count = 0;
    key_enable = 1'b1;
    send_uop(make_uop(case_fields, 1'b1));
    repeat (700) @(posedge clk);
    kill_valid <= 1'b1;
    kill_job   <= 1'b1;
    @(posedge clk);
    kill_valid <= 1'b0;
    key_enable = 1'b0;
    start = cycle;
    while (ack_count == 0) begin
      @(posedge clk);
      if (cycle - start > KILL_BOUND) $fatal(1, "no kill_ack within %0d cycles", KILL_BOUND);
    end
    repeat (30) @(posedge clk);
    if (done_count != 0) $fatal(1, "uop_done after kill during the key stream");

    position = keymac_position;
    load_case();
    done_count = 0;
    key_enable = 1'b1;
    send_uop(make_uop(case_fields, 1'b0));
    wait_done(400_000);
    key_enable = 1'b0;
    check_memory(102);

    $display("%0d cases passed", cases);
    $display("TEST PASSED");
    $finish;
  end

endmodule
