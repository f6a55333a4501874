// ============================================================================
// tb_auto.sv : bxm_auto unit bench
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_auto_defs.vh"

module tb_auto;

  parameter integer LANES = 64;
  parameter integer AXI_DW = 512;
  parameter integer LOGN_MAX = 14;
  parameter integer LMAX = 8;
  parameter integer MAC_LANES = 64;

  localparam integer MW = `BXM_MW;
  localparam integer ROW_W = LANES * MW;
  localparam integer NMAX = 1 << LOGN_MAX;
  localparam integer LPS = 4;
  localparam integer WATCHDOG_CYCLES = 2_000_000;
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

  bxm_auto #(
      .LANES   (LANES),
      .LOGN_MAX(LOGN_MAX),
      .MW      (MW)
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
      .UNIT ("bxm_auto")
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
    u_resp.allow_row   = 1'b0;
    u_resp.check_caddr = 1'b1;
  end

  logic [63:0] case_p;

  // --------------------------------------------------------------------------
  // Done and kill monitors
  // --------------------------------------------------------------------------
  int done_count;
  int ack_count;
  bit expect_accept = 1'b0;

  always @(posedge clk) begin
    if (!rst && uop_done) done_count++;
    if (!rst && kill_ack) ack_count++;
    if (!rst && expect_accept) begin
      if (!(uop_valid && uop_ready)) $fatal(1, "micro-op refused in the first cycle after reset");
      expect_accept = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------
  int            fd;
  int            case_code;
  int            case_n;
  logic [31:0]   case_g;
  logic [MW-1:0] case_in [NMAX];
  logic [MW-1:0] case_out[NMAX];

  task automatic load_case();
    int code;
    code = $fscanf(fd, "%d %h %h", case_code, case_g, case_p);
    if (code != 3) $fatal(1, "bad case header");
    case_n = 1 << (12 + case_code);
    for (int i = 0; i < case_n; i++) begin
      code = $fscanf(fd, "%h", case_in[i]);
      if (code != 1) $fatal(1, "bad input word");
    end
    for (int i = 0; i < case_n; i++) begin
      code = $fscanf(fd, "%h", case_out[i]);
      if (code != 1) $fatal(1, "bad output word");
    end
  endtask

  function automatic logic [`BXM_UOP_W-1:0] make_uop(input int job, input int src, input int dst,
                                                      input int mi, input int slot);
    logic [`BXM_UOP_W-1:0] word;
    word = '0;
    word[`BXM_UOP_JOB] = job[0];
    word[`BXM_UOP_OP] = `BXM_AUTO_MAP;
    word[`BXM_UOP_SRC0] = 9'(src);
    word[`BXM_UOP_SRC1] = 9'h1FF;
    word[`BXM_UOP_DST] = 9'(dst);
    word[`BXM_UOP_MI] = 5'(mi);
    word[`BXM_UOP_LOGN] = 2'(case_code);
    word[`BXM_UOP_SLOT] = 3'(slot);
    word[`BXM_UOP_AUX] = case_g;
    return word;
  endfunction

  task automatic send_uop(input logic [`BXM_UOP_W-1:0] word);
    uop_valid <= 1'b1;
    uop <= word;
    @(posedge clk);
    while (!uop_ready) @(posedge clk);
    uop_valid <= 1'b0;
  endtask

  task automatic prepare(input int src, input int dst, input int mi, input int slot);
    for (int i = 0; i < NMAX; i++) begin
      u_resp.mem[src][i] = (i < case_n) ? case_in[i] : 'x;
      u_resp.mem[dst][i] = MW'({$urandom(), $urandom()});
    end
    u_resp.open_all();
    u_resp.writable[src] = 1'b0;
    u_resp.expect_caddr = {3'(slot), 12'(`BXM_SLOT_MOD_BASE + `BXM_SLOT_MOD_STRIDE * mi + `BXM_MREC_P)};
    u_resp.only_slot = slot;
    u_resp.words[int'(u_resp.expect_caddr[11:0])] = case_p;
  endtask

  task automatic check_result(input int index, input int src, input int dst);
    for (int i = 0; i < case_n; i++) begin
      if (u_resp.mem[dst][i] !== case_out[i]) begin
        $fatal(1, "case %0d (N %0d, g %0d): coefficient %0d expected %0h got %0h", index, case_n,
               case_g, i, case_out[i], u_resp.mem[dst][i]);
      end
      if (u_resp.mem[src][i] !== case_in[i]) $fatal(1, "case %0d: source coefficient %0d changed", index, i);
    end
  endtask

  task automatic wait_done(input int limit);
    int start;
    start = cycle;
    while (done_count == 0) begin
      @(posedge clk);
      if (cycle - start > limit) $fatal(1, "no uop_done after %0d cycles", limit);
    end
  endtask

  task automatic pulse_kill(input int job);
    kill_valid <= 1'b1;
    kill_job   <= job[0];
    @(posedge clk);
    kill_valid <= 1'b0;
  endtask

  task automatic wait_ack(input int acks_seen);
    int start;
    start = cycle;
    while (ack_count == acks_seen) begin
      @(posedge clk);
      if (cycle - start > KILL_BOUND) $fatal(1, "kill_ack later than %0d cycles", KILL_BOUND);
    end
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    string vec_dir;
    string command;
    int    cases;
    int    rc;
    int    src;
    int    dst;
    int    rows;
    int    acks_seen;
    int    start;
    int    busiest;

    uop_valid     = 1'b0;
    uop           = '0;
    kill_valid    = 1'b0;
    kill_job      = 1'b0;
    u_resp.open_all();

    // The generator is found by walking up from the run folder
    if (!$value$plusargs("outdir=%s", vec_dir)) vec_dir = ".";
    command = {
      "d=$PWD; while [ ! -f $d/dv/unit/auto/gen_vectors.py ] && [ $d != / ]; do d=$(dirname $d); done; ",
      $sformatf("python3 $d/dv/unit/auto/gen_vectors.py --logn-max %0d --out %s", LOGN_MAX, vec_dir)
    };
    rc = $system(command);
    if (rc != 0) $fatal(1, "vector generator failed (%0d)", rc);
    fd = $fopen({vec_dir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open cases.txt");
    rc = $fscanf(fd, "%d", cases);

    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (3) @(posedge clk);

    // Every N and element, full grant rate on the last case of each N
    busiest = 0;
    for (int c = 0; c < cases; c++) begin
      load_case();
      src = c % 3;
      dst = src + 1;
      prepare(src, dst, c % 8, (c + 3) % 8);
      u_resp.grant_percent = (c % 6 == 5) ? 100 : 70;
      done_count = 0;
      u_resp.row_reads = 0;
      u_resp.row_writes = 0;
      start = cycle;
      send_uop(make_uop(c % 2, src, dst, c % 8, (c + 3) % 8));
      wait_done(50_000);
      repeat (3) @(posedge clk);
      if (done_count != 1) $fatal(1, "case %0d: %0d uop_done pulses", c, done_count);
      check_result(c, src, dst);
      rows = case_n / LANES;
      if (u_resp.row_reads != rows || u_resp.row_writes != rows) begin
        $fatal(1, "case %0d: %0d reads and %0d writes for %0d rows", c, u_resp.row_reads, u_resp.row_writes, rows);
      end
      $display("case %0d N %0d g %0d: %0d cycles for %0d rows (grant %0d%%)", c, case_n, case_g,
               cycle - start, rows, u_resp.grant_percent);
      if (u_resp.grant_percent == 100 && (cycle - start) > 2 * rows + 60) begin
        $fatal(1, "case %0d: %0d cycles at full grant, above two per row", c, cycle - start);
      end
      busiest = c;
    end

    // Kill of the running job mid-LP, then the same case again
    u_resp.grant_percent = 70;
    done_count = 0;
    prepare(0, 1, 2, 1);
    send_uop(make_uop(1, 0, 1, 2, 1));
    repeat (case_n / LANES / 2) @(posedge clk);
    acks_seen = ack_count;
    pulse_kill(1);
    wait_ack(acks_seen);
    repeat (20) @(posedge clk);
    if (done_count != 0) $fatal(1, "uop_done after a kill");
    if (ack_count != acks_seen + 1) $fatal(1, "%0d kill_ack pulses", ack_count - acks_seen);

    // Kill of a job the unit holds nothing of, while idle
    acks_seen = ack_count;
    pulse_kill(0);
    wait_ack(acks_seen);

    // Kill of the other job while running leaves the result intact
    prepare(0, 1, 2, 1);
    send_uop(make_uop(1, 0, 1, 2, 1));
    repeat (10) @(posedge clk);
    acks_seen = ack_count;
    pulse_kill(0);
    wait_ack(acks_seen);
    wait_done(50_000);
    repeat (3) @(posedge clk);
    if (done_count != 1) $fatal(1, "%0d uop_done pulses after a foreign kill", done_count);
    check_result(busiest, 0, 1);

    // Reset in mid-LP, then a micro-op offered in the first cycle after it
    prepare(0, 1, 2, 1);
    send_uop(make_uop(0, 0, 1, 2, 1));
    repeat (case_n / LANES / 3) @(posedge clk);
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    expect_accept = 1'b1;
    rst <= 1'b0;
    prepare(0, 1, 2, 1);
    done_count = 0;
    uop_valid <= 1'b1;
    uop <= make_uop(1, 0, 1, 2, 1);
    @(posedge clk);
    uop_valid <= 1'b0;
    wait_done(50_000);
    repeat (3) @(posedge clk);
    if (done_count != 1) $fatal(1, "%0d uop_done pulses after a reset", done_count);
    check_result(busiest, 0, 1);

    $fclose(fd);
    $display("TEST PASSED");
    $finish;
  end

endmodule
