// ============================================================================
// tb_spad.sv : scratchpad unit testbench
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_spad_defs.vh"

module tb_spad #(
    parameter LANES     = 64,
    parameter AXI_DW    = 512,
    parameter LOGN_MAX  = 14,
    parameter LMAX      = 8,
    parameter MAC_LANES = 64
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int NREQ = `BXM_SPAD_NREQ;
  localparam int BANKS = LANES;
  localparam int MW = `BXM_MW;
  localparam int EW = `BXM_ECC_W;
  localparam int CW = MW + EW;
  localparam int LPW = `BXM_LP_W;
  localparam int ROWW = `BXM_SPAD_ROW_W;
  localparam int NW = `BXM_LOGN_CODE_W;
  localparam int DEPTH = `BXM_SPAD_DEPTH;
  localparam int AW = $clog2(DEPTH);
  localparam int LAT = `BXM_SPAD_RD_LAT;
  localparam int LOG_LAT = `BXM_SPAD_LOG_LAT;
  localparam int DW = LANES * MW;
  localparam int NMAX = 1 << LOGN_MAX;
  localparam int LOGN_CODES = LOGN_MAX - 11;
  localparam int POOL = 7;
  localparam int TRAFFIC_CYCLES = 3000;
  localparam int WATCHDOG_CYCLES = 400_000;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic                         clk;
  logic                         rst;

  logic [             NREQ-1:0] req_valid;
  logic [             NREQ-1:0] req_ready;
  logic [             NREQ-1:0] req_write;
  logic [             NREQ-1:0] req_mode;
  logic [             NREQ-1:0] req_job;
  logic [         NREQ*LPW-1:0] req_lp;
  logic [        NREQ*ROWW-1:0] req_row;
  logic [          NREQ*NW-1:0] req_logn;
  logic [          NREQ*DW-1:0] req_wdata;
  logic [             NREQ-1:0] rd_valid;
  logic [               DW-1:0] rd_data;
  logic                         scrub_valid;
  logic                         scrub_ready;
  logic [`BXM_SPAD_SCRUB_W-1:0] scrub_lp;
  logic [`BXM_SPAD_SCRUB_W-1:0] scrub_count;
  logic [               NW-1:0] scrub_logn;
  logic                         scrub_done;
  logic                         ecc_corr;
  logic                         ecc_uncorr;
  logic                         ecc_err_valid;
  logic                         ecc_err_job;
  logic [ `BXM_SPAD_BANK_W-1:0] ecc_log_bank;
  logic [ `BXM_SPAD_WORD_W-1:0] ecc_log_word;
  logic [  `BXM_SPAD_REQ_W-1:0] ecc_log_req;
  logic                         ecc_log_job;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  bxm_spad #(
      .LANES(LANES)
  ) u_spad (
      .clk          (clk),
      .rst          (rst),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_write    (req_write),
      .req_mode     (req_mode),
      .req_job      (req_job),
      .req_lp       (req_lp),
      .req_row      (req_row),
      .req_logn     (req_logn),
      .req_wdata    (req_wdata),
      .rd_valid     (rd_valid),
      .rd_data      (rd_data),
      .scrub_valid  (scrub_valid),
      .scrub_ready  (scrub_ready),
      .scrub_lp     (scrub_lp),
      .scrub_count  (scrub_count),
      .scrub_logn   (scrub_logn),
      .scrub_done   (scrub_done),
      .ecc_corr     (ecc_corr),
      .ecc_uncorr   (ecc_uncorr),
      .ecc_err_valid(ecc_err_valid),
      .ecc_err_job  (ecc_err_job),
      .ecc_log_bank (ecc_log_bank),
      .ecc_log_word (ecc_log_word),
      .ecc_log_req  (ecc_log_req),
      .ecc_log_job  (ecc_log_job)
  );

  // --------------------------------------------------------------------------
  // Register file, for the error log and the ECC counters
  // --------------------------------------------------------------------------
  logic        s_awvalid;
  logic        s_awready;
  logic [15:0] s_awaddr;
  logic        s_wvalid;
  logic        s_wready;
  logic [31:0] s_wdata;
  logic [ 3:0] s_wstrb;
  logic        s_bvalid;
  logic [ 1:0] s_bresp;
  logic        s_arvalid;
  logic        s_arready;
  logic [15:0] s_araddr;
  logic        s_rvalid;
  logic [31:0] s_rdata;
  logic [ 1:0] s_rresp;

  /* verilator lint_off PINCONNECTEMPTY */
  bxm_regs #(
      .LANES    (LANES),
      .AXI_DW   (AXI_DW),
      .LOGN_MAX (LOGN_MAX),
      .LMAX     (LMAX),
      .MAC_LANES(MAC_LANES)
  ) u_regs (
      .clk            (clk),
      .rst            (rst),
      .s_awvalid      (s_awvalid),
      .s_awready      (s_awready),
      .s_awaddr       (s_awaddr),
      .s_wvalid       (s_wvalid),
      .s_wready       (s_wready),
      .s_wdata        (s_wdata),
      .s_wstrb        (s_wstrb),
      .s_bvalid       (s_bvalid),
      .s_bready       (1'b1),
      .s_bresp        (s_bresp),
      .s_arvalid      (s_arvalid),
      .s_arready      (s_arready),
      .s_araddr       (s_araddr),
      .s_rvalid       (s_rvalid),
      .s_rready       (1'b1),
      .s_rdata        (s_rdata),
      .s_rresp        (s_rresp),
      .irq            (),
      .ring_base      (),
      .ring_size_log2 (),
      .ring_tail      (),
      .ring_cq_base   (),
      .ring_head      ('0),
      .enable         (),
      .watchdog_limit (),
      .slot_loaded    (),
      .slot_block     (),
      .slot_busy      ('0),
      .job_busy       ('0),
      .cpl_valid      (1'b0),
      .cpl_ring       ('0),
      .err_count_valid(1'b0),
      .err_count_code ('0),
      .srst_req       (),
      .srst_quiet     (1'b0),
      .soft_clear     (),
      .ntt_active     (1'b0),
      .ntt_fire       (1'b0),
      .ecc_corr       (ecc_corr),
      .ecc_uncorr     (ecc_uncorr),
      .ecc_log_bank   (ecc_log_bank),
      .ecc_log_word   (ecc_log_word),
      .ecc_log_req    (ecc_log_req),
      .ecc_log_job    (ecc_log_job),
      .sl_req_valid   (),
      .sl_req_ready   (1'b0),
      .sl_req_addr    (),
      .sl_req_bytes   (),
      .sl_rsp_valid   (1'b0),
      .sl_rsp_data    ('0),
      .sl_rsp_last    (1'b0),
      .sl_rsp_err     (1'b0),
      .c_req_valid    ('0),
      .c_req_ready    (),
      .c_req_addr     ('0),
      .c_rsp_valid    (),
      .c_rsp_data     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // --------------------------------------------------------------------------
  // Layout and code, from their definitions
  // --------------------------------------------------------------------------
  function automatic int n_of(int logn);
    return 1 << (12 + logn);
  endfunction

  function automatic int rows_of(int logn);
    return n_of(logn) / LANES;
  endfunction

  function automatic int group_of(int logn);
    return (logn == 0) ? 64 : 128;
  endfunction

  function automatic int lps_of(int logn);
    return DEPTH / (n_of(logn) / BANKS);
  endfunction

  // Coefficient served by a lane in row and stride modes
  function automatic int coefficient(bit stride, int logn, int row, int lane);
    int per_b, b, a0;
    if (!stride) return row * LANES + lane;
    per_b = n_of(logn) / group_of(logn) / LANES;
    b = row / per_b;
    a0 = (row % per_b) * LANES;
    return (a0 + lane) * group_of(logn) + b;
  endfunction

  function automatic int bank_of(int logn, int i);
    return (i / group_of(logn) + i % group_of(logn)) % BANKS;
  endfunction

  function automatic int word_of(int logn, int lp, int i);
    return lp * (n_of(logn) / BANKS) + i / BANKS;
  endfunction

  logic [EW-1:0] column[MW];

  function automatic void build_columns();
    int n;
    n = 0;
    for (int a = 0; a < EW; a++)
    for (int b = a + 1; b < EW; b++)
    for (int c = b + 1; c < EW; c++) begin
      column[n] = EW'((1 << a) | (1 << b) | (1 << c));
      n++;
    end
    column[n] = 7'b1111100;
  endfunction

  function automatic logic [EW-1:0] check_bits(logic [MW-1:0] data);
    logic [EW-1:0] check;
    check = '0;
    for (int i = 0; i < MW; i++) if (data[i]) check ^= column[i];
    return check;
  endfunction

  function automatic logic [MW-1:0] random_residue();
    return MW'({$urandom(), $urandom()});
  endfunction

  // --------------------------------------------------------------------------
  // Reference, one flat array per pool LP in coefficient order
  // --------------------------------------------------------------------------
  int              cur_logn;
  int              pool_lp     [POOL];
  bit              pool_allowed[POOL];
  logic   [MW-1:0] ref_mem     [POOL] [NMAX];
  bit              ref_known   [POOL] [NMAX];
  longint          ref_written [POOL] [NMAX];
  int              flips       [int];

  function automatic int flip_key(int bank, int word);
    return bank * DEPTH + word;
  endfunction

  // --------------------------------------------------------------------------
  // Requesters
  // --------------------------------------------------------------------------
  typedef struct {
    bit            write;
    bit            stride;
    bit            job;
    int            slot;
    int            row;
    logic [DW-1:0] wdata;
  } request_t;

  request_t directed_q [NREQ] [$];
  request_t current    [NREQ];
  bit       traffic_on;
  int       rate       [NREQ];

  function automatic request_t random_request(int client);
    request_t r;
    int slots[$];
    int pick;
    for (int s = 0; s < POOL; s++) if (pool_allowed[s]) slots.push_back(s);
    r.slot = slots[$urandom_range(slots.size()-1)];
    case (client)
      `BXM_SPAD_DMA_IN:  r.write = 1'b1;
      `BXM_SPAD_DMA_OUT: r.write = 1'b0;
      default:           r.write = 1'($urandom_range(1));
    endcase
    r.stride = 1'($urandom_range(1));
    r.job    = 1'($urandom_range(1));
    // Half of the rows hit a few hot rows, so reads often follow writes
    pick = $urandom_range(3);
    if (pick == 0) r.row = 0;
    else if (pick == 1) r.row = rows_of(cur_logn) - 1;
    else r.row = $urandom_range(rows_of(cur_logn) - 1);
    for (int j = 0; j < LANES; j++) r.wdata[j*MW+:MW] = random_residue();
    return r;
  endfunction

  task automatic drive(int client, request_t r);
    current[client] = r;
    req_valid[client]          <= 1'b1;
    req_write[client]          <= r.write;
    req_mode[client]           <= r.stride;
    req_job[client]            <= r.job;
    req_lp[client*LPW+:LPW]    <= LPW'(pool_lp[r.slot]);
    req_row[client*ROWW+:ROWW] <= ROWW'(r.row);
    req_logn[client*NW+:NW]    <= NW'(cur_logn);
    req_wdata[client*DW+:DW]   <= r.wdata;
  endtask

  always @(posedge clk) begin
    for (int c = 0; c < NREQ; c++) begin
      if (!req_valid[c] || req_ready[c]) begin
        if (directed_q[c].size() != 0) begin
          drive(c, directed_q[c].pop_front());
        end else if (traffic_on && $urandom_range(99) < rate[c]) begin
          drive(c, random_request(c));
        end else begin
          req_valid[c] <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------
  typedef struct {
    longint           due;
    int               client;
    logic [DW-1:0]    data;
    logic [LANES-1:0] care;
    bit               corr;
    bit               uncorr;
    bit               job;
  } expect_t;

  typedef struct {
    bit write;
    request_t r;
  } history_t;

  // Error log event of one read, from the failing banks of the reference
  typedef struct {
    longint due;
    bit     corr;
    bit     uncorr;
    int     bank;
    int     word;
    int     client;
    bit     job;
  } event_t;

  expect_t  pending         [         $];
  event_t   events          [         $];
  history_t recent          [         $];
  longint   cycle;
  bit       rst_seen;
  int       rr_last;
  bit       scrub_active;
  bit       scrub_taken;
  longint   scrub_left;
  longint   scrub_done_due;
  int       grants          [  NREQ + 1];
  int       reads;
  int       writes;
  int       close_raw;
  int       corr_seen;
  int       uncorr_seen;
  int       both_seen;
  int       corr_expected;
  int       uncorr_expected;
  int       mode_hits       [LOGN_CODES] [2];

  // Expected arbiter decision
  function automatic logic [NREQ-1:0] expected_grant();
    logic [NREQ-1:0] g;
    g = '0;
    if (req_valid[`BXM_SPAD_NTT]) return NREQ'(1) << `BXM_SPAD_NTT;
    for (int k = 1; k < NREQ; k++) begin
      int c;
      c = (rr_last + k - 1) % (NREQ - 1) + 1;
      if (req_valid[c]) return NREQ'(1) << c;
    end
    return g;
  endfunction

  // Reference update in grant order
  task automatic apply_grant(int client);
    request_t r;
    expect_t  e;
    event_t   ev;
    bit       close;
    int       bank_weight[BANKS];
    int       bank_word  [BANKS];
    r = current[client];
    foreach (bank_weight[k]) bank_weight[k] = 0;
    grants[client]++;
    mode_hits[cur_logn][r.stride]++;
    e.due    = cycle + longint'(LAT);
    e.client = client;
    e.care   = '0;
    e.corr   = 1'b0;
    e.uncorr = 1'b0;
    e.job    = r.job;
    close    = 1'b0;
    ev.corr   = 1'b0;
    ev.uncorr = 1'b0;
    ev.bank   = BANKS;
    ev.word   = 0;
    for (int j = 0; j < LANES; j++) begin
      int i, key;
      i   = coefficient(r.stride, cur_logn, r.row, j);
      key = flip_key(bank_of(cur_logn, i), word_of(cur_logn, pool_lp[r.slot], i));
      if (!r.write && flips.exists(key)) begin
        bank_weight[bank_of(cur_logn, i)] = flips[key];
        bank_word[bank_of(cur_logn, i)]   = word_of(cur_logn, pool_lp[r.slot], i);
      end
      if (r.write) begin
        ref_mem[r.slot][i]     = r.wdata[j*MW+:MW];
        ref_known[r.slot][i]   = 1'b1;
        ref_written[r.slot][i] = cycle;
        if (flips.exists(key)) flips.delete(key);
      end else begin
        e.data[j*MW+:MW] = ref_mem[r.slot][i];
        e.care[j]        = ref_known[r.slot][i];
        if (cycle - ref_written[r.slot][i] <= 3) close = 1'b1;
        if (flips.exists(key)) begin
          if (flips[key] == 1) e.corr = 1'b1;
          else begin
            e.uncorr  = 1'b1;
            e.care[j] = 1'b0;
          end
        end
      end
    end
    if (r.write) writes++;
    else begin
      reads++;
      if (close) close_raw++;
      if (e.corr) corr_expected++;
      if (e.uncorr) uncorr_expected++;
      pending.push_back(e);

      // Lowest bank with an uncorrectable word, else with a corrected one
      for (int k = BANKS - 1; k >= 0; k--) begin
        if (bank_weight[k] == 1) ev.corr = 1'b1;
        if (bank_weight[k] >= 2) ev.uncorr = 1'b1;
      end
      for (int k = BANKS - 1; k >= 0; k--) begin
        if ((ev.uncorr && bank_weight[k] >= 2) || (!ev.uncorr && bank_weight[k] == 1)) begin
          ev.bank = k;
          ev.word = bank_word[k];
        end
      end
      if (ev.corr || ev.uncorr) begin
        ev.due    = e.due + longint'(LOG_LAT);
        ev.client = client;
        ev.job    = r.job;
        events.push_back(ev);
      end
    end
    recent.push_back('{r.write, r});
    if (recent.size() > 3) void'(recent.pop_front());
  endtask

  // Writes granted just before a reset may or may not reach the banks
  task automatic forget_recent();
    foreach (recent[k]) begin
      if (recent[k].write) begin
        for (int j = 0; j < LANES; j++) begin
          ref_known[recent[k].r.slot][
              coefficient(recent[k].r.stride, cur_logn, recent[k].r.row, j)] = 1'b0;
        end
      end
    end
    recent.delete();
  endtask

  always @(posedge clk) begin
    logic [NREQ-1:0] g;
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) $fatal(1, "watchdog expired at cycle %0d", cycle);

    if (rst) begin
      if (req_ready != '0 || scrub_ready) $fatal(1, "transfer offered in reset, cycle %0d", cycle);
      if (rst_seen && (rd_valid != '0 || scrub_done || ecc_corr || ecc_uncorr || ecc_err_valid)) begin
        $fatal(1, "output active in reset, cycle %0d", cycle);
      end
      if (!rst_seen) forget_recent();
      rst_seen = 1'b1;
      pending.delete();
      events.delete();
      log_reset();
      rr_last        = NREQ - 1;
      scrub_active   = 1'b0;
      scrub_done_due = -1;
    end else begin
      rst_seen = 1'b0;

      // Arbitration
      g = expected_grant();
      if (req_ready !== g) begin
        $fatal(1, "cycle %0d: valid %b granted %b, expected %b", cycle, req_valid, req_ready, g);
      end
      for (int c = 0; c < NREQ; c++) begin
        if (g[c]) begin
          if (c != `BXM_SPAD_NTT) rr_last = c;
          apply_grant(c);
        end
      end

      // Scrub takes only idle cycles
      if (scrub_done !== (cycle == scrub_done_due)) begin
        $fatal(1, "cycle %0d: scrub_done %b, expected at %0d", cycle, scrub_done, scrub_done_due);
      end
      if (scrub_active && req_valid == '0) begin
        grants[NREQ]++;
        scrub_left--;
        if (scrub_left == 0) begin
          scrub_active   = 1'b0;
          scrub_done_due = cycle + 1;
        end
      end
      if (scrub_valid && scrub_ready) begin
        scrub_taken  = 1'b1;
        scrub_active = 1'b0;
        scrub_left   = longint'(scrub_count) * rows_of(int'(scrub_logn));
        if (scrub_left == 0) scrub_done_due = cycle + 1;
        else scrub_active = 1'b1;
      end

      // Read data
      if (pending.size() != 0 && pending[0].due < cycle) begin
        $fatal(1, "cycle %0d: read for client %0d due at %0d missing", cycle, pending[0].client,
               pending[0].due);
      end
      if (pending.size() != 0 && pending[0].due == cycle) begin
        expect_t e;
        e = pending.pop_front();
        if (rd_valid !== NREQ'(1) << e.client) begin
          $fatal(1, "cycle %0d: rd_valid %b, expected client %0d", cycle, rd_valid, e.client);
        end
        for (int j = 0; j < LANES; j++) begin
          if (e.care[j] && rd_data[j*MW+:MW] !== e.data[j*MW+:MW]) begin
            $fatal(1, "cycle %0d: client %0d lane %0d read %09h, expected %09h", cycle, e.client,
                   j, rd_data[j*MW+:MW], e.data[j*MW+:MW]);
          end
        end
        if (ecc_err_valid !== e.uncorr) begin
          $fatal(1, "cycle %0d: ecc_err_valid %b, expected %b", cycle, ecc_err_valid, e.uncorr);
        end
        if (e.uncorr && ecc_err_job !== e.job) begin
          $fatal(1, "cycle %0d: error charged to job %b, expected %b", cycle, ecc_err_job, e.job);
        end
      end else if (rd_valid != '0 || ecc_err_valid) begin
        $fatal(1, "cycle %0d: unexpected rd_valid %b or ECC error", cycle, rd_valid);
      end

      // Error log event, LOG_LAT cycles after the read data
      if (events.size() != 0 && events[0].due < cycle) begin
        $fatal(1, "cycle %0d: ECC event due at %0d missing", cycle, events[0].due);
      end
      if (events.size() != 0 && events[0].due == cycle) begin
        event_t ev;
        ev = events.pop_front();
        if (ecc_corr !== ev.corr || ecc_uncorr !== ev.uncorr) begin
          $fatal(1, "cycle %0d: ecc_corr %b ecc_uncorr %b, expected %b %b", cycle, ecc_corr,
                 ecc_uncorr, ev.corr, ev.uncorr);
        end
        if (int'(ecc_log_bank) != ev.bank || int'(ecc_log_word) != ev.word ||
            int'(ecc_log_req) != ev.client || ecc_log_job !== ev.job) begin
          $fatal(1,
                 "cycle %0d: logged bank %0d word %0d client %0d job %b, expected %0d %0d %0d %b",
                 cycle, ecc_log_bank, ecc_log_word, ecc_log_req, ecc_log_job, ev.bank, ev.word,
                 ev.client, ev.job);
        end
        log_update(1'b1, ev);
      end else begin
        event_t none;
        if (ecc_corr || ecc_uncorr) $fatal(1, "cycle %0d: unexpected ECC event", cycle);
        none = '{0, 1'b0, 1'b0, 0, 0, 0, 1'b0};
        log_update(1'b0, none);
      end
      if (ecc_corr) corr_seen++;
      if (ecc_uncorr) uncorr_seen++;
      if (ecc_corr && ecc_uncorr) both_seen++;
    end
  end

  // --------------------------------------------------------------------------
  // Error log registers, from their definition
  // --------------------------------------------------------------------------
  // Each register loads while its VALID bit is 0, or in the cycle of a write
  // of 1 to VALID, which otherwise clears it.
  logic [31:0] model_ulog;
  logic [31:0] model_clog;
  int          model_corr_count;
  int          model_uncorr_count;
  logic [15:0] write_addr;
  logic [31:0] write_bits;
  int          ulog_races;
  int          clog_races;

  function automatic logic [31:0] log_entry(event_t ev);
    logic [31:0] value;
    value                    = '0;
    value[`BXM_ECCLOG_WORD]  = 15'(ev.word);
    value[`BXM_ECCLOG_BANK]  = 6'(ev.bank);
    value[`BXM_ECCLOG_REQ]   = 3'(ev.client);
    value[`BXM_ECCLOG_JOB]   = ev.job;
    value[`BXM_ECCLOG_VALID] = 1'b1;
    return value;
  endfunction

  task automatic log_reset();
    model_ulog         = '0;
    model_clog         = '0;
    model_corr_count   = 0;
    model_uncorr_count = 0;
  endtask

  task automatic log_update(bit due, event_t ev);
    bit write, ulog_clear, clog_clear, ulog_load, clog_load;
    write      = u_regs.write_fire;
    ulog_clear = write && write_addr == `BXM_REG_ECC_ULOG && write_bits[`BXM_ECCLOG_VALID];
    clog_clear = write && write_addr == `BXM_REG_ECC_CLOG && write_bits[`BXM_ECCLOG_VALID];
    ulog_load  = due && ev.uncorr && (!model_ulog[`BXM_ECCLOG_VALID] || ulog_clear);
    clog_load  = due && ev.corr && !ev.uncorr && (!model_clog[`BXM_ECCLOG_VALID] || clog_clear);
    if (ulog_clear && due && ev.uncorr) ulog_races++;
    if (clog_clear && due && ev.corr && !ev.uncorr) clog_races++;
    if (ulog_load) model_ulog = log_entry(ev);
    else if (ulog_clear) model_ulog = '0;
    if (clog_load) model_clog = log_entry(ev);
    else if (clog_clear) model_clog = '0;
    if (due && ev.corr) model_corr_count++;
    if (due && ev.uncorr) model_uncorr_count++;
  endtask

  // --------------------------------------------------------------------------
  // Bank access for error injection and layout checks
  // --------------------------------------------------------------------------
  int            flip_bank;
  int            flip_word;
  int            flip_index;
  bit            flip_strobe;
  logic [AW-1:0] peek_addr   [BANKS];
  logic [CW-1:0] peek_data   [BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_access
    always @(posedge clk) begin
      peek_data[b] <= u_spad.g_bank[b].u_ram.mem_reg[peek_addr[b]];
      if (flip_strobe && flip_bank == b) u_spad.g_bank[b].u_ram.flip_bit(flip_word, flip_index);
    end
  end

  // --------------------------------------------------------------------------
  // Sequencing tasks, all called on the falling edge
  // --------------------------------------------------------------------------
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic bit busy();
    for (int c = 0; c < NREQ; c++) begin
      if (directed_q[c].size() != 0 || req_valid[c]) return 1'b1;
    end
    return pending.size() != 0 || scrub_active || scrub_done_due >= cycle;
  endfunction

  task automatic drain();
    do wait_cycles(1); while (busy());
    wait_cycles(4);
  endtask

  task automatic scrub_start(int lp, int count);
    scrub_valid = 1'b1;
    scrub_lp    = `BXM_SPAD_SCRUB_W'(lp);
    scrub_count = `BXM_SPAD_SCRUB_W'(count);
    scrub_logn  = NW'(cur_logn);
  endtask

  task automatic scrub_finish();
    int lp, count;
    do wait_cycles(1); while (!scrub_taken);
    scrub_taken = 1'b0;
    scrub_valid = 1'b0;
    lp          = int'(scrub_lp);
    count       = int'(scrub_count);
    for (int s = 0; s < POOL; s++) begin
      if (pool_lp[s] >= lp && pool_lp[s] < lp + count) begin
        for (int i = 0; i < n_of(cur_logn); i++) begin
          ref_mem[s][i]   = '0;
          ref_known[s][i] = 1'b1;
          flips.delete(flip_key(bank_of(cur_logn, i), word_of(cur_logn, pool_lp[s], i)));
        end
      end
    end
    do wait_cycles(1); while (scrub_active || scrub_done_due >= cycle);
  endtask

  task automatic scrub_range(int lp, int count);
    scrub_start(lp, count);
    scrub_finish();
  endtask

  task automatic issue(int client, bit write, bit stride, bit job, int slot, int row);
    request_t r;
    r.write  = write;
    r.stride = stride;
    r.job    = job;
    r.slot   = slot;
    r.row    = row;
    for (int j = 0; j < LANES; j++) r.wdata[j*MW+:MW] = random_residue();
    directed_q[client].push_back(r);
  endtask

  // Read every pool LP back in both modes
  task automatic read_back();
    for (int s = 0; s < POOL; s++) begin
      for (int row = 0; row < rows_of(cur_logn); row++) begin
        issue(`BXM_SPAD_DMA_OUT, 1'b0, 1'b0, 1'b0, s, row);
        issue(`BXM_SPAD_AUTO, 1'b0, 1'b1, 1'b1, s, row);
      end
    end
    drain();
  endtask

  // Compare every stored word of the pool with the reference
  task automatic check_layout();
    int checked;
    checked = 0;
    for (int s = 0; s < POOL; s++) begin
      for (int row = 0; row < rows_of(cur_logn); row++) begin
        int lane_bank[BANKS];
        for (int j = 0; j < LANES; j++) begin
          int i;
          i = coefficient(1'b0, cur_logn, row, j);
          lane_bank[j] = bank_of(cur_logn, i);
          peek_addr[lane_bank[j]] = AW'(word_of(cur_logn, pool_lp[s], i));
        end
        wait_cycles(1);
        for (int j = 0; j < LANES; j++) begin
          int i;
          logic [CW-1:0] word;
          i    = coefficient(1'b0, cur_logn, row, j);
          word = peek_data[lane_bank[j]];
          if (flips.exists(flip_key(lane_bank[j], int'(peek_addr[lane_bank[j]])))) continue;
          if (word[EW+MW-1:MW] !== check_bits(word[MW-1:0])) begin
            $fatal(1, "LP %0d coefficient %0d stored %011h with bad check bits", pool_lp[s], i,
                   word);
          end
          if (ref_known[s][i] && word[MW-1:0] !== ref_mem[s][i]) begin
            $fatal(1, "LP %0d coefficient %0d: bank %0d holds %09h, expected %09h", pool_lp[s], i,
                   lane_bank[j], word[MW-1:0], ref_mem[s][i]);
          end
          checked++;
        end
      end
    end
    $display("  layout: %0d words checked in place", checked);
  endtask

  // Random traffic from every requester
  task automatic run_traffic(int cycles);
    traffic_on = 1'b1;
    wait_cycles(cycles);
    traffic_on = 1'b0;
    drain();
  endtask

  // Wait until no request in hand or queued uses a slot
  task automatic release_slot(int slot);
    bit used;
    pool_allowed[slot] = 1'b0;
    do begin
      wait_cycles(1);
      used = 1'b0;
      for (int c = 0; c < NREQ; c++) begin
        if (req_valid[c] && current[c].slot == slot) used = 1'b1;
      end
    end while (used);
    wait_cycles(LAT + 2);
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_layout_static();
    for (int logn = 0; logn < LOGN_CODES; logn++) begin
      for (int stride = 0; stride < 2; stride++) begin
        for (int row = 0; row < rows_of(logn); row++) begin
          bit seen [BANKS];
          bit words[int];
          foreach (seen[k]) seen[k] = 1'b0;
          for (int j = 0; j < LANES; j++) begin
            int i, bank;
            i    = coefficient(1'(stride), logn, row, j);
            bank = bank_of(logn, i);
            if (seen[bank])
              $fatal(
                  1, "N %0d mode %0d row %0d: bank %0d used twice", n_of(logn), stride, row, bank
              );
            seen[bank] = 1'b1;
            if (words.exists(bank * DEPTH + word_of(logn, 0, i))) $fatal(1, "word used twice");
            words[bank*DEPTH+word_of(logn, 0, i)] = 1'b1;
          end
        end
      end
    end
    $display("layout conflict-free for every row of both modes at %0d sizes", LOGN_CODES);
  endtask

  task automatic test_size(int logn);
    int lps;
    cur_logn = logn;
    lps      = lps_of(logn);
    pool_lp  = '{0, 1, 2, 3, lps - 3, lps - 2, lps - 1};
    foreach (pool_allowed[s]) pool_allowed[s] = 1'b1;
    $display("N = %0d, %0d LPs", n_of(logn), lps);

    scrub_range(0, 4);
    scrub_range(lps - 3, 3);
    run_traffic(TRAFFIC_CYCLES);

    // Scrub under light traffic, neighbours keep their data
    rate       = '{5, 8, 8, 8, 8, 8, 8, 8};
    traffic_on = 1'b1;
    release_slot(1);
    release_slot(2);
    scrub_range(1, 2);
    pool_allowed[1] = 1'b1;
    pool_allowed[2] = 1'b1;
    wait_cycles(TRAFFIC_CYCLES / 2);
    traffic_on = 1'b0;
    rate       = '{20, 30, 30, 30, 30, 30, 30, 30};
    drain();

    read_back();
    check_layout();
  endtask

  task automatic test_ecc();
    int slot, row, i, bank, word, lane;
    $display("ECC at N = %0d", n_of(cur_logn));
    slot = 0;
    row  = 5;

    // Single bit at every position of one word
    for (int bit_index = 0; bit_index < CW; bit_index++) begin
      issue(`BXM_SPAD_MMUL, 1'b1, 1'b0, 1'b0, slot, row);
      drain();
      lane = $urandom_range(LANES - 1);
      i    = coefficient(1'b0, cur_logn, row, lane);
      inject(bank_of(cur_logn, i), word_of(cur_logn, pool_lp[slot], i), bit_index, 1);
      issue(`BXM_SPAD_BCONV, 1'b0, 1'b0, 1'(bit_index % 2), slot, row);
      drain();
    end

    // Singles in several lanes, read in stride mode
    issue(`BXM_SPAD_MMUL, 1'b1, 1'b1, 1'b0, slot, 7);
    drain();
    for (int j = 0; j < 3; j++) begin
      i = coefficient(1'b1, cur_logn, 7, j * 5);
      inject(bank_of(cur_logn, i), word_of(cur_logn, pool_lp[slot], i), j * 11, 1);
    end
    issue(`BXM_SPAD_SKSC, 1'b0, 1'b1, 1'b1, slot, 7);
    drain();

    // Double bits, charged to the reading job
    issue(`BXM_SPAD_KSW, 1'b1, 1'b0, 1'b0, slot, 9);
    drain();
    i = coefficient(1'b0, cur_logn, 9, LANES - 1);
    bank = bank_of(cur_logn, i);
    word = word_of(cur_logn, pool_lp[slot], i);
    inject(bank, word, 3, 1);
    inject(bank, word, 40, 2);
    issue(`BXM_SPAD_KSW, 1'b0, 1'b0, 1'b0, slot, 9);
    issue(`BXM_SPAD_KSW, 1'b0, 1'b0, 1'b1, slot, 9);
    drain();

    // A double and a single in one read, in stride mode
    for (int k = 0; k < rows_of(cur_logn); k++) begin
      for (int j = 0; j < LANES; j++) begin
        if (coefficient(1'b1, cur_logn, k, j) == coefficient(1'b0, cur_logn, 9, LANES - 1)) begin
          i = coefficient(1'b1, cur_logn, k, (j + 1) % LANES);
          inject(bank_of(cur_logn, i), word_of(cur_logn, pool_lp[slot], i), 17, 1);
          issue(`BXM_SPAD_AUTO, 1'b0, 1'b1, 1'b1, slot, k);
        end
      end
    end
    drain();
    if (both_seen == 0) $fatal(1, "no read had a single and a double error");

    // Rewriting clears the errors
    issue(`BXM_SPAD_DMA_IN, 1'b1, 1'b0, 1'b0, slot, 9);
    issue(`BXM_SPAD_DMA_OUT, 1'b0, 1'b0, 1'b0, slot, 9);
    drain();

    if (corr_seen != corr_expected || uncorr_seen != uncorr_expected || uncorr_seen < 3) begin
      $fatal(1, "ECC events %0d corrected %0d uncorrectable, expected %0d %0d", corr_seen,
             uncorr_seen, corr_expected, uncorr_expected);
    end
    $display("  %0d corrected and %0d uncorrectable reads", corr_seen, uncorr_seen);
  endtask

  task automatic inject(int bank, int word, int bit_index, int weight);
    flip_bank   = bank;
    flip_word   = word;
    flip_index  = bit_index;
    flip_strobe = 1'b1;
    wait_cycles(1);
    flip_strobe = 1'b0;
    flips[flip_key(bank, word)] = weight;
  endtask

  // --------------------------------------------------------------------------
  // AXI4-Lite access, driven on the falling edge
  // --------------------------------------------------------------------------
  task automatic lite_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    write_addr = addr;
    write_bits = data & {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    s_awvalid  = 1'b1;
    s_awaddr   = addr;
    s_wvalid   = 1'b1;
    s_wdata    = data;
    s_wstrb    = strb;
    while (s_awvalid || s_wvalid) begin
      bit aw_fire, w_fire;
      aw_fire = s_awvalid && s_awready;
      w_fire  = s_wvalid && s_wready;
      wait_cycles(1);
      if (aw_fire) s_awvalid = 1'b0;
      if (w_fire) s_wvalid = 1'b0;
    end
    while (!s_bvalid) wait_cycles(1);
    if (s_bresp !== 2'b00) $fatal(1, "write of 0x%04h answered %b", addr, s_bresp);
    wait_cycles(1);
  endtask

  task automatic lite_read(logic [15:0] addr, output logic [31:0] data);
    bit fire;
    s_arvalid = 1'b1;
    s_araddr  = addr;
    do begin
      fire = s_arready;
      wait_cycles(1);
    end while (!fire);
    s_arvalid = 1'b0;
    while (!s_rvalid) wait_cycles(1);
    if (s_rresp !== 2'b00) $fatal(1, "read of 0x%04h answered %b", addr, s_rresp);
    data = s_rdata;
    wait_cycles(1);
  endtask

  // --------------------------------------------------------------------------
  // Error log helpers
  // --------------------------------------------------------------------------
  localparam logic [31:0] VALID_BIT = 32'h8000_0000;

  function automatic int lane_on_bank(bit stride, int row, int bank);
    for (int j = 0; j < LANES; j++) begin
      if (bank_of(cur_logn, coefficient(stride, cur_logn, row, j)) == bank) return j;
    end
    $fatal(1, "no lane of row %0d on bank %0d", row, bank);
    return 0;
  endfunction

  function automatic int word_on_bank(bit stride, int slot, int row, int bank);
    return word_of(cur_logn, pool_lp[slot],
                   coefficient(stride, cur_logn, row, lane_on_bank(stride, row, bank)));
  endfunction

  // One flipped bit is corrected, two are not
  task automatic flip_on_bank(bit stride, int slot, int row, int bank, int weight);
    int word;
    word = word_on_bank(stride, slot, row, bank);
    inject(bank, word, 4, 1);
    if (weight == 2) inject(bank, word, 39, 2);
  endtask

  // Stride rows that share no word with the first six rows
  function automatic bit stride_apart(int row);
    for (int j = 0; j < LANES; j++) begin
      if (coefficient(1'b1, cur_logn, row, j) < 6 * LANES) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [31:0] entry_of(int bank, int word, int client, bit job);
    event_t ev;
    ev.bank   = bank;
    ev.word   = word;
    ev.client = client;
    ev.job    = job;
    return log_entry(ev);
  endfunction

  task automatic expect_logs(string what, logic [31:0] ulog, logic [31:0] clog);
    logic [31:0] value;
    lite_read(`BXM_REG_ECC_ULOG, value);
    if (value !== ulog || value !== model_ulog) begin
      $fatal(1, "%s: ECC_ULOG %08h, expected %08h, register model %08h", what, value, ulog,
             model_ulog);
    end
    lite_read(`BXM_REG_ECC_CLOG, value);
    if (value !== clog || value !== model_clog) begin
      $fatal(1, "%s: ECC_CLOG %08h, expected %08h, register model %08h", what, value, clog,
             model_clog);
    end
  endtask

  task automatic read_row(int client, bit stride, bit job, int slot, int row);
    issue(client, 1'b0, stride, job, slot, row);
    drain();
  endtask

  // --------------------------------------------------------------------------
  // Error log tests
  // --------------------------------------------------------------------------
  task automatic test_error_log();
    int          slot;
    int          low;
    int          high;
    int          skew_row;
    logic [31:0] ulog;
    logic [31:0] clog;
    logic [31:0] value;
    $display("Error log at N = %0d", n_of(cur_logn));
    slot = 3;
    low  = 2;
    high = BANKS - 3;

    // Fresh rows and empty logs
    for (int row = 0; row < 6; row++) issue(`BXM_SPAD_DMA_IN, 1'b1, 1'b0, 1'b0, slot, row);
    for (int row = 3; row < 3 + rows_of(cur_logn) / 4; row++) begin
      if (stride_apart(row)) issue(`BXM_SPAD_MMUL, 1'b1, 1'b1, 1'b0, slot, row);
    end
    if (!stride_apart(3)) $fatal(1, "stride row 3 meets the first rows");
    drain();
    lite_write(`BXM_REG_ECC_ULOG, VALID_BIT);
    lite_write(`BXM_REG_ECC_CLOG, VALID_BIT);
    expect_logs("cleared", '0, '0);

    // One corrected word at a known bank and word
    flip_on_bank(1'b0, slot, 1, high, 1);
    read_row(`BXM_SPAD_MMUL, 1'b0, 1'b1, slot, 1);
    clog = entry_of(high, word_on_bank(1'b0, slot, 1, high), `BXM_SPAD_MMUL, 1'b1);
    expect_logs("single", '0, clog);

    // One uncorrectable word, read in stride mode
    flip_on_bank(1'b1, slot, 3, low + 1, 2);
    read_row(`BXM_SPAD_AUTO, 1'b1, 1'b0, slot, 3);
    ulog = entry_of(low + 1, word_on_bank(1'b1, slot, 3, low + 1), `BXM_SPAD_AUTO, 1'b0);
    expect_logs("double", ulog, clog);

    // First errors held
    flip_on_bank(1'b0, slot, 2, low, 1);
    read_row(`BXM_SPAD_BCONV, 1'b0, 1'b0, slot, 2);
    flip_on_bank(1'b0, slot, 4, high, 2);
    read_row(`BXM_SPAD_KSW, 1'b0, 1'b1, slot, 4);
    expect_logs("held", ulog, clog);

    // Two corrected lanes, the lower bank is logged
    lite_write(`BXM_REG_ECC_CLOG, VALID_BIT);
    flip_on_bank(1'b0, slot, 5, high, 1);
    flip_on_bank(1'b0, slot, 5, low, 1);
    read_row(`BXM_SPAD_SKSC, 1'b0, 1'b1, slot, 5);
    clog = entry_of(low, word_on_bank(1'b0, slot, 5, low), `BXM_SPAD_SKSC, 1'b1);
    expect_logs("two singles", ulog, clog);

    // The same in a stride row whose lower bank is served by the higher lane
    skew_row = -1;
    for (int row = 4; row < 3 + rows_of(cur_logn) / 4; row++) begin
      if (skew_row < 0 && stride_apart(
              row
          ) && lane_on_bank(
              1'b1, row, low
          ) > lane_on_bank(
              1'b1, row, high
          )) begin
        skew_row = row;
      end
    end
    if (skew_row < 0) $fatal(1, "no stride row with the banks in reverse lane order");
    lite_write(`BXM_REG_ECC_CLOG, VALID_BIT);
    flip_on_bank(1'b1, slot, skew_row, high, 1);
    flip_on_bank(1'b1, slot, skew_row, low, 1);
    read_row(`BXM_SPAD_NTT, 1'b1, 1'b0, slot, skew_row);
    clog = entry_of(low, word_on_bank(1'b1, slot, skew_row, low), `BXM_SPAD_NTT, 1'b0);
    expect_logs("two singles, stride", ulog, clog);

    // A double above a single, ULOG names the double and CLOG stays empty
    lite_write(`BXM_REG_ECC_ULOG, VALID_BIT);
    lite_write(`BXM_REG_ECC_CLOG, VALID_BIT);
    flip_on_bank(1'b0, slot, 0, low, 1);
    flip_on_bank(1'b0, slot, 0, high, 2);
    read_row(`BXM_SPAD_DMA_OUT, 1'b0, 1'b1, slot, 0);
    ulog = entry_of(high, word_on_bank(1'b0, slot, 0, high), `BXM_SPAD_DMA_OUT, 1'b1);
    expect_logs("double above single", ulog, '0);

    // Writes that leave VALID at 0 change nothing
    lite_write(`BXM_REG_ECC_ULOG, 32'h7FFF_FFFF);
    lite_write(`BXM_REG_ECC_ULOG, 32'hFFFF_FFFF, 4'b0111);
    expect_logs("writes without VALID", ulog, '0);
    lite_write(`BXM_REG_ECC_ULOG, 32'hFFFF_FFFF);
    expect_logs("W1C", '0, '0);

    // A clear in the cycle of a logged read keeps the read, for both registers
    ulog = entry_of(high, word_on_bank(1'b0, slot, 4, high), `BXM_SPAD_AUTO, 1'b1);
    clog = entry_of(low, word_on_bank(1'b0, slot, 2, low), `BXM_SPAD_MMUL, 1'b1);
    for (int delay = 4; delay < 20; delay++) begin
      int races;
      if (!model_ulog[`BXM_ECCLOG_VALID]) read_row(`BXM_SPAD_KSW, 1'b0, 1'b0, slot, 4);
      if (!model_clog[`BXM_ECCLOG_VALID]) read_row(`BXM_SPAD_KSW, 1'b0, 1'b0, slot, 2);
      races = ulog_races;
      fork
        issue(`BXM_SPAD_AUTO, 1'b0, 1'b0, 1'b1, slot, 4);
        begin
          wait_cycles(delay);
          lite_write(`BXM_REG_ECC_ULOG, VALID_BIT);
        end
      join
      drain();
      lite_read(`BXM_REG_ECC_ULOG, value);
      if (value !== model_ulog) $fatal(1, "ECC_ULOG %08h, model %08h", value, model_ulog);
      if (ulog_races != races && value !== ulog) begin
        $fatal(1, "ECC_ULOG %08h after a clear met the read, expected %08h", value, ulog);
      end
      races = clog_races;
      fork
        issue(`BXM_SPAD_MMUL, 1'b0, 1'b0, 1'b1, slot, 2);
        begin
          wait_cycles(delay);
          lite_write(`BXM_REG_ECC_CLOG, VALID_BIT);
        end
      join
      drain();
      lite_read(`BXM_REG_ECC_CLOG, value);
      if (value !== model_clog) $fatal(1, "ECC_CLOG %08h, model %08h", value, model_clog);
      if (clog_races != races && value !== clog) begin
        $fatal(1, "ECC_CLOG %08h after a clear met the read, expected %08h", value, clog);
      end
    end
    if (ulog_races == 0 || clog_races == 0) begin
      $fatal(1, "no clear met a logged read (%0d ULOG, %0d CLOG)", ulog_races, clog_races);
    end

    // The counters count the same reads
    lite_read(`BXM_REG_ECC_CORR, value);
    if (value != 32'(model_corr_count))
      $fatal(1, "ECC_CORR %0d, expected %0d", value, model_corr_count);
    lite_read(`BXM_REG_ECC_UNCORR, value);
    if (value != 32'(model_uncorr_count)) begin
      $fatal(1, "ECC_UNCORR %0d, expected %0d", value, model_uncorr_count);
    end

    // Pin reset
    rst = 1'b1;
    wait_cycles(3);
    rst = 1'b0;
    wait_cycles(1);
    expect_logs("after reset", '0, '0);
    $display("  %0d and %0d clears met a logged read", ulog_races, clog_races);
  endtask

  task automatic test_reset();
    $display("Reset");

    // In mid-traffic, with requests held through reset
    traffic_on = 1'b1;
    wait_cycles(500);
    rst = 1'b1;
    wait_cycles(4);
    rst = 1'b0;
    wait_cycles(500);
    traffic_on = 1'b0;
    drain();
    read_back();

    // Alone, then a write and a read of the same row in the first cycle
    rst = 1'b1;
    wait_cycles(3);
    issue(`BXM_SPAD_MMUL, 1'b1, 1'b0, 1'b0, 3, 2);
    issue(`BXM_SPAD_NTT, 1'b0, 1'b0, 1'b0, 3, 2);
    issue(`BXM_SPAD_BCONV, 1'b0, 1'b0, 1'b1, 3, 2);
    wait_cycles(2);
    rst = 1'b0;
    drain();

    // A scrub taken in the first cycle
    rst = 1'b1;
    wait_cycles(3);
    scrub_start(0, 1);
    wait_cycles(2);
    rst = 1'b0;
    scrub_finish();
    read_back();
  endtask

  initial begin
    void'($urandom(32'h5BAD));
    build_columns();
    rst            = 1'b1;
    req_valid      = '0;
    scrub_valid    = 1'b0;
    flip_strobe    = 1'b0;
    traffic_on     = 1'b0;
    cycle          = 0;
    scrub_done_due = -1;
    rate           = '{20, 30, 30, 30, 30, 30, 30, 30};
    foreach (peek_addr[b]) peek_addr[b] = '0;
    s_awvalid  = 1'b0;
    s_wvalid   = 1'b0;
    s_arvalid  = 1'b0;
    s_awaddr   = '0;
    s_wdata    = '0;
    s_wstrb    = '0;
    s_araddr   = '0;
    write_addr = '0;
    write_bits = '0;
    ulog_races = 0;
    clog_races = 0;
    log_reset();
    foreach (ref_written[s, i]) ref_written[s][i] = -100;
    foreach (ref_known[s, i]) ref_known[s][i] = 1'b0;

    test_layout_static();
    wait_cycles(5);
    rst = 1'b0;

    for (int logn = 0; logn < LOGN_CODES; logn++) test_size(logn);
    test_ecc();
    test_error_log();
    test_reset();

    foreach (grants[c]) $display("  client %0d granted %0d", c, grants[c]);
    $display("  %0d reads, %0d writes, %0d reads within 3 cycles of a write", reads, writes,
             close_raw);
    for (int logn = 0; logn < LOGN_CODES; logn++) begin
      if (mode_hits[logn][0] == 0 || mode_hits[logn][1] == 0) $fatal(1, "mode not covered");
    end
    if (close_raw == 0) $fatal(1, "no read followed a write closely");
    for (int c = 0; c <= NREQ; c++) if (grants[c] == 0) $fatal(1, "client %0d never granted", c);
    $display("TEST PASSED");
    $finish;
  end

endmodule
