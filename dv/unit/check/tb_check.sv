// ============================================================================
// tb_check.sv : header classes, priority, range and CRC checks
// ============================================================================
`timescale 1ns / 1ps
`include "bxm_defs.vh"

module tb_check #(
    parameter LANES     = 64,
    parameter AXI_DW    = 512,
    parameter LOGN_MAX  = 14,
    parameter LMAX      = 8,
    parameter MAC_LANES = 64
);

  localparam int WPB = AXI_DW / 64;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int SLOT_A = 2;  // log2 N 12, L = LMAX
  localparam int SLOT_B = 4;  // log2 N 13, L = 2
  localparam int SLOT_C = 5;  // log2 N 12, L = 2
  localparam logic [63:0] T_VALUE = 64'd65537;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic              chk_start_valid = 1'b0;
  logic              chk_start_job = 1'b0;
  logic [       7:0] chk_start_op = '0;
  logic [       2:0] chk_start_slot = '0;
  logic [      31:0] chk_start_galois = '0;
  logic              kill_valid = 1'b0;
  logic              kill_job = 1'b0;
  logic              c_req_valid;
  logic              c_req_ready = 1'b0;
  logic [      14:0] c_req_addr;
  logic              c_rsp_valid = 1'b0;
  logic [      63:0] c_rsp_data = '0;
  logic              ing_valid = 1'b0;
  logic [AXI_DW-1:0] ing_data = '0;
  logic              ing_hdr = 1'b0;
  logic              ing_job = 1'b0;
  logic [       1:0] ing_body = '0;
  logic [       4:0] ing_mi = '0;
  logic              ing_first = 1'b0;
  logic              ing_last = 1'b0;
  logic              crc_valid = 1'b0;
  logic              crc_job = 1'b0;
  logic [       1:0] crc_body = '0;
  logic [      31:0] crc_value = '0;
  logic              chk_hdr_valid;
  logic              chk_hdr_job;
  logic [       7:0] chk_hdr_status;
  logic [       3:0] chk_hdr_limbs;
  logic [       1:0] chk_hdr_logn;
  logic [       7:0] chk_hdr_level;
  logic [      15:0] chk_hdr_noise;
  logic              chk_err_valid;
  logic              chk_err_job;
  logic [       7:0] chk_err_status;
  logic              chk_pass_valid;
  logic              chk_pass_job;
  logic [      31:0] chk_res_crc0;
  logic [      31:0] chk_res_crc1;

  bxm_check #(
      .LANES    (LANES),
      .AXI_DW   (AXI_DW),
      .LOGN_MAX (LOGN_MAX),
      .LMAX     (LMAX),
      .MAC_LANES(MAC_LANES)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .chk_start_valid (chk_start_valid),
      .chk_start_job   (chk_start_job),
      .chk_start_op    (chk_start_op),
      .chk_start_slot  (chk_start_slot),
      .chk_start_galois(chk_start_galois),
      .kill_valid      (kill_valid),
      .kill_job        (kill_job),
      .c_req_valid     (c_req_valid),
      .c_req_ready     (c_req_ready),
      .c_req_addr      (c_req_addr),
      .c_rsp_valid     (c_rsp_valid),
      .c_rsp_data      (c_rsp_data),
      .ing_valid       (ing_valid),
      .ing_data        (ing_data),
      .ing_hdr         (ing_hdr),
      .ing_job         (ing_job),
      .ing_body        (ing_body),
      .ing_mi          (ing_mi),
      .ing_first       (ing_first),
      .ing_last        (ing_last),
      .crc_valid       (crc_valid),
      .crc_job         (crc_job),
      .crc_body        (crc_body),
      .crc_value       (crc_value),
      .chk_hdr_valid   (chk_hdr_valid),
      .chk_hdr_job     (chk_hdr_job),
      .chk_hdr_status  (chk_hdr_status),
      .chk_hdr_limbs   (chk_hdr_limbs),
      .chk_hdr_logn    (chk_hdr_logn),
      .chk_hdr_level   (chk_hdr_level),
      .chk_hdr_noise   (chk_hdr_noise),
      .chk_err_valid   (chk_err_valid),
      .chk_err_job     (chk_err_job),
      .chk_err_status  (chk_err_status),
      .chk_pass_valid  (chk_pass_valid),
      .chk_pass_job    (chk_pass_job),
      .chk_res_crc0    (chk_res_crc0),
      .chk_res_crc1    (chk_res_crc1)
  );

  // ==========================================================================
  // Watchdog and checks
  // ==========================================================================
  int cycle = 0;
  int checks = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: bench stuck at cycle %0d", cycle);
  end

  task automatic expect_eq(input string what, input logic [63:0] got, input logic [63:0] want);
    checks++;
    if (got !== want) $fatal(1, "%s: got 0x%0h, expected 0x%0h", what, got, want);
  endtask

  // ==========================================================================
  // Slots and the constant port responder
  // ==========================================================================
  logic [63:0] slot_mem[8][`BXM_SLOT_WORDS];
  int          slot_logn[8];
  int          slot_limbs[8];
  int          slot_psid[8];

  function automatic logic [63:0] modulus(input int slot, input int mi);
    return (64'd1 << 35) + 64'd1 + (64'(mi * 131 + slot * 7 + 3) << 15);
  endfunction

  // Noise constants of operation op at limb count l
  function automatic logic [15:0] k1_of(input int slot, input logic [7:0] op, input int l);
    int value = int'(op) * 40 - 150 + l * 3 + slot;
    return 16'(value);
  endfunction

  function automatic logic [15:0] k2_of(input int slot, input logic [7:0] op, input int l);
    return 16'(200 + int'(op) * 11 + l + slot);
  endfunction

  function automatic logic [15:0] limit_of(input int slot, input int l);
    return 16'(16'h0800 + l * 16 + slot);
  endfunction

  task automatic build_slot(input int slot, input int logn, input int limbs, input int psid);
    logic [63:0] info = '0;
    slot_logn[slot]  = logn;
    slot_limbs[slot] = limbs;
    slot_psid[slot]  = psid;
    foreach (slot_mem[slot][w]) slot_mem[slot][w] = {$urandom, $urandom};
    info[`BXM_SLOT_PSID] = 8'(psid);
    info[`BXM_SLOT_LOGN] = 8'(logn);
    info[`BXM_SLOT_L] = 8'(limbs);
    info[`BXM_SLOT_NB] = 8'(limbs + 2);
    info[`BXM_SLOT_LOG_MTILDE] = 8'd16;
    slot_mem[slot][0] = info;
    slot_mem[slot][1] = T_VALUE;
    for (int mi = 0; mi < 20; mi++) slot_mem[slot][16+32*mi] = modulus(slot, mi);
    for (int l = 1; l <= 8; l++) begin
      int base = 1024 + 384 * (l - 1);
      slot_mem[slot][base] = {$urandom, 16'(limit_of(slot, l))};
      slot_mem[slot][base+1] = {k2_of(slot, `BXM_OP_PTADD, l), k1_of(slot, `BXM_OP_PTADD, l),
                                k2_of(slot, `BXM_OP_ADD, l), k1_of(slot, `BXM_OP_ADD, l)};
      slot_mem[slot][base+2] = {k2_of(slot, `BXM_OP_CTMUL, l), k1_of(slot, `BXM_OP_CTMUL, l),
                                k2_of(slot, `BXM_OP_PTMUL, l), k1_of(slot, `BXM_OP_PTMUL, l)};
      slot_mem[slot][base+3] = {k2_of(slot, `BXM_OP_MODDROP, l),
                                k1_of(slot, `BXM_OP_MODDROP, l),
                                k2_of(slot, `BXM_OP_ROTATE, l), k1_of(slot, `BXM_OP_ROTATE, l)};
    end
  endtask

  // Requests taken at random, answered exactly three cycles later
  logic [63:0] rsp_pipe[3];
  logic [ 2:0] rsp_valid_pipe;
  bit          const_stall = 1'b1;

  initial rsp_valid_pipe = '0;

  always @(negedge clk) begin
    c_rsp_valid = rsp_valid_pipe[2];
    c_rsp_data  = rsp_pipe[2];
    rsp_pipe[2] = rsp_pipe[1];
    rsp_pipe[1] = rsp_pipe[0];
    rsp_valid_pipe = {rsp_valid_pipe[1:0], 1'b0};
    c_req_ready = !const_stall || ($urandom_range(0, 3) != 0);
    if (c_req_valid && c_req_ready) begin
      rsp_valid_pipe[0] = 1'b1;
      rsp_pipe[0] = slot_mem[c_req_addr[14:12]][c_req_addr[11:0]];
    end
  end

  // ==========================================================================
  // Verdict monitor
  // ==========================================================================
  typedef struct {
    int          job;
    logic [7:0]  status;
    logic [15:0] noise;
    logic [3:0]  limbs;
    logic [1:0]  logn;
    logic [7:0]  level;
  } verdict_t;

  verdict_t hdr_events[$];
  bit       debug = 0;
  int       err_events[2][$];
  int       pass_events[2];

  initial begin
    pass_events = '{0, 0};
    forever begin
      @(negedge clk);
      if (chk_hdr_valid) begin
        if (debug) $display("%0d hdr job %0d status %0h noise %0h", cycle, chk_hdr_job, chk_hdr_status, chk_hdr_noise);
        hdr_events.push_back('{int'(chk_hdr_job), chk_hdr_status, chk_hdr_noise, chk_hdr_limbs,
                               chk_hdr_logn, chk_hdr_level});
      end
      if (chk_err_valid) begin
        if (debug) $display("%0d err job %0d status %0h acc %h %h crc %h %h bytes %0d %0d xfer %0d %0d", cycle, chk_err_job, chk_err_status,
          dut.g_job[0].u_job.acc_reg[0], dut.g_job[0].u_job.acc_reg[1], dut.g_job[0].u_job.crc_h_reg[0], dut.g_job[0].u_job.crc_h_reg[1],
          dut.g_job[0].u_job.bytes_reg[0], dut.g_job[0].u_job.bytes_reg[1], dut.g_job[0].u_job.xfer_reg[0], dut.g_job[0].u_job.xfer_reg[1]);
        err_events[chk_err_job].push_back(int'(chk_err_status));
      end
      if (chk_pass_valid) pass_events[chk_pass_job]++;
    end
  end

  // ==========================================================================
  // Objects
  // ==========================================================================
  typedef logic [63:0] header_t[8];

  function automatic header_t make_header(input logic [7:0] kind, input int slot, input int limbs,
                                          input logic [31:0] galois, input logic [15:0] noise);
    header_t     h;
    int          n = 1 << slot_logn[slot];
    int          level = slot_limbs[slot] - limbs;
    logic [63:0] length;
    foreach (h[i]) h[i] = '0;
    case (kind)
      `BXM_OBJ_CT: length = 64'(2 * limbs * n * 8);
      `BXM_OBJ_PT: begin
        length = 64'(n * 8);
        level  = 0;
      end
      default: length = 64'((limbs + 1) * limbs * 2 * n * 8);
    endcase
    h[0][`BXM_HDR_MAGIC] = `BXM_MAGIC;
    h[0][`BXM_HDR_TYPE] = kind;
    h[0][`BXM_HDR_PSID] = 8'(slot_psid[slot]);
    h[0][`BXM_HDR_LOGN] = 8'(slot_logn[slot]);
    h[1][`BXM_HDR_LIMBS] = 8'(limbs);
    h[1][`BXM_HDR_LEVEL] = 8'(level);
    h[1][`BXM_HDR_GALOIS] = galois;
    h[2][`BXM_HDR_NOISE] = (kind == `BXM_OBJ_CT) ? noise : 16'd0;
    h[4] = length;
    return h;
  endfunction

  // Body words with their modulus index, all at p - 1 unless changed later
  logic [63:0] body_words[$];
  int          body_mi[$];

  task automatic make_body(input logic [7:0] kind, input int slot, input int limbs);
    int n = 1 << slot_logn[slot];
    body_words.delete();
    body_mi.delete();
    case (kind)
      `BXM_OBJ_CT: begin
        for (int c = 0; c < 2; c++)
        for (int i = 0; i < limbs; i++)
        for (int k = 0; k < n; k++) begin
          body_words.push_back(modulus(slot, i) - 64'd1 - 64'(k % 3));
          body_mi.push_back(i);
        end
      end
      `BXM_OBJ_PT: begin
        for (int k = 0; k < n; k++) begin
          body_words.push_back(T_VALUE - 64'd1 - 64'(k % 5));
          body_mi.push_back(int'(`BXM_MI_T));
        end
      end
      default: begin
        for (int j = 0; j <= limbs; j++)
        for (int d = 0; d < limbs; d++)
        for (int c = 0; c < 2; c++)
        for (int k = 0; k < n; k++) begin
          int mi = (j == 0) ? int'(`BXM_MI_P) : j - 1;
          body_words.push_back(modulus(slot, mi) - 64'd1 - 64'(k % 7));
          body_mi.push_back(mi);
        end
      end
    endcase
  endtask

  function automatic logic [31:0] body_crc();
    logic [31:0] crc = 32'hFFFF_FFFF;
    foreach (body_words[i]) begin
      for (int b = 0; b < 8; b++) begin
        crc ^= {24'd0, body_words[i][b*8+:8]};
        for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'h82F6_3B78 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  // ==========================================================================
  // Drivers
  // ==========================================================================
  task automatic start_job(input int job, input logic [7:0] op, input int slot,
                           input logic [31:0] galois);
    @(negedge clk);
    chk_start_valid  = 1'b1;
    chk_start_job    = 1'(job);
    chk_start_op     = op;
    chk_start_slot   = 3'(slot);
    chk_start_galois = galois;
    @(negedge clk);
    chk_start_valid = 1'b0;
  endtask

  task automatic kill(input int job);
    @(negedge clk);
    kill_valid = 1'b1;
    kill_job   = 1'(job);
    @(negedge clk);
    kill_valid = 1'b0;
  endtask

  task automatic send_header(input int job, input logic [1:0] body, input header_t h);
    for (int beat = 0; beat < 8 / WPB; beat++) begin
      @(negedge clk);
      ing_valid = 1'b1;
      ing_hdr   = 1'b1;
      ing_job   = 1'(job);
      ing_body  = body;
      ing_mi    = '0;
      ing_first = (beat == 0);
      ing_last  = (beat == 8 / WPB - 1);
      for (int w = 0; w < WPB; w++) ing_data[w*64+:64] = h[beat*WPB+w];
    end
    @(negedge clk);
    ing_valid = 1'b0;
  endtask

  // CRC reports, delivered a few cycles after their transfer
  typedef struct {
    int          due;
    int          job;
    logic [1:0]  body;
    logic [31:0] value;
  } report_t;
  report_t reports[$];
  bit      early_reports = 1'b0;
  int      late_body = -1;
  int      late_cycles = 0;

  initial begin
    report_t r;
    forever begin
      @(negedge clk);
      crc_valid = 1'b0;
      if (reports.size() > 0 && reports[0].due <= cycle) begin
        r = reports.pop_front();
        crc_valid = 1'b1;
        crc_job   = 1'(r.job);
        crc_body  = r.body;
        crc_value = r.value;
      end
    end
  end

  // One transfer per N words, each with its own report, the XOR of the
  // reports being the uninverted CRC of the whole body
  task automatic send_body(input int job, input logic [1:0] body, input int n,
                           input logic [31:0] crc);
    int          transfers = body_words.size() / n;
    logic [31:0] remaining = ~crc;
    for (int t = 0; t < transfers; t++) begin
      logic [31:0] share = (t == transfers - 1) ? remaining : $urandom;
      remaining ^= (t == transfers - 1) ? 32'd0 : share;
      for (int beat = 0; beat < n / WPB; beat++) begin
        @(negedge clk);
        while ($urandom_range(0, 7) == 0) begin
          ing_valid = 1'b0;
          @(negedge clk);
        end

        // An early report lands in the cycle of the transfer's last beat
        if (early_reports && beat == n / WPB - 2) begin
          reports.push_back('{cycle + 1, job, body, share});
        end
        ing_valid = 1'b1;
        ing_hdr   = 1'b0;
        ing_job   = 1'(job);
        ing_body  = body;
        ing_mi    = 5'(body_mi[t*n+beat*WPB]);
        ing_first = (beat == 0);
        ing_last  = (beat == n / WPB - 1);
        for (int w = 0; w < WPB; w++) ing_data[w*64+:64] = body_words[t*n+beat*WPB+w];
      end
      if (!early_reports || n / WPB < 2) begin
        int lag = (int'(body) == late_body) ? late_cycles : 0;
        reports.push_back('{cycle + $urandom_range(1, 6) + lag, job, body, share});
      end
    end
    @(negedge clk);
    ing_valid = 1'b0;
  endtask

  // ==========================================================================
  // Expected verdict, from the interface specification
  // ==========================================================================
  function automatic verdict_t expected(input int job, input logic [7:0] op, input int slot,
                                        input logic [31:0] galois, input header_t a,
                                        input header_t b, input header_t k);
    verdict_t v;
    bit has_b = op inside {`BXM_OP_ADD, `BXM_OP_SUB, `BXM_OP_PTADD, `BXM_OP_PTMUL,
                           `BXM_OP_CTMUL};
    bit b_plain = op inside {`BXM_OP_PTADD, `BXM_OP_PTMUL};
    bit has_key = op inside {`BXM_OP_CTMUL, `BXM_OP_ROTATE};
    int L = slot_limbs[slot];
    int n = 1 << slot_logn[slot];
    int la = int'(a[1][`BXM_HDR_LIMBS]);
    int lb = int'(b[1][`BXM_HDR_LIMBS]);
    int lk = int'(k[1][`BXM_HDR_LIMBS]);
    int lmin = (op == `BXM_OP_MODDROP) ? 2 : 1;
    bit a_in = la >= lmin && la <= L;
    bit b_in = lb >= 1 && lb <= L;
    bit param = 0;
    bit limbs = 0;
    bit gal = 0;
    int est;
    int lres;

    // Object checks
    for (int role = 0; role < 3; role++) begin
      header_t h = (role == 0) ? a : (role == 1) ? b : k;
      logic [7:0] want_type = (role < 2) ? ((role == 1 && b_plain) ? `BXM_OBJ_PT : `BXM_OBJ_CT) :
                              (op == `BXM_OP_ROTATE) ? `BXM_OBJ_GLK : `BXM_OBJ_RLK;
      int l = int'(h[1][`BXM_HDR_LIMBS]);
      if (role == 1 && !has_b) continue;
      if (role == 2 && !has_key) continue;
      if (h[0][`BXM_HDR_MAGIC] != `BXM_MAGIC || h[0][`BXM_HDR_TYPE] != want_type) param = 1;
      if (h[0][63:56] != 0 || h[1][31:16] != 0 || h[2][63:16] != 0 || h[3][63:32] != 0) param = 1;
      if (h[5] != 0 || h[6] != 0 || h[7] != 0) param = 1;
      if (want_type != `BXM_OBJ_GLK && h[1][`BXM_HDR_GALOIS] != 0) param = 1;
      if (h[0][`BXM_HDR_PSID] != 8'(slot_psid[slot])) param = 1;
      if (h[0][`BXM_HDR_LOGN] != 8'(slot_logn[slot])) param = 1;
      if (want_type == `BXM_OBJ_CT && l >= 1 && l <= L) begin
        if (int'(h[1][`BXM_HDR_LEVEL]) != L - l) param = 1;
        if (h[4] != 64'(2 * l * n * 8)) param = 1;
      end
      if (want_type == `BXM_OBJ_PT) begin
        if (h[1][`BXM_HDR_LEVEL] != 0 || h[4] != 64'(n * 8)) param = 1;
        if (l != 1) limbs = 1;
      end
      if (role == 2) begin
        if (a_in && (l != la || h[1][`BXM_HDR_LEVEL] != a[1][`BXM_HDR_LEVEL])) param = 1;
        if (l >= 1 && l <= L && h[4] != 64'((l + 1) * l * 2 * n * 8)) param = 1;
      end
    end
    if (has_b && !b_plain && a_in && b_in && la != lb) param = 1;
    if (!a_in || (has_b && !b_plain && !b_in)) limbs = 1;
    if (op == `BXM_OP_ROTATE) begin
      if (galois[0] == 0 || galois >= 32'(2 * n)) gal = 1;
      if (k[1][`BXM_HDR_GALOIS] != galois) gal = 1;
    end

    // Noise
    est = int'(a[2][`BXM_HDR_NOISE]);
    if (has_b && !b_plain && int'(b[2][`BXM_HDR_NOISE]) > est) est = int'(b[2][`BXM_HDR_NOISE]);
    v.noise = 'x;
    if (a_in) begin
      est = est + int'($signed(k1_of(slot, (op == `BXM_OP_SUB) ? `BXM_OP_ADD : op, la)));
      if (est < int'(k2_of(slot, (op == `BXM_OP_SUB) ? `BXM_OP_ADD : op, la)))
        est = int'(k2_of(slot, (op == `BXM_OP_SUB) ? `BXM_OP_ADD : op, la));
      if (est > 16'hFFFF) est = 16'hFFFF;
      v.noise = 16'(est);
    end
    lres = (op == `BXM_OP_MODDROP) ? la - 1 : la;

    v.job    = job;
    v.limbs  = 4'(la);
    v.logn   = 2'(slot_logn[slot] - 12);
    v.level  = a[1][`BXM_HDR_LEVEL];
    v.status = param ? `BXM_ST_PARAM : limbs ? `BXM_ST_LIMBS : gal ? `BXM_ST_GALOIS :
               (est >= int'(limit_of(slot, lres))) ? `BXM_ST_NOISE : `BXM_ST_OK;
    return v;
  endfunction

  task automatic wait_verdict(input verdict_t want, input string what);
    int limit = cycle + 2000;
    while (hdr_events.size() == 0) begin
      @(negedge clk);
      if (cycle > limit) $fatal(1, "%s: no header verdict", what);
    end
    begin
      verdict_t got = hdr_events.pop_front();
      expect_eq({what, ": job"}, got.job, want.job);
      expect_eq({what, ": status"}, got.status, want.status);
      if (want.status != `BXM_ST_PARAM && want.status != `BXM_ST_LIMBS) begin
        expect_eq({what, ": noise"}, got.noise, want.noise);
      end
      if (want.status == `BXM_ST_OK) begin
        expect_eq({what, ": limbs"}, got.limbs, want.limbs);
        expect_eq({what, ": logn"}, got.logn, want.logn);
        expect_eq({what, ": level"}, got.level, want.level);
      end
    end
  endtask

  // Headers of one job in a random order, then its verdict
  task automatic header_case(input string what, input int job, input logic [7:0] op,
                             input int slot, input logic [31:0] galois, input header_t a,
                             input header_t b, input header_t k);
    int order[3] = '{0, 1, 2};
    order.shuffle();
    if (debug) $display("%0d case %s job %0d", cycle, what, job);
    start_job(job, op, slot, galois);
    foreach (order[i]) begin
      if (order[i] == 0) send_header(job, `BXM_BODY_A, a);
      if (order[i] == 1 && op inside {`BXM_OP_ADD, `BXM_OP_SUB, `BXM_OP_PTADD, `BXM_OP_PTMUL,
                                      `BXM_OP_CTMUL})
        send_header(job, `BXM_BODY_B, b);
      if (order[i] == 2 && op inside {`BXM_OP_CTMUL, `BXM_OP_ROTATE})
        send_header(job, `BXM_BODY_KEY, k);
    end
    wait_verdict(expected(job, op, slot, galois, a, b, k), what);
  endtask

  task automatic expect_end(input string what, input int job, input int want_err,
                            input int want_pass);
    repeat (40) @(negedge clk);
    expect_eq({what, ": pass count"}, pass_events[job], want_pass);
    if (want_err < 0) begin
      expect_eq({what, ": no body class"}, err_events[job].size(), 0);
    end else begin
      expect_eq({what, ": one body class"}, err_events[job].size(), 1);
      expect_eq({what, ": body class"}, err_events[job].pop_front(), want_err);
    end
    pass_events[job] = 0;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  header_t ha;
  header_t hb;
  header_t hk;
  header_t none;

  task automatic test_header_classes();
    int L = slot_limbs[SLOT_A];
    int n_b = 1 << slot_logn[SLOT_B];
    foreach (none[i]) none[i] = '0;

    ha = make_header(`BXM_OBJ_CT, SLOT_A, L, 0, 16'h0300);
    hb = make_header(`BXM_OBJ_CT, SLOT_A, L, 0, 16'h0350);
    header_case("add good", 0, `BXM_OP_ADD, SLOT_A, 0, ha, hb, none);
    header_case("sub good", 1, `BXM_OP_SUB, SLOT_A, 0, ha, hb, none);

    // PARAM findings
    hb[0][`BXM_HDR_MAGIC] = 32'h0;
    header_case("bad magic", 0, `BXM_OP_ADD, SLOT_A, 0, ha, hb, none);
    hb = make_header(`BXM_OBJ_PT, SLOT_A, 1, 0, 0);
    header_case("plaintext as B of add", 1, `BXM_OP_ADD, SLOT_A, 0, ha, hb, none);
    hb = make_header(`BXM_OBJ_CT, SLOT_A, L, 0, 0);
    hb[0][`BXM_HDR_PSID] = 8'h99;
    header_case("psid", 0, `BXM_OP_SUB, SLOT_A, 0, ha, hb, none);
    hb = make_header(`BXM_OBJ_CT, SLOT_A, L, 0, 0);
    hb[0][`BXM_HDR_LOGN] = 8'd13;
    header_case("logn", 1, `BXM_OP_ADD, SLOT_A, 0, ha, hb, none);
    hb = make_header(`BXM_OBJ_CT, SLOT_A, L, 0, 0);
    hb[1][`BXM_HDR_LEVEL] = 8'd1;
    header_case("level", 0, `BXM_OP_ADD, SLOT_A, 0, ha, hb, none);
    hb = make_header(`BXM_OBJ_CT, SLOT_A, L, 0, 0);
    hb[6] = 64'h100;
    header_case("reserved word", 1, `BXM_OP_ADD, SLOT_A, 0, ha, hb, none);
    hb = make_header(`BXM_OBJ_CT, SLOT_A, L, 0, 0);
    hb[1][20] = 1'b1;
    header_case("reserved bit", 0, `BXM_OP_ADD, SLOT_A, 0, ha, hb, none);
    hb = make_header(`BXM_OBJ_CT, SLOT_A, L, 0, 0);
    hb[4] = hb[4] + 64'd64;
    header_case("length", 1, `BXM_OP_ADD, SLOT_A, 0, ha, hb, none);
    hb = make_header(`BXM_OBJ_CT, SLOT_A, L, 5, 0);
    header_case("galois in ciphertext", 0, `BXM_OP_ADD, SLOT_A, 0, ha, hb, none);
    hb = make_header(`BXM_OBJ_CT, SLOT_A, L - 1, 0, 0);
    header_case("limb counts differ", 1, `BXM_OP_ADD, SLOT_A, 0, ha, hb, none);

    // LIMBS findings, level comparisons skipped
    hb = make_header(`BXM_OBJ_CT, SLOT_A, L, 0, 0);
    ha = make_header(`BXM_OBJ_CT, SLOT_A, L, 0, 0);
    ha[1][`BXM_HDR_LIMBS] = 8'd0;
    header_case("limbs 0", 0, `BXM_OP_ADD, SLOT_A, 0, ha, hb, none);
    ha[1][`BXM_HDR_LIMBS] = 8'(L + 1);
    header_case("limbs L + 1", 1, `BXM_OP_ADD, SLOT_A, 0, ha, hb, none);
    ha = make_header(`BXM_OBJ_CT, SLOT_A, 1, 0, 16'h0400);
    hb = make_header(`BXM_OBJ_PT, SLOT_A, 1, 0, 0);
    hb[1][`BXM_HDR_LIMBS] = 8'd2;
    header_case("plaintext limbs 2", 0, `BXM_OP_PTMUL, SLOT_A, 0, ha, hb, none);
    hb = make_header(`BXM_OBJ_PT, SLOT_A, 1, 0, 0);
    header_case("ptmul good", 1, `BXM_OP_PTMUL, SLOT_A, 0, ha, hb, none);
    header_case("ptadd good", 0, `BXM_OP_PTADD, SLOT_A, 0, ha, hb, none);

    // Modulus drop needs two limbs, and LIMBS outranks NOISE
    ha = make_header(`BXM_OBJ_CT, SLOT_A, 1, 0, 16'hFF00);
    header_case("moddrop l 1", 1, `BXM_OP_MODDROP, SLOT_A, 0, ha, none, none);
    ha = make_header(`BXM_OBJ_CT, SLOT_A, 2, 0, 16'h0500);
    header_case("moddrop l 2", 0, `BXM_OP_MODDROP, SLOT_A, 0, ha, none, none);

    // NOISE, at the limit, one below it, and clamped at the top
    ha = make_header(`BXM_OBJ_CT, SLOT_A, 3, 0, 0);
    ha[2][`BXM_HDR_NOISE] = limit_of(SLOT_A, 3) - k1_of(SLOT_A, `BXM_OP_ADD, 3);
    hb = make_header(`BXM_OBJ_CT, SLOT_A, 3, 0, 0);
    header_case("noise at limit", 1, `BXM_OP_ADD, SLOT_A, 0, ha, hb, none);
    ha[2][`BXM_HDR_NOISE] = ha[2][`BXM_HDR_NOISE] - 16'd1;
    header_case("noise below limit", 0, `BXM_OP_ADD, SLOT_A, 0, ha, hb, none);
    ha[2][`BXM_HDR_NOISE] = 16'h0010;
    hb[2][`BXM_HDR_NOISE] = 16'hFFF0;
    header_case("noise clamp", 1, `BXM_OP_CTMUL, SLOT_A, 0, ha, hb,
                make_header(`BXM_OBJ_RLK, SLOT_A, 3, 0, 0));
    ha[2][`BXM_HDR_NOISE] = 16'h0000;
    hb[2][`BXM_HDR_NOISE] = 16'h0001;
    header_case("noise floor", 0, `BXM_OP_PTADD, SLOT_A, 0, ha,
                make_header(`BXM_OBJ_PT, SLOT_A, 1, 0, 0), none);
    header_case("ctmul good", 1, `BXM_OP_CTMUL, SLOT_A, 0, ha, hb,
                make_header(`BXM_OBJ_RLK, SLOT_A, 3, 0, 0));
    header_case("key limbs", 0, `BXM_OP_CTMUL, SLOT_A, 0, ha, hb,
                make_header(`BXM_OBJ_RLK, SLOT_A, 2, 0, 0));
    header_case("key galois nonzero", 1, `BXM_OP_CTMUL, SLOT_A, 0, ha, hb,
                make_header(`BXM_OBJ_RLK, SLOT_A, 3, 3, 0));

    // GALOIS against N of the slot, 2N - 1 accepted
    ha = make_header(`BXM_OBJ_CT, SLOT_B, 2, 0, 16'h0100);
    header_case("g 2N - 1", 0, `BXM_OP_ROTATE, SLOT_B, 2 * n_b - 1, ha, none,
                make_header(`BXM_OBJ_GLK, SLOT_B, 2, 2 * n_b - 1, 0));
    header_case("g 2N + 1", 1, `BXM_OP_ROTATE, SLOT_B, 2 * n_b + 1, ha, none,
                make_header(`BXM_OBJ_GLK, SLOT_B, 2, 2 * n_b + 1, 0));
    header_case("g even", 0, `BXM_OP_ROTATE, SLOT_B, 6, ha, none,
                make_header(`BXM_OBJ_GLK, SLOT_B, 2, 6, 0));
    header_case("g 0", 1, `BXM_OP_ROTATE, SLOT_B, 0, ha, none,
                make_header(`BXM_OBJ_GLK, SLOT_B, 2, 0, 0));
    header_case("g not the key's", 0, `BXM_OP_ROTATE, SLOT_B, 5, ha, none,
                make_header(`BXM_OBJ_GLK, SLOT_B, 2, 7, 0));
    header_case("rlk for rotate", 1, `BXM_OP_ROTATE, SLOT_B, 6, ha, none,
                make_header(`BXM_OBJ_RLK, SLOT_B, 2, 0, 0));

    // GALOIS outranks NOISE
    ha[2][`BXM_HDR_NOISE] = 16'hF000;
    header_case("galois and noise", 0, `BXM_OP_ROTATE, SLOT_B, 4, ha, none,
                make_header(`BXM_OBJ_GLK, SLOT_B, 2, 4, 0));
    header_case("noise alone", 1, `BXM_OP_ROTATE, SLOT_B, 9, ha, none,
                make_header(`BXM_OBJ_GLK, SLOT_B, 2, 9, 0));
  endtask

  // Full job with bodies, with an optional bad word and an optional bad CRC
  task automatic body_case(input string what, input int job, input logic [7:0] op,
                           input int slot, input int limbs, input int bad_body, input int bad_word,
                           input logic [63:0] bad_value, input int bad_crc_body,
                           input int want_err);
    int          n = 1 << slot_logn[slot];
    logic [31:0] galois = (op == `BXM_OP_ROTATE) ? 32'd3 : 32'd0;
    bit          b_plain = op inside {`BXM_OP_PTADD, `BXM_OP_PTMUL};
    bit          has_b = b_plain || op inside {`BXM_OP_ADD, `BXM_OP_SUB, `BXM_OP_CTMUL};
    bit          has_key = op inside {`BXM_OP_CTMUL, `BXM_OP_ROTATE};
    logic [63:0] words[3][$];
    int          mis[3][$];
    logic [31:0] crcs[3];
    logic [31:0] header_crc;
    header_t     h[3];

    for (int body = 0; body < 3; body++) begin
      logic [7:0] kind = (body == 0) ? `BXM_OBJ_CT :
                         (body == 1) ? (b_plain ? `BXM_OBJ_PT : `BXM_OBJ_CT) :
                         (op == `BXM_OP_ROTATE) ? `BXM_OBJ_GLK : `BXM_OBJ_RLK;
      h[body] = make_header(kind, slot, (kind == `BXM_OBJ_PT) ? 1 : limbs,
                            (kind == `BXM_OBJ_GLK) ? galois : 32'd0, 16'h0100);
      if ((body == 1 && !has_b) || (body == 2 && !has_key)) continue;
      make_body(kind, slot, limbs);
      if (body == bad_body) body_words[bad_word] = bad_value;
      crcs[body] = body_crc();
      header_crc = crcs[body];
      if (body == bad_crc_body) header_crc ^= 32'h0000_1000;
      h[body][3][`BXM_HDR_CRC] = header_crc;
      words[body] = body_words;
      mis[body] = body_mi;
    end

    start_job(job, op, slot, galois);
    for (int body = 0; body < 3; body++) begin
      if ((body == 1 && !has_b) || (body == 2 && !has_key)) continue;
      send_header(job, 2'(body), h[body]);
    end
    wait_verdict(expected(job, op, slot, galois, h[0], h[1], h[2]), what);
    for (int body = 0; body < 3; body++) begin
      if ((body == 1 && !has_b) || (body == 2 && !has_key)) continue;
      body_words = words[body];
      body_mi = mis[body];
      send_body(job, 2'(body), n, crcs[body]);
    end
    expect_end(what, job, want_err, want_err < 0 ? 1 : 0);
  endtask

  task automatic test_bodies();
    int L = slot_limbs[SLOT_A];
    int n = 1 << slot_logn[SLOT_A];
    int n_b = 1 << slot_logn[SLOT_B];
    int ct_words = 2 * L * n;
    body_case("add bodies", 0, `BXM_OP_ADD, SLOT_A, L, -1, 0, 0, -1, -1);

    // Every residue at q_i - 1 passes, q_i on the last word fails
    body_case("q on last word", 1, `BXM_OP_ADD, SLOT_A, L, 1, ct_words - 1,
              modulus(SLOT_A, L - 1), -1, int'(`BXM_ST_RANGE));
    early_reports = 1'b1;
    body_case("q on last word, early report", 0, `BXM_OP_ADD, SLOT_A, 1, 0, 2 * n - 1,
              modulus(SLOT_A, 0), -1, int'(`BXM_ST_RANGE));
    body_case("early reports", 1, `BXM_OP_SUB, SLOT_A, 1, -1, 0, 0, -1, -1);
    early_reports = 1'b0;
    body_case("q on first word", 0, `BXM_OP_SUB, SLOT_A, 1, 0, 0, modulus(SLOT_A, 0), -1,
              int'(`BXM_ST_RANGE));
    body_case("high bits", 1, `BXM_OP_SUB, SLOT_A, 1, 0, 5, 64'h1 << 40, -1,
              int'(`BXM_ST_RANGE));
    body_case("plaintext t - 1", 0, `BXM_OP_PTADD, SLOT_A, 1, 1, 0, T_VALUE - 1, -1, -1);
    body_case("plaintext t", 1, `BXM_OP_PTMUL, SLOT_A, 1, 1, n - 1, T_VALUE, -1,
              int'(`BXM_ST_RANGE));
    body_case("crc", 0, `BXM_OP_ADD, SLOT_A, 2, 1, 0, 0, 1, int'(`BXM_ST_CRC));
    body_case("crc of A", 1, `BXM_OP_MODDROP, SLOT_A, 2, 0, 0, 0, 0, int'(`BXM_ST_CRC));

    // Range and CRC faults in one body, RANGE only when found before the body ends
    body_case("range on last word, crc", 0, `BXM_OP_ADD, SLOT_A, 2, 1, 4 * n - 1,
              modulus(SLOT_A, 1), 1, int'(`BXM_ST_CRC));
    body_case("range in last beat, crc", 1, `BXM_OP_ADD, SLOT_A, 1, 0, 2 * n - WPB,
              modulus(SLOT_A, 0), 0, int'(`BXM_ST_CRC));
    early_reports = 1'b1;
    body_case("range on last word, crc, early report", 0, `BXM_OP_SUB, SLOT_A, 1, 1,
              2 * n - 1, modulus(SLOT_A, 0), 1, int'(`BXM_ST_CRC));
    early_reports = 1'b0;
    body_case("range before last beat, crc", 1, `BXM_OP_ADD, SLOT_A, 1, 1, 2 * n - WPB - 1,
              modulus(SLOT_A, 0), 1, int'(`BXM_ST_RANGE));
    body_case("range on first word, crc", 0, `BXM_OP_ADD, SLOT_A, 1, 0, 0, modulus(SLOT_A, 0),
              0, int'(`BXM_ST_RANGE));
    body_case("range on last word of A, crc of B", 1, `BXM_OP_ADD, SLOT_A, 1, 0, 2 * n - 1,
              modulus(SLOT_A, 0), 1, int'(`BXM_ST_RANGE));

    // The CRC report of A lags past the first beats of B
    late_body   = 0;
    late_cycles = 60;
    body_case("late crc of A, range on B", 0, `BXM_OP_ADD, SLOT_A, 1, 1, 0, modulus(SLOT_A, 0),
              0, int'(`BXM_ST_CRC));
    body_case("late good A, range on B", 1, `BXM_OP_ADD, SLOT_A, 1, 1, 0, modulus(SLOT_A, 0),
              -1, int'(`BXM_ST_RANGE));
    body_case("late crc of A", 0, `BXM_OP_SUB, SLOT_A, 1, -1, 0, 0, 0, int'(`BXM_ST_CRC));
    late_body = -1;
    late_cycles = 0;

    // Keys, range at P and at q_0 by the beat's modulus index, and the key CRC
    body_case("rotate bodies", 0, `BXM_OP_ROTATE, SLOT_B, 1, -1, 0, 0, -1, -1);
    body_case("key at P", 1, `BXM_OP_ROTATE, SLOT_B, 1, 2, 3, modulus(SLOT_B, 8), -1,
              int'(`BXM_ST_RANGE));
    body_case("key q_0 value under P", 0, `BXM_OP_ROTATE, SLOT_B, 1, 2, 3, modulus(SLOT_B, 0),
              -1, -1);
    body_case("key at q_0", 1, `BXM_OP_ROTATE, SLOT_B, 1, 2, 2 * n_b + 5, modulus(SLOT_B, 0),
              -1, int'(`BXM_ST_RANGE));
    body_case("key crc", 0, `BXM_OP_ROTATE, SLOT_B, 1, -1, 0, 0, 2, int'(`BXM_ST_CRC));
    body_case("key range on last word, crc", 1, `BXM_OP_CTMUL, SLOT_B, 1, 2, 4 * n_b - 1,
              modulus(SLOT_B, 0), 2, int'(`BXM_ST_CRC));
    body_case("ctmul bodies", 0, `BXM_OP_CTMUL, SLOT_B, 1, -1, 0, 0, -1, -1);
  endtask

  // Operands of limb count 0 with empty bodies end at the header stage
  task automatic test_empty_bodies();
    header_t a;
    header_t b;
    a = make_header(`BXM_OBJ_CT, SLOT_C, 2, 0, 16'h0100);
    a[1][`BXM_HDR_LIMBS] = 8'd0;
    a[1][`BXM_HDR_LEVEL] = 8'd2;
    a[4] = 64'd0;
    a[3][`BXM_HDR_CRC] = 32'd0;
    b = a;
    header_case("limbs 0, empty bodies", 0, `BXM_OP_ADD, SLOT_C, 0, a, b, none);
    expect_end("limbs 0, empty bodies", 0, -1, 0);
    header_case("limbs 0, empty bodies, job 1", 1, `BXM_OP_ADD, SLOT_C, 0, a, b, none);
    expect_end("limbs 0, empty bodies, job 1", 1, -1, 0);
    kill(0);
    kill(1);
  endtask

  task automatic test_kill_and_overlap();
    int          L = slot_limbs[SLOT_A];
    logic [31:0] expect_res;
    header_t     a0;
    header_t     b0;
    header_t     a1;
    verdict_t    v0;
    verdict_t    v1;

    // A killed job gives no verdict, its restart gives one
    a0 = make_header(`BXM_OBJ_CT, SLOT_A, L, 0, 16'h0200);
    b0 = make_header(`BXM_OBJ_CT, SLOT_A, L, 0, 16'h0210);
    start_job(0, `BXM_OP_ADD, SLOT_A, 0);
    send_header(0, `BXM_BODY_A, a0);
    kill(0);
    send_header(0, `BXM_BODY_B, b0);
    repeat (200) @(negedge clk);
    expect_eq("no verdict after kill", hdr_events.size(), 0);
    header_case("after kill", 0, `BXM_OP_ADD, SLOT_A, 0, a0, b0, none);

    // Two jobs started together with interleaved headers
    a1 = make_header(`BXM_OBJ_CT, SLOT_A, 1, 0, 16'h0220);
    start_job(0, `BXM_OP_ADD, SLOT_A, 0);
    start_job(1, `BXM_OP_MODDROP, SLOT_A, 0);
    send_header(1, `BXM_BODY_A, a1);
    send_header(0, `BXM_BODY_A, a0);
    send_header(0, `BXM_BODY_B, b0);
    v1 = expected(1, `BXM_OP_MODDROP, SLOT_A, 0, a1, none, none);
    v0 = expected(0, `BXM_OP_ADD, SLOT_A, 0, a0, b0, none);
    while (hdr_events.size() < 2) @(negedge clk);
    if (hdr_events[0].job == 1) begin
      wait_verdict(v1, "overlap job 1");
      wait_verdict(v0, "overlap job 0");
    end else begin
      wait_verdict(v0, "overlap job 0");
      wait_verdict(v1, "overlap job 1");
    end

    // Result CRC per job
    for (int i = 0; i < 5; i++) reports.push_back('{cycle + i, 1, `BXM_BODY_RES, 32'(i * 77 + 1)});
    for (int i = 0; i < 3; i++) reports.push_back('{cycle + 9, 0, `BXM_BODY_RES, 32'(i + 5)});
    repeat (30) @(negedge clk);
    expect_res = 0;
    for (int i = 0; i < 5; i++) expect_res ^= 32'(i * 77 + 1);
    expect_eq("result crc 1", chk_res_crc1, 32'(~expect_res));
    expect_res = ~(32'd5 ^ 32'd6 ^ 32'd7);
    expect_eq("result crc 0", chk_res_crc0, expect_res);
    kill(0);
    kill(1);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    build_slot(SLOT_A, 12, LMAX, 8'h33);
    build_slot(SLOT_B, 13, 2, 8'h44);
    build_slot(SLOT_C, 12, 2, 8'h55);
    repeat (4) @(negedge clk);
    rst = 1'b0;

    test_header_classes();
    test_empty_bodies();
    test_bodies();
    test_kill_and_overlap();
    expect_eq("no stray verdicts", hdr_events.size(), 0);

    $display("tb_check: %0d checks, %0d cycles", checks, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
