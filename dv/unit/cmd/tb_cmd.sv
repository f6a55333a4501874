// ============================================================================
// tb_cmd.sv : unit testbench for the control core
// ============================================================================
`timescale 1ns / 1ps
`include "bxm_defs.vh"
`include "bxm_regs_defs.vh"
`include "bxm_cmd_defs.vh"

module tb_cmd #(
    parameter LANES     = 64,
    parameter AXI_DW    = 512,
    parameter LOGN_MAX  = 14,
    parameter LMAX      = 8,
    parameter MAC_LANES = 64
);

  localparam AW = `BXM_ADDR_W;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int ABORT_BOUND = 20_000;
  localparam logic [63:0] CPL_MARK = 64'hFFFF_FFFF_FFFF_FFFF;

  // ==========================================================================
  // Clock, reset, watchdog
  // ==========================================================================
  logic   clk = 1'b0;
  logic   rst = 1'b1;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "bench watchdog expired at cycle %0d", cycle);
  end

  // ==========================================================================
  // DUT signals
  // ==========================================================================
  logic enable;
  logic [`BXM_RINGS*AW-1:0] ring_base;
  logic [`BXM_RINGS*`BXM_RING_LOG2_W-1:0] ring_size_log2;
  logic [`BXM_RINGS*`BXM_RING_IDX_W-1:0] ring_tail;
  logic [`BXM_RINGS*AW-1:0] ring_cq_base;
  wire [`BXM_RINGS*`BXM_RING_IDX_W-1:0] ring_head;
  logic [31:0] watchdog_limit;
  wire cpl_valid;
  wire [1:0] cpl_ring;
  wire err_count_valid;
  wire [7:0] err_count_code;
  wire [1:0] job_active;
  logic [7:0] slot_block;
  logic [7:0] slot_loaded;
  wire [7:0] slot_busy;
  wire c_req_valid;
  logic c_req_ready;
  wire [14:0] c_req_addr;
  logic c_rsp_valid;
  logic [63:0] c_rsp_data;
  logic srst_req;
  wire srst_quiet;
  wire f_req_valid;
  logic f_req_ready;
  wire [AW-1:0] f_req_addr;
  wire [23:0] f_req_bytes;
  logic f_rsp_valid;
  logic [AXI_DW-1:0] f_rsp_data;
  logic f_rsp_last;
  logic f_rsp_err;
  wire din_valid;
  logic din_ready;
  wire [`BXM_DIN_W-1:0] din_uop;
  logic din_done;
  wire dout_valid;
  logic dout_ready;
  wire [`BXM_DOUT_W-1:0] dout_uop;
  wire [511:0] dout_data;
  logic dout_done;
  logic dma_err_valid;
  logic dma_err_job;
  logic dma_kill_ack;
  logic dma_idle;
  wire chk_start_valid;
  wire chk_start_job;
  wire [7:0] chk_start_op;
  wire [2:0] chk_start_slot;
  wire [31:0] chk_start_galois;
  logic chk_hdr_valid;
  logic chk_hdr_job;
  logic [7:0] chk_hdr_status;
  logic [3:0] chk_hdr_limbs;
  logic [1:0] chk_hdr_logn;
  logic [7:0] chk_hdr_level;
  logic [15:0] chk_hdr_noise;
  logic chk_err_valid;
  logic chk_err_job;
  logic [7:0] chk_err_status;
  logic chk_pass_valid;
  logic chk_pass_job;
  logic [31:0] chk_res_crc0;
  logic [31:0] chk_res_crc1;
  wire scrub_valid;
  logic scrub_ready;
  wire [8:0] scrub_lp;
  wire [8:0] scrub_count;
  wire [1:0] scrub_logn;
  logic scrub_done;
  logic ecc_err_valid;
  logic ecc_err_job;
  wire kill_valid;
  wire kill_job;
  wire ntt_uop_valid;
  logic ntt_uop_ready;
  wire [`BXM_UOP_W-1:0] ntt_uop;
  logic ntt_uop_done;
  logic ntt_kill_ack;
  wire mmul_uop_valid;
  logic mmul_uop_ready;
  wire [`BXM_UOP_W-1:0] mmul_uop;
  logic mmul_uop_done;
  logic mmul_kill_ack;

  bxm_cmd #(
      .LANES    (LANES),
      .AXI_DW   (AXI_DW),
      .LOGN_MAX (LOGN_MAX),
      .LMAX     (LMAX),
      .MAC_LANES(MAC_LANES)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .enable          (enable),
      .ring_base       (ring_base),
      .ring_size_log2  (ring_size_log2),
      .ring_tail       (ring_tail),
      .ring_cq_base    (ring_cq_base),
      .ring_head       (ring_head),
      .watchdog_limit  (watchdog_limit),
      .cpl_valid       (cpl_valid),
      .cpl_ring        (cpl_ring),
      .err_count_valid (err_count_valid),
      .err_count_code  (err_count_code),
      .job_active      (job_active),
      .slot_block      (slot_block),
      .slot_loaded     (slot_loaded),
      .slot_busy       (slot_busy),
      .c_req_valid     (c_req_valid),
      .c_req_ready     (c_req_ready),
      .c_req_addr      (c_req_addr),
      .c_rsp_valid     (c_rsp_valid),
      .c_rsp_data      (c_rsp_data),
      .srst_req        (srst_req),
      .srst_quiet      (srst_quiet),
      .f_req_valid     (f_req_valid),
      .f_req_ready     (f_req_ready),
      .f_req_addr      (f_req_addr),
      .f_req_bytes     (f_req_bytes),
      .f_rsp_valid     (f_rsp_valid),
      .f_rsp_data      (f_rsp_data),
      .f_rsp_last      (f_rsp_last),
      .f_rsp_err       (f_rsp_err),
      .din_valid       (din_valid),
      .din_ready       (din_ready),
      .din_uop         (din_uop),
      .din_done        (din_done),
      .dout_valid      (dout_valid),
      .dout_ready      (dout_ready),
      .dout_uop        (dout_uop),
      .dout_data       (dout_data),
      .dout_done       (dout_done),
      .dma_err_valid   (dma_err_valid),
      .dma_err_job     (dma_err_job),
      .dma_kill_ack    (dma_kill_ack),
      .dma_idle        (dma_idle),
      .chk_start_valid (chk_start_valid),
      .chk_start_job   (chk_start_job),
      .chk_start_op    (chk_start_op),
      .chk_start_slot  (chk_start_slot),
      .chk_start_galois(chk_start_galois),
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
      .chk_res_crc1    (chk_res_crc1),
      .scrub_valid     (scrub_valid),
      .scrub_ready     (scrub_ready),
      .scrub_lp        (scrub_lp),
      .scrub_count     (scrub_count),
      .scrub_logn      (scrub_logn),
      .scrub_done      (scrub_done),
      .ecc_err_valid   (ecc_err_valid),
      .ecc_err_job     (ecc_err_job),
      .kill_valid      (kill_valid),
      .kill_job        (kill_job),
      .ntt_uop_valid   (ntt_uop_valid),
      .ntt_uop_ready   (ntt_uop_ready),
      .ntt_uop         (ntt_uop),
      .ntt_uop_done    (ntt_uop_done),
      .ntt_kill_ack    (ntt_kill_ack),
      .mmul_uop_valid  (mmul_uop_valid),
      .mmul_uop_ready  (mmul_uop_ready),
      .mmul_uop        (mmul_uop),
      .mmul_uop_done   (mmul_uop_done),
      .mmul_kill_ack   (mmul_kill_ack)
  );

  // ==========================================================================
  // Card memory, 64-bit words
  // ==========================================================================
  logic [63:0] mem[logic [AW-1:0]];

  function automatic logic [63:0] rd64(input logic [AW-1:0] a);
    return mem.exists(a) ? mem[a] : 64'hDEAD_BEEF_DEAD_BEEF;
  endfunction

  // ==========================================================================
  // Command scripts, keyed by the operand A address
  // ==========================================================================
  typedef struct {
    logic [7:0]    op;
    logic [2:0]    slot;
    logic          barrier;
    logic [15:0]   tag;
    logic [AW-1:0] a,             b, r;
    int            limbs;
    logic [1:0]    logn;
    logic [7:0]    level;
    logic [15:0]   noise;
    logic [7:0]    hdr_status;
    int            err_kind;             // ERR_NONE and the other codes below
    int            err_after;            // body reads done before the error
    logic [7:0]    err_status;
    logic [7:0]    want;
    int            ring;
    int            index;
    logic          phase;
    longint        hdr_done_at;          // cycle of the result header response
    longint        first_read_at;
    longint        detect_at;
    longint        drained_at;           // every kill_ack of its abort collected
    longint        cpl_at;
    int            cpl_count;
  } script_t;

  script_t scripts[$];
  int by_addr[logic [AW-1:0]];
  int by_slot_index[int];  // ring * 65536 + index

  localparam ERR_NONE = 0, ERR_CHK = 1, ERR_BUS = 2, ERR_ECC = 3, ERR_HANG = 4, ERR_WB_BUS = 5;

  int slot_logn[8];
  int slot_limbs[8];

  // ==========================================================================
  // Token model of the scratchpad, one token per physical LP
  // ==========================================================================
  int unsigned lp_token[512];

  function automatic int unsigned mix(input int unsigned a, input int unsigned b,
                                      input int unsigned c);
    int unsigned h;
    h = a * 32'h9E3779B1 ^ (b + 32'h7F4A7C15) * 32'h85EBCA6B ^ (c + 32'h165667B1) * 32'hC2B2AE35;
    h = h ^ (h >> 15);
    return h * 32'h2C1B3C6D;
  endfunction

  function automatic int unsigned body_token(input logic [AW-1:0] addr);
    return mix(addr[31:0], 32'h11, 32'h22);
  endfunction

  // ==========================================================================
  // Fetch responder
  // ==========================================================================
  typedef struct {
    logic [AW-1:0] addr;
    longint due;
  } fetch_t;
  fetch_t fetch_q[$];
  int fetch_beat;
  logic [AW-1:0] fetch_err_addr[$];
  int fetch_log_ring[$];
  int fetch_count[logic [AW-1:0]];

  function automatic int ring_of(input logic [AW-1:0] a);
    return (a - 40'h10_0000_0000) >> 16;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      f_req_ready <= 1'b0;
      f_rsp_valid <= 1'b0;
      fetch_beat = 0;
    end else begin
      f_req_ready <= ($urandom_range(0, 3) != 0);
      if (f_req_valid && f_req_ready) begin
        fetch_q.push_back('{addr: f_req_addr, due: cycle + $urandom_range(5, 40)});
        fetch_log_ring.push_back(ring_of(f_req_addr));
        if (!fetch_count.exists(f_req_addr)) fetch_count[f_req_addr] = 0;
        fetch_count[f_req_addr]++;
        if (f_req_bytes != 24'd64) $fatal(1, "fetch of %0d bytes", f_req_bytes);
      end
      f_rsp_valid <= 1'b0;
      if (fetch_q.size() > 0 && fetch_q[0].due <= cycle) begin
        logic [511:0] line;
        for (int w = 0; w < 8; w++) line[w*64+:64] = rd64(fetch_q[0].addr + 8 * w);
        f_rsp_valid <= 1'b1;
        f_rsp_data  <= line[fetch_beat*AXI_DW+:AXI_DW];
        f_rsp_err   <= 1'b0;
        foreach (fetch_err_addr[e]) if (fetch_err_addr[e] == fetch_q[0].addr) f_rsp_err <= 1'b1;
        if (fetch_beat == 512 / AXI_DW - 1) begin
          f_rsp_last <= 1'b1;
          fetch_beat = 0;
          void'(fetch_q.pop_front());
        end else begin
          f_rsp_last <= 1'b0;
          fetch_beat++;
        end
      end
    end
  end

  // ==========================================================================
  // Constant port, slot info word
  // ==========================================================================
  int creq_slot[$];
  always @(posedge clk) begin
    if (rst) begin
      c_req_ready <= 1'b0;
      c_rsp_valid <= 1'b0;
    end else begin
      c_req_ready <= ($urandom_range(0, 1) != 0);
      c_rsp_valid <= 1'b0;
      if (creq_slot.size() > 0 && $urandom_range(0, 2) == 0) begin
        int s;
        s = creq_slot.pop_front();
        c_rsp_valid <= 1'b1;
        c_rsp_data  <= {40'd0, 8'(slot_limbs[s]), 8'(slot_logn[s] + 12), 8'(8'h30 + s)};
      end
      if (c_req_valid && c_req_ready) begin
        if (c_req_addr[11:0] != 12'd0) $fatal(1, "constant read of word %0d", c_req_addr[11:0]);
        creq_slot.push_back(int'(c_req_addr[14:12]));
      end
    end
  end

  // ==========================================================================
  // Per-job checker model
  // ==========================================================================
  int job_script[2];
  bit job_started[2];
  int job_hdr_need[2];
  int job_hdr_seen[2];
  int job_body_need[2];
  int job_body_seen[2];
  bit job_passed[2];
  longint job_hdr_due[2];
  longint job_pass_due[2];
  longint job_err_due[2];
  int job_err_kind[2];
  longint job_kill_at[2];
  bit job_killed[2];

  function automatic int body_count(input script_t s);
    case (s.op)
      `BXM_OP_ADD, `BXM_OP_SUB: return 4 * s.limbs;
      default: return 2 * s.limbs + 1;
    endcase
  endfunction

  function automatic int peak_lps(input script_t s);
    case (s.op)
      `BXM_OP_ADD, `BXM_OP_SUB: return 4 * s.limbs;
      `BXM_OP_PTADD: return 2 * s.limbs + 1;
      default: return 3 * s.limbs + 1;
    endcase
  endfunction

  function automatic int region_base(input int j, input script_t s);
    return j == 0 ? 0 : `BXM_SPAD_DEPTH * LANES / (4096 << s.logn) - peak_lps(s);
  endfunction

  // Every LP written by a job lies in its own region and in no other job's
  int lp_owner[512];

  function automatic void check_lp(input int j, input int lp);
    script_t s;
    s = scripts[job_script[j]];
    if (lp < region_base(j, s) || lp >= region_base(j, s) + peak_lps(s))
      $fatal(1, "job %0d wrote LP %0d outside its region", j, lp);
    if (lp_owner[lp] != 0 && lp_owner[lp] != j + 1)
      $fatal(1, "job %0d wrote LP %0d of the other job", j, lp);
    lp_owner[lp] = j + 1;
  endfunction

  // ==========================================================================
  // DMA-in and DMA-out responders
  // ==========================================================================
  typedef struct {
    logic [127:0] uop;
    logic [511:0] data;
    int unsigned token;
    longint due;
    bit job;
  } dq_t;
  dq_t din_q[$];
  dq_t dout_q[$];
  longint dma_kill_due;
  bit kill_pending[2];
  int hdr_writes[logic [AW-1:0]];

  // ==========================================================================
  // Datapath unit responders
  // ==========================================================================
  typedef struct {
    logic [95:0] uop;
    int unsigned s0_token;
    int unsigned s1_token;
    longint due;
  } uq_t;
  uq_t mmul_q[$];
  uq_t ntt_q[$];
  longint mmul_kill_due;
  longint ntt_kill_due;
  bit hang_job[2];
  longint ecc_due[2];
  longint bus_due[2];

  function automatic int unsigned unit_result(input bit is_ntt, input logic [95:0] u,
                                              input int unsigned t0, input int unsigned t1);
    int unsigned op;
    op = {27'd0, is_ntt, u[`BXM_UOP_OP]};
    return mix(op * 16 + u[`BXM_UOP_MI], t0, t1);
  endfunction

  task automatic accept_unit(input bit is_ntt, input logic [95:0] u, ref uq_t q[$]);
    uq_t e;
    e.uop = u;
    e.s0_token = lp_token[u[`BXM_UOP_SRC0]];
    e.s1_token = lp_token[u[`BXM_UOP_SRC1]];
    e.due = hang_job[u[`BXM_UOP_JOB]] ? 64'h7FFF_FFFF_FFFF : cycle + $urandom_range(8, 60);
    if (kill_valid && kill_job == u[`BXM_UOP_JOB])
      $fatal(1, "micro-op issued in the kill cycle of job %0d", kill_job);
    if (job_killed[u[`BXM_UOP_JOB]])
      $fatal(1, "micro-op issued for killed job %0d", u[`BXM_UOP_JOB]);
    foreach (mmul_q[i])
      if (mmul_q[i].uop[`BXM_UOP_JOB] != u[`BXM_UOP_JOB]) $fatal(1, "units hold two jobs at once");
    foreach (ntt_q[i])
      if (ntt_q[i].uop[`BXM_UOP_JOB] != u[`BXM_UOP_JOB]) $fatal(1, "units hold two jobs at once");
    q.push_back(e);
  endtask

  task automatic finish_unit(input bit is_ntt, ref uq_t q[$]);
    uq_t e;
    e = q.pop_front();
    if (lp_token[e.uop[`BXM_UOP_SRC0]] != e.s0_token)
      $fatal(1, "unit %0d source LP %0d changed while in use", is_ntt, e.uop[`BXM_UOP_SRC0]);
    check_lp(e.uop[`BXM_UOP_JOB], e.uop[`BXM_UOP_DST]);
    lp_token[e.uop[`BXM_UOP_DST]] =
        unit_result(is_ntt, e.uop, e.s0_token, (is_ntt ? 0 : e.s1_token));
  endtask

  always @(posedge clk) begin
    if (rst) begin
      din_ready <= 1'b0;
      dout_ready <= 1'b0;
      din_done <= 1'b0;
      dout_done <= 1'b0;
      dma_kill_ack <= 1'b0;
      dma_err_valid <= 1'b0;
      mmul_uop_ready <= 1'b0;
      ntt_uop_ready <= 1'b0;
      mmul_uop_done <= 1'b0;
      ntt_uop_done <= 1'b0;
      mmul_kill_ack <= 1'b0;
      ntt_kill_ack <= 1'b0;
      ecc_err_valid <= 1'b0;
      chk_hdr_valid <= 1'b0;
      chk_err_valid <= 1'b0;
      chk_pass_valid <= 1'b0;
      scrub_ready <= 1'b0;
      scrub_done <= 1'b0;
      din_q.delete();
      dout_q.delete();
      mmul_q.delete();
      ntt_q.delete();
      dma_kill_due  = 0;
      kill_pending  = '{0, 0};
      mmul_kill_due = 0;
      ntt_kill_due  = 0;
      for (int j = 0; j < 2; j++) begin
        job_script[j] = -1;
        job_started[j] = 0;
        job_hdr_due[j] = 0;
        job_pass_due[j] = 0;
        job_err_due[j] = 0;
        job_killed[j] = 0;
        hang_job[j] = 0;
        ecc_due[j] = 0;
        bus_due[j] = 0;
      end
    end else begin
      din_ready <= ($urandom_range(0, 3) != 0);
      dout_ready <= ($urandom_range(0, 3) != 0);
      mmul_uop_ready <= ($urandom_range(0, 2) != 0);
      ntt_uop_ready <= ($urandom_range(0, 2) != 0);
      din_done <= 1'b0;
      dout_done <= 1'b0;
      mmul_uop_done <= 1'b0;
      ntt_uop_done <= 1'b0;
      dma_kill_ack <= 1'b0;
      mmul_kill_ack <= 1'b0;
      ntt_kill_ack <= 1'b0;
      dma_err_valid <= 1'b0;
      ecc_err_valid <= 1'b0;
      chk_hdr_valid <= 1'b0;
      chk_err_valid <= 1'b0;
      chk_pass_valid <= 1'b0;

      // Kill bus
      if (kill_valid) begin
        dq_t keep [$];
        uq_t ukeep[$];
        job_killed[kill_job] = 1;
        job_kill_at[kill_job] = cycle;
        keep = {};
        foreach (din_q[i]) if (din_q[i].job != kill_job) keep.push_back(din_q[i]);
        din_q = keep;
        keep  = {};
        foreach (dout_q[i]) if (dout_q[i].job != kill_job) keep.push_back(dout_q[i]);
        dout_q = keep;
        ukeep  = {};
        foreach (mmul_q[i]) if (mmul_q[i].uop[`BXM_UOP_JOB] != kill_job) ukeep.push_back(mmul_q[i]);
        mmul_q = ukeep;
        ukeep  = {};
        foreach (ntt_q[i]) if (ntt_q[i].uop[`BXM_UOP_JOB] != kill_job) ukeep.push_back(ntt_q[i]);
        ntt_q = ukeep;
        if (kill_pending[!kill_job]) $fatal(1, "second kill before the first was acknowledged");
        kill_pending[kill_job] = 1;
        dma_kill_due = cycle + $urandom_range(20, 700);
        mmul_kill_due = cycle + $urandom_range(2, 100);
        ntt_kill_due = cycle + $urandom_range(2, 100);
        job_hdr_due[kill_job] = 0;
        job_pass_due[kill_job] = 0;
        job_err_due[kill_job] = 0;
        ecc_due[kill_job] = 0;
        bus_due[kill_job] = 0;
        hang_job[kill_job] = 0;
      end
      if (dma_kill_due != 0 && cycle >= dma_kill_due) begin
        dma_kill_ack <= 1'b1;
        dma_kill_due = 0;
      end
      if (mmul_kill_due != 0 && cycle >= mmul_kill_due) begin
        mmul_kill_ack <= 1'b1;
        mmul_kill_due = 0;
      end
      if (ntt_kill_due != 0 && cycle >= ntt_kill_due) begin
        ntt_kill_ack <= 1'b1;
        ntt_kill_due = 0;
      end
      if (dma_kill_due == 0 && mmul_kill_due == 0 && ntt_kill_due == 0) begin
        for (int j = 0; j < 2; j++) begin
          if (kill_pending[j] && job_script[j] >= 0) scripts[job_script[j]].drained_at = cycle;
        end
        kill_pending = '{0, 0};
      end

      // Checker start
      if (chk_start_valid) begin
        job_started[chk_start_job] = 1;
        job_script[chk_start_job] = -1;
        job_hdr_seen[chk_start_job] = 0;
        job_body_seen[chk_start_job] = 0;
        job_passed[chk_start_job] = 0;
        job_killed[chk_start_job] = 0;
      end

      // DMA-in
      if (din_valid && din_ready) begin
        dq_t e;
        e.uop = din_uop;
        e.job = din_uop[`BXM_DIN_JOB];
        e.due = cycle + $urandom_range(4, 80);
        if (job_killed[e.job]) $fatal(1, "DMA-in micro-op for killed job %0d", e.job);
        if (din_uop[`BXM_DIN_KIND] == `BXM_DIN_HEADER && din_uop[`BXM_DIN_BODY] == `BXM_BODY_A) begin
          int si;
          si = by_addr[din_uop[`BXM_DIN_ADDR]];
          if (scripts[si].first_read_at == 0) scripts[si].first_read_at = cycle;
        end
        din_q.push_back(e);
      end
      if (din_q.size() > 0 && din_q[0].due <= cycle) begin
        dq_t e;
        bit  j;
        e = din_q.pop_front();
        j = e.job;
        din_done <= 1'b1;
        if (e.uop[`BXM_DIN_KIND] == `BXM_DIN_HEADER) begin
          if (e.uop[`BXM_DIN_BODY] == `BXM_BODY_A) begin
            job_script[j]   = by_addr[e.uop[`BXM_DIN_ADDR]];
            job_hdr_need[j] = 2;
          end
          job_hdr_seen[j]++;
          if (job_script[j] >= 0 && job_hdr_seen[j] == job_hdr_need[j])
            job_hdr_due[j] = cycle + $urandom_range(3, 30);
        end else begin
          script_t s;
          s = scripts[job_script[j]];
          check_lp(j, e.uop[`BXM_DIN_LP]);
          lp_token[e.uop[`BXM_DIN_LP]] = body_token(e.uop[`BXM_DIN_ADDR]);
          job_body_seen[j]++;
          if (s.err_kind != ERR_NONE && job_body_seen[j] == s.err_after) begin
            job_err_due[j]  = cycle + $urandom_range(1, 20);
            job_err_kind[j] = s.err_kind;
          end
          if (job_body_seen[j] == body_count(s)) job_pass_due[j] = cycle + $urandom_range(2, 40);
        end
      end

      // Checker verdicts and injected errors
      for (int j = 0; j < 2; j++) begin
        if (job_hdr_due[j] != 0 && cycle >= job_hdr_due[j]) begin
          script_t s;
          s = scripts[job_script[j]];
          job_hdr_due[j] = 0;
          chk_hdr_valid  <= 1'b1;
          chk_hdr_job    <= j[0];
          chk_hdr_status <= s.hdr_status;
          chk_hdr_limbs  <= s.limbs[3:0];
          chk_hdr_logn   <= s.logn;
          chk_hdr_level  <= s.level;
          chk_hdr_noise  <= s.noise;
          if (s.hdr_status != 0) scripts[job_script[j]].detect_at = cycle;
          if (s.err_kind == ERR_HANG) hang_job[j] = 1;
          if (s.err_kind != ERR_NONE && s.err_kind != ERR_HANG && s.err_after == 0) begin
            job_err_due[j]  = cycle + $urandom_range(30, 200);
            job_err_kind[j] = s.err_kind;
          end
          break;
        end
      end
      for (int j = 0; j < 2; j++) begin
        if (job_err_due[j] != 0 && cycle >= job_err_due[j]) begin
          script_t s;
          s = scripts[job_script[j]];
          job_err_due[j] = 0;
          case (job_err_kind[j])
            ERR_CHK: begin
              chk_err_valid  <= 1'b1;
              chk_err_job    <= j[0];
              chk_err_status <= s.err_status;
              scripts[job_script[j]].detect_at = cycle;
            end
            ERR_BUS: begin
              dma_err_valid <= 1'b1;
              dma_err_job   <= j[0];
              scripts[job_script[j]].detect_at = cycle;
            end
            ERR_ECC: begin
              ecc_err_valid <= 1'b1;
              ecc_err_job   <= j[0];
              scripts[job_script[j]].detect_at = cycle;
            end
            default: hang_job[j] = 1;
          endcase
          job_pass_due[j] = 0;
          break;
        end
      end
      for (int j = 0; j < 2; j++) begin
        if (job_pass_due[j] != 0 && cycle >= job_pass_due[j] && !chk_err_valid) begin
          job_pass_due[j] = 0;
          job_passed[j]   = 1;
          chk_pass_valid <= 1'b1;
          chk_pass_job   <= j[0];
          break;
        end
      end
      chk_res_crc0 <= 32'hC0C0_0000 + 32'(job_script[0]);
      chk_res_crc1 <= 32'hC1C1_0000 + 32'(job_script[1]);

      // Units
      if (mmul_uop_valid && mmul_uop_ready) accept_unit(0, mmul_uop, mmul_q);
      if (ntt_uop_valid && ntt_uop_ready) accept_unit(1, ntt_uop, ntt_q);
      if (mmul_q.size() > 0 && mmul_q[0].due <= cycle) begin
        finish_unit(0, mmul_q);
        mmul_uop_done <= 1'b1;
      end
      if (ntt_q.size() > 0 && ntt_q[0].due <= cycle) begin
        finish_unit(1, ntt_q);
        ntt_uop_done <= 1'b1;
      end

      // DMA-out
      if (dout_valid && dout_ready) begin
        dq_t e;
        e.uop   = dout_uop;
        e.data  = dout_data;
        e.job   = dout_uop[`BXM_DOUT_JOB];
        e.token = lp_token[dout_uop[`BXM_DOUT_LP]];
        e.due   = cycle + $urandom_range(4, 60);
        if (job_killed[e.job] && dout_uop[`BXM_DOUT_KIND] != `BXM_DOUT_CPL)
          $fatal(1, "DMA-out micro-op for killed job %0d", e.job);
        if (job_killed[e.job] && kill_pending[e.job])
          $fatal(1, "completion of job %0d before every kill_ack", e.job);
        if (dout_uop[`BXM_DOUT_KIND] != `BXM_DOUT_CPL && !job_passed[e.job])
          $fatal(1, "result write of job %0d before the checks passed", e.job);
        dout_q.push_back(e);
      end
      if (dout_q.size() > 0 && dout_q[0].due <= cycle) begin
        dq_t e;
        int  si;
        e  = dout_q.pop_front();
        si = job_script[e.job];
        dout_done <= 1'b1;
        case (e.uop[`BXM_DOUT_KIND])
          `BXM_DOUT_HEADER: begin
            logic [AW-1:0] a;
            a = e.uop[`BXM_DOUT_ADDR];
            for (int w = 0; w < 8; w++) mem[a+8*w] = e.data[w*64+:64];
            if (!hdr_writes.exists(a)) hdr_writes[a] = 0;
            hdr_writes[a]++;
            if (e.data != 0) scripts[si].hdr_done_at = cycle;
          end
          `BXM_DOUT_CPL: begin
            logic [AW-1:0] a;
            a = e.uop[`BXM_DOUT_ADDR];
            mem[a] = e.data[63:0];
            mem[a+8] = e.data[127:64];
          end
          default: begin
            logic [AW-1:0] a;
            int lp;
            if (scripts[si].err_kind == ERR_WB_BUS && scripts[si].detect_at == 0) begin
              dma_err_valid <= 1'b1;
              dma_err_job   <= e.job;
              scripts[si].detect_at = cycle;
            end
            a  = e.uop[`BXM_DOUT_ADDR];
            lp = e.uop[`BXM_DOUT_LP];
            if (lp_token[lp] != e.token) $fatal(1, "result LP %0d changed during write-back", lp);
            mem[a] = {32'd0, e.token};
          end
        endcase
      end
    end
  end

  // Scrub responder clears the tokens of the region
  longint scrub_due;
  always @(posedge clk) begin
    if (rst) begin
      scrub_due = 0;
    end else begin
      scrub_ready <= ($urandom_range(0, 1) != 0);
      scrub_done  <= 1'b0;
      if (scrub_valid && scrub_ready) begin
        bit hit;
        hit = 0;
        for (int j = 0; j < 2; j++) begin
          if (job_script[j] >= 0 && scrub_lp == region_base(
                  j, scripts[job_script[j]]
              ) && scrub_count == peak_lps(
                  scripts[job_script[j]]
              ) && lp_owner[scrub_lp] != 2 - j)
            hit = 1;
        end
        if (!hit)
          $fatal(
              1,
              "scrub of LPs %0d to %0d matches no job region",
              scrub_lp,
              scrub_lp + scrub_count - 1
          );
        for (int i = 0; i < scrub_count; i++) begin
          lp_token[scrub_lp+i] = 0;
          lp_owner[scrub_lp+i] = 0;
        end
        scrub_due = cycle + $urandom_range(5, 60);
      end
      if (scrub_due != 0 && cycle >= scrub_due) begin
        scrub_due = 0;
        scrub_done <= 1'b1;
      end
    end
  end

  assign dma_idle = (din_q.size() == 0) && (dout_q.size() == 0) && (fetch_q.size() == 0);

  // ==========================================================================
  // Completion monitor
  // ==========================================================================
  int cpl_total;
  int err_counts[int];

  always @(posedge clk) begin
    if (!rst && cpl_valid) begin
      int si;
      logic [63:0] w0;
      logic [63:0] w1;
      si = -1;
      foreach (scripts[i]) begin
        if (scripts[i].ring == cpl_ring && scripts[i].cpl_count == 0 && rd64(
                cq_addr(cpl_ring) + 16 * scripts[i].index
            ) != CPL_MARK) begin
          si = i;
        end
      end
      if (si < 0) $fatal(1, "completion on ring %0d matches no command", cpl_ring);
      scripts[si].cpl_count++;
      scripts[si].cpl_at = cycle;
      cpl_total++;
      w0 = rd64(cq_addr(cpl_ring) + 16 * scripts[si].index);
      w1 = rd64(cq_addr(cpl_ring) + 16 * scripts[si].index + 8);
      if (w0[`BXM_CPL_PHASE] != scripts[si].phase) $fatal(1, "command %0d phase wrong", si);
      if (w0[`BXM_CPL_STATUS] != scripts[si].want)
        $fatal(
            1, "command %0d status %0h, expected %0h", si, w0[`BXM_CPL_STATUS], scripts[si].want
        );
      if (w0[`BXM_CPL_TAG] != scripts[si].tag)
        $fatal(1, "command %0d tag %0h, expected %0h", si, w0[`BXM_CPL_TAG], scripts[si].tag);
      if (w0[`BXM_CPL_NOISE] != ((scripts[si].want == `BXM_ST_OK ||
                                  scripts[si].want == `BXM_ST_NOISE) ? scripts[si].noise : 16'd0))
        $fatal(1, "command %0d noise %0h", si, w0[`BXM_CPL_NOISE]);
      if (w1[63:32] < w1[31:0]) $fatal(1, "command %0d cycle counts out of order", si);
      if (scripts[si].detect_at != 0 && cycle - scripts[si].detect_at > ABORT_BOUND)
        $fatal(1, "command %0d took %0d cycles from detection", si, cycle - scripts[si].detect_at);
      if (err_count_valid != (scripts[si].want != 0)) $fatal(1, "error count pulse wrong");
      if (err_count_valid) begin
        if (err_count_code != scripts[si].want) $fatal(1, "error count code wrong");
        if (!err_counts.exists(err_count_code)) err_counts[err_count_code] = 0;
        err_counts[err_count_code]++;
      end
    end
  end

  // Overlap of two jobs, counted for the final report
  int both_active;
  int both_ingest;
  always @(posedge clk) begin
    if (!rst && job_active == 2'b11) both_active++;
    if (!rst && din_valid && din_ready && din_q.size() > 0 && din_q[$].job != din_uop[`BXM_DIN_JOB])
      both_ingest++;
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  int ring_fill[4];

  function automatic logic [AW-1:0] ring_addr(input int r);
    return 40'h10_0000_0000 + 40'(r) * 40'h1_0000;
  endfunction

  function automatic logic [AW-1:0] cq_addr(input int r);
    return 40'h20_0000_0000 + 40'(r) * 40'h1000;
  endfunction

  int next_obj = 0;

  function automatic logic [AW-1:0] new_obj();
    next_obj++;
    return 40'h40_0000_0000 + 40'(next_obj) * 40'h40_0000;
  endfunction

  // Writes one command into ring r and records its script
  function automatic int post(input int r, input logic [63:0] w[8], input script_t s);
    int idx;
    int si;
    logic [AW-1:0] a;
    idx = ring_fill[r] % 16;
    a   = ring_addr(r) + 64 * idx;
    for (int k = 0; k < 8; k++) mem[a+8*k] = w[k];
    s.ring = r;
    s.index = idx;
    s.phase = ((ring_fill[r] / 16) % 2) == 0;
    s.cpl_count = 0;
    s.hdr_done_at = 0;
    s.first_read_at = 0;
    s.detect_at = 0;
    s.drained_at = 0;
    s.cpl_at = 0;
    scripts.push_back(s);
    si = scripts.size() - 1;
    by_addr[s.a] = si;
    ring_fill[r]++;
    mem[cq_addr(r)+16*idx] = CPL_MARK;
    return si;
  endfunction

  function automatic script_t base_script(input logic [7:0] op, input int slot, input int limbs);
    script_t s;
    s.op = op;
    s.slot = 3'(slot);
    s.barrier = 0;
    s.tag = 16'h1000 + 16'(scripts.size());
    s.a = new_obj();
    s.b = (op == `BXM_OP_MODDROP || op == `BXM_OP_ROTATE) ? 40'd0 : new_obj();
    s.r = new_obj();
    s.limbs = limbs;
    s.logn = 2'(slot_logn[slot]);
    s.level = 8'(slot_limbs[slot] - limbs);
    s.noise = 16'h0A40 + 16'(scripts.size());
    s.hdr_status = 0;
    s.err_kind = ERR_NONE;
    s.err_after = 0;
    s.err_status = 0;
    s.want = 0;
    return s;
  endfunction

  function automatic void cmd_words(input script_t s, output logic [63:0] w[8]);
    w[0] = {32'd0, s.tag, 4'd0, s.barrier, s.slot, s.op};
    w[1] = {24'd0, s.a};
    w[2] = {24'd0, s.b};
    w[3] = 64'd0;
    w[4] = {24'd0, s.r};
    w[5] = 64'd0;
    w[6] = 64'd0;
    w[7] = 64'd0;
  endfunction

  function automatic int post_script(input int r, input script_t s);
    logic [63:0] w[8];
    cmd_words(s, w);
    return post(r, w, s);
  endfunction

  task automatic ring_doorbell(input int r);
    ring_tail[r*16+:16] = 16'(ring_fill[r] % 16);
  endtask

  task automatic wait_all(input int timeout);
    longint deadline;
    bit done;
    deadline = cycle + timeout;
    do begin
      @(posedge clk);
      done = 1;
      foreach (scripts[i]) if (scripts[i].cpl_count == 0 && scripts[i].want != 8'hFF) done = 0;
      if (job_active != 2'b00) done = 0;
    end while (!done && cycle < deadline);
    if (!done) $fatal(1, "commands still open at cycle %0d", cycle);
  endtask

  // Expected result tokens of a good job, from the program definition
  function automatic int unsigned expect_token(input script_t s, input int c, input int i);
    logic [AW-1:0] off;
    int unsigned ta;
    int unsigned tb;
    int unsigned tp;
    logic [95:0] u;
    int lp_bytes;
    lp_bytes = 8 << (12 + s.logn);
    off = 64 + (c * s.limbs + i) * lp_bytes;
    ta = body_token(s.a + off);
    tb = body_token(s.b + off);
    tp = body_token(s.b + 64);
    u = '0;
    u[`BXM_UOP_MI] = 5'(i);
    case (s.op)
      `BXM_OP_ADD, `BXM_OP_SUB: begin
        u[`BXM_UOP_OP] = (s.op == `BXM_OP_ADD) ? `BXM_MMUL_ADD : `BXM_MMUL_SUB;
        return unit_result(0, u, ta, tb);
      end
      `BXM_OP_PTADD: begin
        if (c == 1) return ta;
        u[`BXM_UOP_OP] = `BXM_MMUL_PTADD;
        return unit_result(0, u, ta, tp);
      end
      default: begin
        int unsigned lift;
        int unsigned fwd;
        int unsigned prod;
        u[`BXM_UOP_OP] = `BXM_NTT_FWD_LIFT;
        lift = unit_result(1, u, tp, 0);
        u[`BXM_UOP_OP] = `BXM_NTT_FWD;
        fwd = unit_result(1, u, ta, 0);
        u[`BXM_UOP_OP] = `BXM_MMUL_MUL;
        prod = unit_result(0, u, fwd, lift);
        u[`BXM_UOP_OP] = `BXM_NTT_INV;
        return unit_result(1, u, prod, 0);
      end
    endcase
  endfunction

  task automatic check_results();
    foreach (scripts[i]) begin
      script_t s;
      logic [63:0] h0, h1, h2, h3, h4;
      s = scripts[i];
      if (s.want == 8'hFF) continue;
      if (s.cpl_count != 1) $fatal(1, "command %0d completed %0d times", i, s.cpl_count);
      h0 = rd64(s.r);
      if (s.want != 0) begin
        if (hdr_writes.exists(s.r) && h0 != 0)
          $fatal(1, "failed command %0d left a result header", i);
        continue;
      end
      h1 = rd64(s.r + 8);
      h2 = rd64(s.r + 16);
      h3 = rd64(s.r + 24);
      h4 = rd64(s.r + 32);
      if (h0 != {8'd0, 8'(12 + s.logn), 8'(8'h30 + s.slot), `BXM_OBJ_CT, `BXM_MAGIC})
        $fatal(1, "command %0d header word 0 %h", i, h0);
      if (h1 != {48'd0, s.level, 4'd0, 4'(s.limbs)}) $fatal(1, "command %0d header word 1", i);
      if (h2 != {48'd0, s.noise}) $fatal(1, "command %0d header noise", i);
      if (h3[63:32] != 0 || h3[31:16] != 16'hC0C0 && h3[31:16] != 16'hC1C1)
        $fatal(1, "command %0d header CRC %h", i, h3);
      if (h4 != 64'(s.limbs * (16 << (12 + s.logn)))) $fatal(1, "command %0d body length", i);
      if (hdr_writes[s.r] != 2)
        $fatal(1, "command %0d header written %0d times", i, hdr_writes[s.r]);
      for (int c = 0; c < 2; c++) begin
        for (int k = 0; k < s.limbs; k++) begin
          logic [AW-1:0] a;
          a = s.r + 64 + (c * s.limbs + k) * (8 << (12 + s.logn));
          if (rd64(a) != {32'd0, expect_token(s, c, k)})
            $fatal(1, "command %0d op %0h poly %0d limb %0d result token wrong", i, s.op, c, k);
        end
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic reset_dut();
    rst = 1'b1;
    repeat (5) @(posedge clk);
    rst = 1'b0;
    @(posedge clk);
  endtask

  task automatic clear_scripts();
    scripts.delete();
    by_addr.delete();
    fetch_log_ring.delete();
    fetch_count.delete();
    hdr_writes.delete();
  endtask

  // Round-robin fetch over four full rings, every program once
  task automatic test_round_robin();
    logic [7:0] ops[4];
    int last;
    ops = '{`BXM_OP_ADD, `BXM_OP_SUB, `BXM_OP_PTADD, `BXM_OP_PTMUL};
    clear_scripts();
    for (int r = 0; r < 4; r++) begin
      for (int k = 0; k < 3; k++) begin
        void'(post_script(r, base_script(ops[(r+k)%4], (r + k) % 2 ? 1 : 0, 1 + (r + k) % (LMAX))));
      end
    end
    for (int r = 0; r < 4; r++) ring_doorbell(r);
    wait_all(200_000);
    check_results();
    last = fetch_log_ring[0];
    for (int i = 1; i < fetch_log_ring.size(); i++) begin
      if (fetch_log_ring[i] != (last + 1) % 4)
        $fatal(1, "fetch %0d from ring %0d after ring %0d", i, fetch_log_ring[i], last);
      last = fetch_log_ring[i];
    end
    foreach (fetch_count[a]) if (fetch_count[a] != 1) $fatal(1, "command %h fetched twice", a);
    if (fetch_log_ring.size() != 12)
      $fatal(1, "%0d fetches for 12 commands", fetch_log_ring.size());
    $display("round robin and programs: %0d commands", scripts.size());
  endtask

  // Every malformed form, the unloaded slot and a fetch bus error
  task automatic test_malformed();
    logic [63:0] w[8];
    script_t s;
    int si;
    clear_scripts();
    for (int form = 0; form < 13; form++) begin
      s = base_script(`BXM_OP_ADD, 0, 1);
      s.want = `BXM_ST_MALFORMED;
      cmd_words(s, w);
      case (form)
        0: w[0][7:0] = 8'h00;
        1: w[0][7:0] = 8'h08;
        2: w[0][12] = 1'b1;
        3: w[6] = 64'h1;
        4: w[3] = 64'h40;
        5: w[0][63:32] = 32'd3;
        6: w[1][5] = 1'b1;
        7: w[4][40] = 1'b1;
        8: w[2][63] = 1'b1;
        9: w[0][7:0] = `BXM_OP_CTMUL;
        10: begin
          w[0][7:0] = `BXM_OP_ROTATE;
          w[2] = 64'd0;
          w[3] = 64'h8000;
          w[0][63:32] = 32'd5;
        end
        11: begin
          w[0][7:0] = `BXM_OP_MODDROP;
          w[2] = 64'd0;
        end
        default: begin
          w[0][7:0] = `BXM_OP_ROTATE;
          w[3] = 64'h8000;
        end
      endcase
      void'(post(form % 4, w, s));
    end
    // unloaded slot outranks malformed
    s = base_script(`BXM_OP_ADD, 7, 1);
    s.want = `BXM_ST_SLOT;
    cmd_words(s, w);
    w[5] = 64'h1;
    void'(post(1, w, s));
    s = base_script(`BXM_OP_PTADD, 7, 1);
    s.want = `BXM_ST_SLOT;
    void'(post_script(2, s));
    // fetch bus error completes with tag 0
    s = base_script(`BXM_OP_ADD, 0, 1);
    s.want = `BXM_ST_BUS;
    s.tag = 16'd0;
    si = post_script(3, s);
    fetch_err_addr.push_back(ring_addr(3) + 64 * scripts[si].index);
    for (int r = 0; r < 4; r++) ring_doorbell(r);
    wait_all(50_000);
    check_results();
    fetch_err_addr.delete();
    $display("malformed forms: %0d commands", scripts.size());
  endtask

  // A blocked slot holds dispatch, a running job holds slot_busy
  task automatic test_slot_block();
    script_t s;
    int first;
    int second;
    clear_scripts();
    slot_block[1] = 1'b1;
    first = post_script(0, base_script(`BXM_OP_ADD, 1, 2));
    ring_doorbell(0);
    repeat (2000) begin
      @(posedge clk);
      if (chk_start_valid) $fatal(1, "job dispatched on a blocked slot");
      if (slot_busy[1]) $fatal(1, "waiting job counted as a slot user");
    end
    slot_block[1] = 1'b0;
    do @(posedge clk); while (!chk_start_valid);
    @(posedge clk);
    if (!slot_busy[1]) $fatal(1, "running job does not hold slot_busy");
    slot_block[1] = 1'b1;
    second = post_script(1, base_script(`BXM_OP_SUB, 1, 1));
    ring_doorbell(1);
    while (scripts[first].cpl_count == 0) @(posedge clk);
    repeat (1000) begin
      @(posedge clk);
      if (chk_start_valid) $fatal(1, "second job dispatched on a blocked slot");
    end
    repeat (20) @(posedge clk);
    if (slot_busy[1]) $fatal(1, "slot_busy held after the last job");
    slot_block[1] = 1'b0;
    wait_all(50_000);
    check_results();
    $display("slot blocking: %0d commands", scripts.size());
  endtask

  // Range hazards and the barrier flag between two jobs on different rings
  task automatic test_hazards();
    script_t s;
    int a;
    int b;
    int c;
    int d;
    clear_scripts();
    s   = base_script(`BXM_OP_ADD, 0, LMAX);
    a   = post_script(0, s);
    s   = base_script(`BXM_OP_PTADD, 0, 1);
    s.b = scripts[a].r;
    b   = post_script(0, s);
    ring_doorbell(0);
    wait_all(100_000);
    check_results();
    if (scripts[b].first_read_at <= scripts[a].hdr_done_at)
      $fatal(
          1,
          "dependent job read at %0d before the result header at %0d",
          scripts[b].first_read_at,
          scripts[a].hdr_done_at
      );
    s = base_script(`BXM_OP_PTMUL, 1, 2);
    c = post_script(2, s);
    s = base_script(`BXM_OP_ADD, 0, 1);
    s.barrier = 1;
    d = post_script(2, s);
    ring_doorbell(2);
    wait_all(100_000);
    check_results();
    if (scripts[d].first_read_at <= scripts[c].hdr_done_at)
      $fatal(1, "barrier job read before the older job finished");
    // the younger result overwrites an operand of the older job
    s   = base_script(`BXM_OP_SUB, 1, 2);
    c   = post_script(3, s);
    s   = base_script(`BXM_OP_ADD, 0, 1);
    s.r = scripts[c].b + 64;
    d   = post_script(3, s);
    ring_doorbell(3);
    wait_all(100_000);
    check_results();
    if (scripts[d].first_read_at <= scripts[c].hdr_done_at)
      $fatal(1, "job overwrote an operand of an older job");
    $display("hazards and barrier: %0d commands", scripts.size());
  endtask

  // Every abort source, with the younger job waiting on an aborted one (C3)
  // and two jobs sharing one host tag (C2)
  task automatic test_aborts();
    script_t s;
    int a;
    int b;
    clear_scripts();
    watchdog_limit = 3000;
    // header class
    s = base_script(`BXM_OP_ADD, 0, 2);
    s.hdr_status = `BXM_ST_PARAM;
    s.want = `BXM_ST_PARAM;
    void'(post_script(0, s));
    // body classes
    s = base_script(`BXM_OP_SUB, 0, 2);
    s.err_kind = ERR_CHK;
    s.err_after = 3;
    s.err_status = `BXM_ST_CRC;
    s.want = `BXM_ST_CRC;
    void'(post_script(1, s));
    s = base_script(`BXM_OP_PTMUL, 1, 2);
    s.err_kind = ERR_BUS;
    s.err_after = 2;
    s.want = `BXM_ST_BUS;
    void'(post_script(2, s));
    s = base_script(`BXM_OP_PTADD, 0, 3);
    s.err_kind = ERR_ECC;
    s.err_after = 4;
    s.want = `BXM_ST_ECC;
    void'(post_script(3, s));
    s = base_script(`BXM_OP_PTMUL, 0, 3);
    s.err_kind = ERR_WB_BUS;
    s.err_after = -1;
    s.want = `BXM_ST_BUS;
    void'(post_script(1, s));
    s = base_script(`BXM_OP_ADD, 0, 2);
    s.err_kind = ERR_HANG;
    s.err_after = 0;
    s.want = `BXM_ST_WATCHDOG;
    void'(post_script(0, s));
    for (int r = 0; r < 4; r++) ring_doorbell(r);
    wait_all(100_000);
    check_results();

    // C3: the older job aborts while the younger waits on its result range
    s = base_script(`BXM_OP_ADD, 0, 2);
    s.err_kind = ERR_CHK;
    s.err_after = 5;
    s.err_status = `BXM_ST_RANGE;
    s.want = `BXM_ST_RANGE;
    a = post_script(0, s);
    s = base_script(`BXM_OP_ADD, 0, 1);
    s.a = scripts[a].r;
    b = post_script(0, s);
    ring_doorbell(0);
    wait_all(100_000);
    check_results();
    if (scripts[a].drained_at == 0 || scripts[b].first_read_at <= scripts[a].drained_at)
      $fatal(
          1,
          "waiting job read at %0d before the aborted job drained at %0d",
          scripts[b].first_read_at,
          scripts[a].drained_at
      );

    // C2: two jobs with one host tag, the younger aborts
    s = base_script(`BXM_OP_ADD, 0, LMAX);
    s.tag = 16'h7777;
    a = post_script(2, s);
    s = base_script(`BXM_OP_PTADD, 1, 1);
    s.tag = 16'h7777;
    s.hdr_status = `BXM_ST_NOISE;
    s.want = `BXM_ST_NOISE;
    b = post_script(2, s);
    ring_doorbell(2);
    wait_all(100_000);
    check_results();
    watchdog_limit = 32'h0100_0000;
    $display("aborts: %0d commands", scripts.size());
  endtask

  // Random stream over all rings: programs, header and body errors, shared
  // ranges and barriers
  task automatic test_random();
    logic [7:0] ops[4];
    script_t s;
    int first;
    ops = '{`BXM_OP_ADD, `BXM_OP_SUB, `BXM_OP_PTADD, `BXM_OP_PTMUL};
    clear_scripts();
    watchdog_limit = 20_000;
    for (int batch = 0; batch < 4; batch++) begin
      first = scripts.size();
      for (int k = 0; k < 12; k++) begin
        int r;
        int pick;
        r = $urandom_range(0, 3);
        s = base_script(ops[$urandom_range(0, 3)], $urandom_range(0, 1), $urandom_range(1, LMAX));
        s.barrier = ($urandom_range(0, 7) == 0);
        pick = $urandom_range(0, 9);
        if (pick == 0 && scripts.size() > first) begin
          s.a = scripts[$urandom_range(first, scripts.size()-1)].r;
        end else if (pick == 1 && scripts.size() > first) begin
          s.r = scripts[$urandom_range(first, scripts.size()-1)].a;
        end
        if (by_addr.exists(s.a)) s.a = new_obj();
        foreach (scripts[i]) if (scripts[i].r == s.r) s.r = new_obj();
        case ($urandom_range(
            0, 9
        ))
          0: begin
            s.hdr_status = 8'($urandom_range(`BXM_ST_PARAM, `BXM_ST_NOISE));
            s.want = s.hdr_status;
          end
          1: begin
            s.err_kind = ERR_CHK;
            s.err_after = $urandom_range(1, 2 * s.limbs);
            s.err_status = 8'($urandom_range(`BXM_ST_CRC, `BXM_ST_RANGE));
            s.want = s.err_status;
          end
          2: begin
            s.err_kind = ($urandom_range(0, 1) == 0) ? ERR_BUS : ERR_ECC;
            s.err_after = $urandom_range(1, 2 * s.limbs);
            s.want = (s.err_kind == ERR_BUS) ? `BXM_ST_BUS : `BXM_ST_ECC;
          end
          3: begin
            s.slot = 3'd7;
            s.want = `BXM_ST_SLOT;
          end
          default: ;
        endcase
        void'(post_script(r, s));
      end
      for (int r = 0; r < 4; r++) ring_doorbell(r);
      wait_all(200_000);
      check_results();
      for (int i = first; i < scripts.size(); i++) begin
        for (int k = i + 1; k < scripts.size(); k++) begin
          bit shared;
          longint done_at;
          if (scripts[k].ring != scripts[i].ring || scripts[k].first_read_at == 0) continue;
          shared = (scripts[k].a == scripts[i].r) || (scripts[k].r == scripts[i].a) ||
              (scripts[k].r == scripts[i].b) || scripts[k].barrier;
          done_at = (scripts[i].want == `BXM_ST_OK) ? scripts[i].hdr_done_at : scripts[i].drained_at;
          if (shared && scripts[i].first_read_at != 0 && scripts[k].first_read_at <= done_at)
            $fatal(
                1,
                "command %0d read at %0d before command %0d was done at %0d",
                k,
                scripts[k].first_read_at,
                i,
                done_at
            );
        end
      end
    end
    watchdog_limit = 32'h0100_0000;
    $display("random stream: %0d commands", scripts.size());
  endtask

  // One ring across its wrap point, the phase bit flips on the second pass
  task automatic test_wrap();
    clear_scripts();
    for (int k = 0; k < 12; k++) void'(post_script(1, base_script(`BXM_OP_SUB, k % 2, 1)));
    ring_doorbell(1);
    wait_all(100_000);
    for (int k = 0; k < 12; k++) void'(post_script(1, base_script(`BXM_OP_PTADD, k % 2, 1)));
    ring_doorbell(1);
    wait_all(100_000);
    check_results();
    begin
      int ones;
      ones = 0;
      foreach (scripts[i]) ones += scripts[i].phase;
      if (ones == 0 || ones == scripts.size()) $fatal(1, "test did not cross the wrap point");
    end
    $display("ring wrap: %0d commands, ring 1 at %0d", scripts.size(), ring_fill[1]);
  endtask

  // Software reset under traffic
  task automatic test_soft_reset();
    int quiet_seen;
    int cpl_before;
    clear_scripts();
    for (int r = 0; r < 4; r++) begin
      void'(post_script(r, base_script(`BXM_OP_ADD, 0, LMAX)));
      void'(post_script(r, base_script(`BXM_OP_PTMUL, 1, 2)));
      ring_doorbell(r);
    end
    repeat (600) @(posedge clk);
    srst_req   = 1'b1;
    cpl_before = cpl_total;
    quiet_seen = 0;
    repeat (20_000) begin
      @(posedge clk);
      if (srst_quiet) begin
        quiet_seen++;
        if (!dma_idle) $fatal(1, "quiet while the DMA is busy");
        break;
      end
    end
    if (quiet_seen != 1) $fatal(1, "no srst_quiet");
    repeat (3) @(posedge clk);
    if (cpl_total != cpl_before) begin
      // completions of jobs that were already writing them are allowed
      $display("soft reset: %0d completions drained", cpl_total - cpl_before);
    end
    srst_req = 1'b0;
    foreach (scripts[i]) scripts[i].want = 8'hFF;
    for (int r = 0; r < 4; r++) ring_fill[r] = 0;
    ring_tail = '0;
    reset_dut();
    foreach (lp_owner[i]) lp_owner[i] = 0;
    if (ring_head != '0 || job_active != 2'b00) $fatal(1, "state left after the reset");
    $display("soft reset: quiet after %0d commands", cpl_total);
  endtask


  initial begin
    enable = 1'b1;
    srst_req = 1'b0;
    watchdog_limit = 32'h0100_0000;
    for (int r = 0; r < 4; r++) begin
      ring_base[r*AW+:AW] = ring_addr(r);
      ring_cq_base[r*AW+:AW] = cq_addr(r);
      ring_size_log2[r*4+:4] = 4'd4;
    end
    ring_tail   = '0;
    slot_block  = 8'h00;
    slot_loaded = 8'h7F;
    for (int s = 0; s < 8; s++) begin
      slot_logn[s]  = (LOGN_MAX == 14) ? (s % 2 ? 2 : 0) : (s % 2 ? 1 : 0);
      slot_limbs[s] = LMAX;
    end
    foreach (lp_token[i]) lp_token[i] = 0;
    foreach (lp_owner[i]) lp_owner[i] = 0;
    for (int r = 0; r < 4; r++) ring_fill[r] = 0;
    cpl_total = 0;
    reset_dut();

    test_round_robin();
    test_malformed();
    test_slot_block();
    test_hazards();
    test_aborts();
    test_wrap();
    test_random();
    test_soft_reset();

    // A command waiting at reset release is fetched from ring entry zero
    clear_scripts();
    rst = 1'b1;
    void'(post_script(0, base_script(`BXM_OP_ADD, 0, 1)));
    ring_doorbell(0);
    reset_dut();
    wait_all(20_000);
    check_results();

    $display("cycles with two jobs in flight: %0d, ingest switches between jobs: %0d", both_active,
             both_ingest);
    if (both_active == 0 || both_ingest == 0) $fatal(1, "two jobs never overlapped");
    $display("TEST PASSED");
    $finish;
  end

endmodule
