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
  localparam int WATCHDOG_CYCLES = 3_000_000;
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
  wire dctl_valid;
  logic dctl_ready;
  wire [`BXM_DOUT_W-1:0] dctl_uop;
  wire [511:0] dctl_data;
  logic dctl_done;
  logic dctl_err;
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
  wire ntt_uop_ready;
  wire [`BXM_UOP_W-1:0] ntt_uop;
  wire ntt_uop_done;
  wire ntt_kill_ack;
  wire mmul_uop_valid;
  wire mmul_uop_ready;
  wire [`BXM_UOP_W-1:0] mmul_uop;
  wire mmul_uop_done;
  wire mmul_kill_ack;
  wire bconv_uop_valid;
  wire bconv_uop_ready;
  wire [`BXM_UOP_W-1:0] bconv_uop;
  wire bconv_uop_done;
  wire bconv_kill_ack;
  wire sksc_uop_valid;
  wire sksc_uop_ready;
  wire [`BXM_UOP_W-1:0] sksc_uop;
  wire sksc_uop_done;
  wire sksc_kill_ack;
  wire ksw_uop_valid;
  wire ksw_uop_ready;
  wire [`BXM_UOP_W-1:0] ksw_uop;
  wire ksw_uop_done;
  wire ksw_kill_ack;
  wire auto_uop_valid;
  wire auto_uop_ready;
  wire [`BXM_UOP_W-1:0] auto_uop;
  wire auto_uop_done;
  wire auto_kill_ack;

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
      .dctl_valid      (dctl_valid),
      .dctl_ready      (dctl_ready),
      .dctl_uop        (dctl_uop),
      .dctl_data       (dctl_data),
      .dctl_done       (dctl_done),
      .dctl_err        (dctl_err),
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
      .mmul_kill_ack   (mmul_kill_ack),
      .bconv_uop_valid (bconv_uop_valid),
      .bconv_uop_ready (bconv_uop_ready),
      .bconv_uop       (bconv_uop),
      .bconv_uop_done  (bconv_uop_done),
      .bconv_kill_ack  (bconv_kill_ack),
      .sksc_uop_valid  (sksc_uop_valid),
      .sksc_uop_ready  (sksc_uop_ready),
      .sksc_uop        (sksc_uop),
      .sksc_uop_done   (sksc_uop_done),
      .sksc_kill_ack   (sksc_kill_ack),
      .ksw_uop_valid   (ksw_uop_valid),
      .ksw_uop_ready   (ksw_uop_ready),
      .ksw_uop         (ksw_uop),
      .ksw_uop_done    (ksw_uop_done),
      .ksw_kill_ack    (ksw_kill_ack),
      .auto_uop_valid  (auto_uop_valid),
      .auto_uop_ready  (auto_uop_ready),
      .auto_uop        (auto_uop),
      .auto_uop_done   (auto_uop_done),
      .auto_kill_ack   (auto_kill_ack)
  );

  // Compute units in one array: mmul, ntt, bconv, sksc, ksw, auto
  localparam int NU = 6;
  localparam int U_MMUL = 0, U_NTT = 1, U_BCONV = 2, U_SKSC = 3, U_KSW = 4, U_AUTO = 5;
  wire [NU-1:0] u_valid = {
    auto_uop_valid, ksw_uop_valid, sksc_uop_valid, bconv_uop_valid, ntt_uop_valid, mmul_uop_valid
  };
  logic [NU-1:0] u_ready;
  logic [NU-1:0] u_done;
  logic [NU-1:0] u_ack;
  wire [`BXM_UOP_W-1:0] u_uop[NU];
  assign u_uop[U_MMUL] = mmul_uop;
  assign u_uop[U_NTT] = ntt_uop;
  assign u_uop[U_BCONV] = bconv_uop;
  assign u_uop[U_SKSC] = sksc_uop;
  assign u_uop[U_KSW] = ksw_uop;
  assign u_uop[U_AUTO] = auto_uop;
  assign {auto_uop_ready, ksw_uop_ready, sksc_uop_ready, bconv_uop_ready, ntt_uop_ready,
          mmul_uop_ready} = u_ready;
  assign {auto_uop_done, ksw_uop_done, sksc_uop_done, bconv_uop_done, ntt_uop_done,
          mmul_uop_done} = u_done;
  assign {auto_kill_ack, ksw_kill_ack, sksc_kill_ack, bconv_kill_ack, ntt_kill_ack,
          mmul_kill_ack} = u_ack;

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
    logic [AW-1:0] a,             b, r, k;
    logic [14:0]   galois;
    int            limbs;
    logic [1:0]    logn;
    logic [7:0]    level;
    logic [15:0]   noise;
    logic [7:0]    hdr_status;
    int            err_kind;                // ERR_NONE and the other codes below
    int            err_after;               // body reads done before the error
    logic [7:0]    err_status;
    logic [7:0]    want;
    int            ring;
    int            index;
    logic          phase;
    longint        hdr_done_at;             // cycle of the result header response
    longint        first_read_at;
    longint        first_body_at;
    longint        first_key_at;            // first key stream taken by bxm_ksw
    longint        detect_at;
    longint        drained_at;              // every kill_ack of its abort collected
    longint        cpl_at;
    int            cpl_count;
    bit            at_fetch;                // verdict due at the fetch, bound from its R beat
  } script_t;

  script_t scripts[$];
  int by_addr[logic [AW-1:0]];
  int by_slot_index[int];  // ring * 65536 + index

  localparam ERR_NONE = 0, ERR_CHK = 1, ERR_BUS = 2, ERR_ECC = 3, ERR_HANG = 4, ERR_WB_BUS = 5;
  localparam ERR_KEY = 6;  // ECC error once err_after key streams have started
  localparam ERR_HDR_BUS = 7, ERR_CPL_BUS = 8;  // on the result header or completion write

  int slot_logn[8];
  int slot_limbs[8];
  int slot_nb[8];  // |B|, so Bsk holds slot_nb + 1 limbs

  // ==========================================================================
  // Token model of the scratchpad, one token per physical LP
  // ==========================================================================
  // Indexed by the LP's first bank row, so LPs of jobs at different N never alias
  int unsigned lp_token[`BXM_SPAD_DEPTH];

  function automatic int rows_per_lp(input int logn);
    return (4096 << logn) / LANES;
  endfunction

  function automatic int row_of(input int lp, input int logn);
    return lp * rows_per_lp(logn);
  endfunction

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
  bit fetch_quick;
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
      f_req_ready <= fetch_quick || ($urandom_range(0, 3) != 0);
      if (f_req_valid && f_req_ready) begin
        fetch_q.push_back('{addr: f_req_addr, due: cycle + (fetch_quick ? 1 : $urandom_range(5, 40))});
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
          int key;
          key = ring_of(fetch_q[0].addr) * 65536 + int'((fetch_q[0].addr & 40'hFFFF) >> 6);
          if (by_slot_index.exists(key) && scripts[by_slot_index[key]].at_fetch &&
              scripts[by_slot_index[key]].cpl_count == 0)
            scripts[by_slot_index[key]].detect_at = cycle + 1;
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
        c_rsp_data <= {
          32'd0, 8'(slot_nb[s]), 8'(slot_limbs[s]), 8'(slot_logn[s] + 12), 8'(8'h30 + s)
        };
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
      `BXM_OP_ADD, `BXM_OP_SUB, `BXM_OP_CTMUL: return 4 * s.limbs;
      `BXM_OP_MODDROP, `BXM_OP_ROTATE: return 2 * s.limbs;
      default: return 2 * s.limbs + 1;
    endcase
  endfunction

  function automatic int header_count(input script_t s);
    case (s.op)
      `BXM_OP_MODDROP: return 1;
      `BXM_OP_CTMUL: return 3;
      default: return 2;
    endcase
  endfunction

  // Peak LP counts: a multiply holds four polynomials of l + |Bsk| LPs, then
  // e0, e1, e2 and the key switch area of two digit sets and l + 1 pairs
  function automatic int peak_lps(input script_t s);
    int l, n, nbsk, sw;
    l = s.limbs;
    nbsk = slot_nb[s.slot] + 1;
    n = l + nbsk;
    case (s.op)
      `BXM_OP_ADD, `BXM_OP_SUB: return 4 * l;
      `BXM_OP_PTADD: return 2 * l + 1;
      `BXM_OP_MODDROP: return 2 * l;
      `BXM_OP_ROTATE: return 6 * l + 2;
      `BXM_OP_CTMUL: begin
        sw = 3 * n + 3 * l + 2 + nbsk % 2;
        return sw > 4 * n ? sw : 4 * n;
      end
      default: return 3 * l + 1;
    endcase
  endfunction

  function automatic int result_limbs(input script_t s);
    return s.op == `BXM_OP_MODDROP ? s.limbs - 1 : s.limbs;
  endfunction

  // Result range against the key range, both from the header's l and N
  function automatic bit key_overlap(input script_t s);
    longint n, key_end, res_end;
    if (s.op != `BXM_OP_ROTATE && s.op != `BXM_OP_CTMUL) return 0;
    n = longint'(4096) << s.logn;
    key_end = longint'(s.k) + 64 + (s.limbs + 1) * s.limbs * 2 * n * 8;
    res_end = longint'(s.r) + 64 + 2 * result_limbs(s) * n * 8;
    return longint'(s.k) < res_end && longint'(s.r) < key_end;
  endfunction

  function automatic int lp_capacity(input script_t s);
    return `BXM_SPAD_DEPTH * LANES / (4096 << s.logn);
  endfunction

  function automatic int region_base(input int j, input script_t s);
    return j == 0 ? 0 : lp_capacity(s) - peak_lps(s);
  endfunction

  // Every LP written by a job lies in its own region and in no other job's
  bit region_live[2];

  function automatic void check_lp(input int j, input int lp);
    script_t s;
    script_t o;
    int first, last;
    s = scripts[job_script[j]];
    if (lp < region_base(j, s) || lp >= region_base(j, s) + peak_lps(s))
      $fatal(1, "job %0d wrote LP %0d outside its region", j, lp);
    region_live[j] = 1;
    if (region_live[1-j] && job_script[1-j] >= 0) begin
      o = scripts[job_script[1-j]];
      first = row_of(region_base(1 - j, o), o.logn);
      last = row_of(region_base(1 - j, o) + peak_lps(o), o.logn);
      if (row_of(lp, s.logn) < last && row_of(lp + 1, s.logn) > first)
        $fatal(1, "job %0d wrote LP %0d inside the region of the other job", j, lp);
    end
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
  dq_t dctl_q[$];
  // Completion addresses in write-response order, for the completion monitor
  logic [AW-1:0] cpl_done_q[$];
  // Cycles per body LP write when nonzero, served one after another
  int body_cycles;
  int rejected_writes;
  bit dctl_hold;
  bit dctl_slow;
  bit flood_on;
  wire flood_hold = flood_on && ((cycle % 160) < 120);
  longint body_last_due;
  int ctl_past_body;
  bit ctl_waiting;
  longint ctl_offer_at;
  // Write errors are reported up to two cycles after their response
  longint werr_due;
  bit werr_job;
  int werr_script;

  task automatic late_write_error(input bit j, input int si);
    if (scripts[si].detect_at != 0 || werr_due != 0) return;
    werr_due    = cycle + $urandom_range(1, 2);
    werr_job    = j;
    werr_script = si;
  endtask
  longint dma_kill_due;
  bit kill_pending[2];
  int hdr_writes[logic [AW-1:0]];

  // ==========================================================================
  // Datapath unit responders
  // ==========================================================================
  // Each unit reads and writes the LPs that its own fields name, as the unit
  // would. A result token hashes the operation, its modulus and every source
  // token in the unit's order.
  typedef struct {
    logic [95:0] uop;
    int src_lp[$];
    int unsigned src_tok[$];
    int dst_lp[$];
    longint due;
  } uq_t;
  uq_t unit_q[NU][$];
  longint unit_kill_due[NU];
  bit hang_job[2];
  longint ecc_due[2];
  longint bus_due[2];

  // Last writer of each LP, unit and operation and modulus
  int lp_writer[`BXM_SPAD_DEPTH];

  // Key rows streamed and not yet consumed, per job
  typedef struct {
    int target;
    int unsigned token;
    int index;
  } key_t;
  key_t key_q[2][$];
  int key_issued[2];
  int key_streams;
  int key_taken[2];

  function automatic int unsigned key_token(input logic [AW-1:0] key, input int target);
    return mix(key[31:0], 32'(target), 32'h4B45);
  endfunction

  function automatic int unsigned op_token(input int unit, input int op, input int mi,
                                           input int sub, input int unsigned toks[$]);
    int unsigned h;
    h = mix(32'(unit * 4096 + op * 64 + mi), 32'(sub), 32'h5A);
    foreach (toks[k]) h = mix(h, toks[k], 32'(k));
    return h;
  endfunction

  function automatic int writer_code(input int unit, input int op, input int mi);
    return unit * 4096 + op * 64 + mi + 1;
  endfunction

  // Modulus of key-switch target limb t, P first
  function automatic int target_mi(input int t);
    return t == 0 ? 8 : t - 1;
  endfunction

  // LPs read and written by a micro-op, from the unit's own field use
  function automatic void op_lps(input int unit, input logic [95:0] u, output int srcs[$],
                                 output int dsts[$]);
    int s0, s1, d, cnt, l, nbsk;
    script_t sc;
    sc = scripts[job_script[u[`BXM_UOP_JOB]]];
    s0 = u[`BXM_UOP_SRC0];
    s1 = u[`BXM_UOP_SRC1];
    d = u[`BXM_UOP_DST];
    cnt = u[`BXM_UOP_COUNT];
    l = u[`BXM_UOP_LIMBS];
    nbsk = slot_nb[sc.slot] + 1;
    srcs = {};
    dsts = {};
    case (unit)
      U_MMUL: begin
        case (u[`BXM_UOP_OP])
          `BXM_MMUL_COPY: begin
            srcs = {s0};
            dsts = {d};
          end
          `BXM_MMUL_TENSOR: begin
            srcs = {s0, s0 + cnt, s1, s1 + cnt};
            dsts = {d, d + cnt, d + 2 * cnt};
          end
          `BXM_MMUL_KEYMAC: begin
            for (int k = 0; k < cnt; k++) srcs.push_back(s0 + k);
            dsts = {d, d + 1};
          end
          default: begin
            srcs = {s0, s1};
            dsts = {d};
          end
        endcase
      end
      U_BCONV: begin
        for (int k = 0; k < l; k++) srcs.push_back(s0 + k);
        for (int k = 0; k < nbsk; k++) dsts.push_back(d + k);
      end
      U_SKSC: begin
        for (int k = 0; k < l; k++) srcs.push_back(s0 + k);
        for (int k = 0; k < nbsk; k++) srcs.push_back(s1 + k);
        for (int k = 0; k < l; k++) dsts.push_back(d + k);
      end
      U_KSW: begin
        case (u[`BXM_UOP_OP])
          `BXM_KSW_KSTREAM: ;
          `BXM_KSW_MODDROP: begin
            srcs = {s0, s1};
            dsts = {d};
          end
          `BXM_KSW_MODDOWN: begin
            srcs = {s0, int'(u[`BXM_UOP_AUX] & 32'h1FF)};
            dsts = {d};
          end
          default: begin
            srcs = {s0, int'(u[`BXM_UOP_AUX] & 32'h1FF), s1};
            dsts = {d};
          end
        endcase
      end
      default: begin
        srcs = {s0};
        dsts = {d};
      end
    endcase
  endfunction

  task automatic accept_unit(input int unit, input logic [95:0] u);
    uq_t e;
    bit j;
    script_t sc;
    j = u[`BXM_UOP_JOB];
    e.uop = u;
    e.due = hang_job[j] ? 64'h7FFF_FFFF_FFFF : cycle + $urandom_range(8, 60);
    if (kill_valid && kill_job == j) $fatal(1, "micro-op issued in the kill cycle of job %0d", j);
    if (job_killed[j]) $fatal(1, "micro-op issued for killed job %0d", j);
    for (int k = 0; k < NU; k++)
      foreach (unit_q[k][i])
        if (unit_q[k][i].uop[`BXM_UOP_JOB] != j) $fatal(1, "units hold two jobs at once");
    if (unit == U_KSW && u[`BXM_UOP_OP] == `BXM_KSW_KSTREAM && scripts[job_script[j]].first_key_at == 0)
      scripts[job_script[j]].first_key_at = cycle;
    sc = scripts[job_script[j]];
    if (u[`BXM_UOP_LIMBS] != sc.limbs || u[`BXM_UOP_LOGN] != sc.logn || u[`BXM_UOP_SLOT] != sc.slot)
      $fatal(1, "unit %0d micro-op carries the wrong limbs, N or slot", unit);
    op_lps(unit, u, e.src_lp, e.dst_lp);
    foreach (e.src_lp[k]) e.src_tok.push_back(lp_token[row_of(e.src_lp[k], sc.logn)]);
    if (unit == U_KSW && u[`BXM_UOP_OP] == `BXM_KSW_KSTREAM) begin
      logic [AW-1:0] key;
      int t;
      key = {u[`BXM_UOP_FLAGS] & 5'h3, u[`BXM_UOP_AUX], 6'd0};
      t   = u[`BXM_UOP_IDX];
      if (key != sc.k) $fatal(1, "key stream from %h, key at %h", key, sc.k);
      // Key rows are requested only once every digit of the target limb is in
      for (int d = 0; d < sc.limbs; d++)
      if (lp_writer[row_of(
              u[`BXM_UOP_SRC0]+d, sc.logn
          )] != writer_code(
              U_NTT, `BXM_NTT_FWD_RED, target_mi(t)
          ))
        $fatal(1, "key rows of target %0d requested before digit %0d", t, d);
      if (t != key_issued[j]) $fatal(1, "key stream of target %0d out of order", t);
      key_issued[j]++;
      key_streams++;
      if (sc.err_kind == ERR_KEY && key_issued[j] == sc.err_after) begin
        job_err_due[j]  = cycle + $urandom_range(1, 40);
        job_err_kind[j] = ERR_ECC;
      end
      key_q[j].push_back('{target: t, token: key_token(key, t), index: 0});
    end
    if (unit == U_KSW && u[`BXM_UOP_OP] != `BXM_KSW_KSTREAM && u[`BXM_UOP_IDX] != u[`BXM_UOP_MI])
      $fatal(1, "mod-down limb index and modulus differ");
    unit_q[unit].push_back(e);
  endtask

  // A micro-op finishes once its inputs are there: key rows for a key MAC, and
  // for a key stream, its rows taken by the key MAC
  function automatic bit unit_ready(input int unit);
    logic [95:0] u;
    bit j;
    u = unit_q[unit][0].uop;
    j = u[`BXM_UOP_JOB];
    if (unit == U_MMUL && u[`BXM_UOP_OP] == `BXM_MMUL_KEYMAC) return key_q[j].size() > 0;
    if (unit == U_KSW && u[`BXM_UOP_OP] == `BXM_KSW_KSTREAM) return key_taken[j] > u[`BXM_UOP_IDX];
    return 1;
  endfunction

  task automatic finish_unit(input int unit);
    uq_t e;
    int unsigned toks[$];
    int op, mi, logn;
    bit j;
    e = unit_q[unit].pop_front();
    j = e.uop[`BXM_UOP_JOB];
    logn = scripts[job_script[j]].logn;
    op = e.uop[`BXM_UOP_OP];
    mi = e.uop[`BXM_UOP_MI];
    foreach (e.src_lp[k])
      if (lp_token[row_of(e.src_lp[k], logn)] != e.src_tok[k])
        $fatal(1, "unit %0d op %0d source LP %0d changed while in use", unit, op, e.src_lp[k]);
    toks = e.src_tok;
    case (unit)
      U_MMUL:
      if (op == `BXM_MMUL_KEYMAC) begin
        key_t kr;
        kr = key_q[j].pop_front();
        key_taken[j]++;
        if (kr.target != e.uop[`BXM_UOP_IDX] || target_mi(kr.target) != mi)
          $fatal(
              1, "key MAC of target %0d took the rows of target %0d", e.uop[`BXM_UOP_IDX], kr.target
          );
        toks.push_back(kr.token);
      end
      U_BCONV, U_SKSC: mi = 0;
      U_AUTO: toks.push_back(32'(e.uop[`BXM_UOP_AUX] & 32'h7FFF));
      default: ;
    endcase
    foreach (e.dst_lp[k]) begin
      check_lp(j, e.dst_lp[k]);
      lp_token[row_of(e.dst_lp[k], logn)]  = op_token(unit, op, mi, k, toks);
      lp_writer[row_of(e.dst_lp[k], logn)] = writer_code(unit, op, mi);
    end
  endtask

  always @(posedge clk) begin
    if (rst) begin
      din_ready <= 1'b0;
      dout_ready <= 1'b0;
      din_done <= 1'b0;
      dout_done <= 1'b0;
      dctl_ready <= 1'b0;
      dctl_done <= 1'b0;
      dctl_err <= 1'b0;
      dma_kill_ack <= 1'b0;
      dma_err_valid <= 1'b0;
      u_ready <= '0;
      u_done <= '0;
      u_ack <= '0;
      ecc_err_valid <= 1'b0;
      chk_hdr_valid <= 1'b0;
      chk_err_valid <= 1'b0;
      chk_pass_valid <= 1'b0;
      scrub_ready <= 1'b0;
      scrub_done <= 1'b0;
      din_q.delete();
      dout_q.delete();
      dctl_q.delete();
      cpl_done_q.delete();
      body_last_due = 0;
      ctl_waiting = 0;
      werr_due = 0;
      for (int k = 0; k < NU; k++) begin
        unit_q[k].delete();
        unit_kill_due[k] = 0;
      end
      dma_kill_due = 0;
      kill_pending = '{0, 0};
      for (int j = 0; j < 2; j++) begin
        key_q[j].delete();
        key_issued[j] = 0;
        key_taken[j] = 0;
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
      din_ready  <= ($urandom_range(0, 3) != 0);
      dout_ready <= ($urandom_range(0, 3) != 0);
      dctl_ready <= (dctl_slow ? ($urandom_range(0, 7) == 0) : ($urandom_range(0, 3) != 0)) && !dctl_hold && !flood_hold;
      for (int k = 0; k < NU; k++) u_ready[k] <= ($urandom_range(0, 2) != 0);
      din_done <= 1'b0;
      dout_done <= 1'b0;
      dctl_done <= 1'b0;
      dctl_err <= 1'b0;
      u_done <= '0;
      dma_kill_ack <= 1'b0;
      u_ack <= '0;
      dma_err_valid <= 1'b0;
      ecc_err_valid <= 1'b0;
      chk_hdr_valid <= 1'b0;
      chk_err_valid <= 1'b0;
      chk_pass_valid <= 1'b0;

      if (werr_due != 0 && cycle >= werr_due) begin
        dma_err_valid <= 1'b1;
        dma_err_job   <= werr_job;
        scripts[werr_script].detect_at = cycle;
        werr_due = 0;
      end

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
        keep   = {};
        foreach (dctl_q[i])
        if (dctl_q[i].job != kill_job || dctl_q[i].uop[`BXM_DOUT_FREE]) keep.push_back(dctl_q[i]);
        dctl_q = keep;
        for (int k = 0; k < NU; k++) begin
          ukeep = {};
          foreach (unit_q[k][i])
          if (unit_q[k][i].uop[`BXM_UOP_JOB] != kill_job) ukeep.push_back(unit_q[k][i]);
          unit_q[k] = ukeep;
          unit_kill_due[k] = cycle + $urandom_range(2, 100);
        end
        key_q[kill_job].delete();
        if (kill_pending[!kill_job]) $fatal(1, "second kill before the first was acknowledged");
        kill_pending[kill_job] = 1;
        dma_kill_due = cycle + $urandom_range(20, 700);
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
      for (int k = 0; k < NU; k++) begin
        if (unit_kill_due[k] != 0 && cycle >= unit_kill_due[k]) begin
          u_ack[k] <= 1'b1;
          unit_kill_due[k] = 0;
        end
      end
      if (dma_kill_due == 0 && unit_kill_due.sum() == 0) begin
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
        key_q[chk_start_job].delete();
        key_issued[chk_start_job] = 0;
        key_taken[chk_start_job]  = 0;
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
        if (din_uop[`BXM_DIN_KIND] == `BXM_DIN_BODYLP && scripts[job_script[e.job]].first_body_at == 0)
          scripts[job_script[e.job]].first_body_at = cycle;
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
            job_hdr_need[j] = header_count(scripts[job_script[j]]);
          end else if (e.uop[`BXM_DIN_BODY] == `BXM_BODY_KEY) begin
            if (e.uop[`BXM_DIN_ADDR] != scripts[job_script[j]].k)
              $fatal(1, "key header read at %h", e.uop[`BXM_DIN_ADDR]);
          end
          job_hdr_seen[j]++;
          if (job_script[j] >= 0 && job_hdr_seen[j] == job_hdr_need[j])
            job_hdr_due[j] = cycle + $urandom_range(3, 30);
        end else begin
          script_t s;
          s = scripts[job_script[j]];
          check_lp(j, e.uop[`BXM_DIN_LP]);
          lp_token[row_of(e.uop[`BXM_DIN_LP], s.logn)]  = body_token(e.uop[`BXM_DIN_ADDR]);
          lp_writer[row_of(e.uop[`BXM_DIN_LP], s.logn)] = 0;
          job_body_seen[j]++;
          if (s.err_kind != ERR_NONE && s.err_kind != ERR_KEY && job_body_seen[j] == s.err_after) begin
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
          if (s.hdr_status != 0 || peak_lps(s) > lp_capacity(s) || key_overlap(s))
            scripts[job_script[j]].detect_at = cycle;
          if (s.err_kind == ERR_HANG) hang_job[j] = 1;
          if (s.err_kind != ERR_NONE && s.err_kind != ERR_HANG && s.err_kind != ERR_KEY && s.err_after == 0) begin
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
      for (int k = 0; k < NU; k++) if (u_valid[k] && u_ready[k]) accept_unit(k, u_uop[k]);
      for (int k = 0; k < NU; k++) begin
        if (unit_q[k].size() > 0 && unit_q[k][0].due <= cycle && unit_ready(k)) begin
          finish_unit(k);
          u_done[k] <= 1'b1;
        end
      end

      // DMA-out, result bodies only
      if (dout_valid && dout_ready) begin
        dq_t e;
        e.uop   = dout_uop;
        e.job   = dout_uop[`BXM_DOUT_JOB];
        e.token = lp_token[row_of(dout_uop[`BXM_DOUT_LP], dout_uop[`BXM_DOUT_LOGN])];
        if (body_cycles != 0) begin
          e.due = (body_last_due > cycle ? body_last_due : cycle) + body_cycles;
          body_last_due = e.due;
        end else begin
          e.due = cycle + $urandom_range(4, 60);
        end
        if (dout_uop[`BXM_DOUT_KIND] != `BXM_DOUT_BODYLP)
          $fatal(1, "header or completion of job %0d on the body queue", e.job);
        if (job_killed[e.job]) $fatal(1, "DMA-out micro-op for killed job %0d", e.job);
        if (!job_passed[e.job])
          $fatal(1, "result write of job %0d before the checks passed", e.job);
        dout_q.push_back(e);
      end
      if (dout_q.size() > 0 && dout_q[0].due <= cycle) begin
        dq_t e;
        int si;
        logic [AW-1:0] a;
        int lp;
        e  = dout_q.pop_front();
        si = job_script[e.job];
        dout_done <= 1'b1;
        if (scripts[si].err_kind == ERR_WB_BUS) late_write_error(e.job, si);
        a  = e.uop[`BXM_DOUT_ADDR];
        lp = e.uop[`BXM_DOUT_LP];
        if (lp_token[row_of(lp, e.uop[`BXM_DOUT_LOGN])] != e.token)
          $fatal(1, "result LP %0d changed during write-back", lp);
        mem[a] = {32'd0, e.token};
      end

      // Control writes: headers and completions
      if (dctl_valid && !ctl_waiting) ctl_offer_at = cycle;
      ctl_waiting = dctl_valid && !dctl_ready;
      if (dctl_valid) begin
        bit other;
        other = 0;
        foreach (dout_q[i]) if (dout_q[i].job != dctl_uop[`BXM_DOUT_JOB]) other = 1;
        if (other) ctl_past_body++;
      end
      if (dctl_valid && dctl_ready) begin
        dq_t e;
        int  si;
        e.uop  = dctl_uop;
        e.data = dctl_data;
        e.job  = dctl_uop[`BXM_DOUT_JOB];
        e.due  = cycle + (dctl_slow ? $urandom_range(20, 120) : $urandom_range(4, 60));
        si     = dctl_uop[`BXM_DOUT_FREE] ? -1 : job_script[e.job];
        if (dctl_uop[`BXM_DOUT_FREE]) begin
          if (dctl_uop[`BXM_DOUT_KIND] != `BXM_DOUT_CPL || dctl_uop[`BXM_DOUT_JOB])
            $fatal(1, "write without a job that is not a completion");
          if (dctl_data[95:64] != 0 || dctl_data[`BXM_CPL_NOISE] != 0)
            $fatal(1, "rejected completion with T_DETECT or noise set");
          rejected_writes++;
        end
        if (dctl_uop[`BXM_DOUT_KIND] == `BXM_DOUT_BODYLP)
          $fatal(1, "body write of job %0d on the control queue", e.job);
        if (job_killed[e.job] && dctl_uop[`BXM_DOUT_KIND] != `BXM_DOUT_CPL)
          $fatal(1, "header write for killed job %0d", e.job);
        if (!dctl_uop[`BXM_DOUT_FREE] && job_killed[e.job] && kill_pending[e.job])
          $fatal(1, "completion of job %0d before every kill_ack", e.job);
        if (dctl_uop[`BXM_DOUT_KIND] == `BXM_DOUT_HEADER) begin
          if (!job_passed[e.job])
            $fatal(1, "header write of job %0d before the checks passed", e.job);
          if (dctl_data != 0)
            foreach (dout_q[i])
            if (dout_q[i].job == e.job)
              $fatal(1, "result header of job %0d before its body responses", e.job);
        end
        if (dctl_uop[`BXM_DOUT_KIND] == `BXM_DOUT_CPL && si >= 0) begin
          longint t_detect, t_done, waited;
          t_detect = dctl_data[95:64];
          t_done   = dctl_data[127:96];
          if (dctl_data[`BXM_CPL_STATUS] == `BXM_ST_OK && scripts[si].hdr_done_at == 0)
            $fatal(1, "completion of job %0d before its result header response", e.job);
          // T_DONE is taken when the completion is first offered
          waited = ctl_offer_at - scripts[si].detect_at;
          if (scripts[si].detect_at != 0 && scripts[si].cpl_at == 0 &&
              (t_done - t_detect > waited + 1 || t_done - t_detect + 3 < waited))
            $fatal(
                1,
                "command %0d T_DONE - T_DETECT is %0d, offered %0d cycles after detection",
                si,
                t_done - t_detect,
                waited
            );
        end
        dctl_q.push_back(e);
      end
      if (dctl_q.size() > 0 && dctl_q[0].due <= cycle) begin
        dq_t e;
        int si;
        logic [AW-1:0] a;
        e  = dctl_q.pop_front();
        si = e.uop[`BXM_DOUT_FREE] ? -1 : job_script[e.job];
        dctl_done <= 1'b1;
        a = e.uop[`BXM_DOUT_ADDR];
        if (e.uop[`BXM_DOUT_KIND] == `BXM_DOUT_HEADER) begin
          for (int w = 0; w < 8; w++) mem[a+8*w] = e.data[w*64+:64];
          if (!hdr_writes.exists(a)) hdr_writes[a] = 0;
          hdr_writes[a]++;
          if (e.data != 0) scripts[si].hdr_done_at = cycle;
          if (e.data != 0 && scripts[si].err_kind == ERR_HDR_BUS) late_write_error(e.job, si);
        end else begin
          mem[a]   = e.data[63:0];
          mem[a+8] = e.data[127:64];
          cpl_done_q.push_back(a);
          if (si >= 0 && scripts[si].err_kind == ERR_CPL_BUS && scripts[si].cpl_at == 0)
            late_write_error(e.job, si);
          // A rejected completion gets its error with the response
          if (e.uop[`BXM_DOUT_FREE]) begin
            foreach (scripts[k])
            if (scripts[k].cpl_count == 0 && cq_addr(scripts[k].ring) + 16 * scripts[k].index == a &&
                scripts[k].err_kind == ERR_CPL_BUS)
              dctl_err <= 1'b1;
          end
        end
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
              ) && scrub_logn == scripts[job_script[j]].logn) begin
            hit = 1;
            region_live[j] = 0;
          end
        end
        if (!hit)
          $fatal(
              1,
              "scrub of LPs %0d to %0d matches no job region",
              scrub_lp,
              scrub_lp + scrub_count - 1
          );
        for (int i = 0; i < scrub_count; i++) begin
          lp_token[row_of(scrub_lp+i, scrub_logn)]  = 0;
          lp_writer[row_of(scrub_lp+i, scrub_logn)] = 0;
        end
        scrub_due = cycle + $urandom_range(5, 60);
      end
      if (scrub_due != 0 && cycle >= scrub_due) begin
        scrub_due = 0;
        scrub_done <= 1'b1;
      end
    end
  end

  assign dma_idle = (din_q.size() == 0) && (dout_q.size() == 0) && (dctl_q.size() == 0) &&
      (fetch_q.size() == 0);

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
      logic [7:0] counted;
      logic [AW-1:0] a;
      // Two entries of one ring can reach memory before the first event, so
      // the event is matched to the oldest completion response.
      si = -1;
      if (cpl_done_q.size() == 0) $fatal(1, "completion event on ring %0d without a write", cpl_ring);
      a = cpl_done_q.pop_front();
      foreach (scripts[i]) begin
        if (scripts[i].ring == cpl_ring && scripts[i].cpl_count == 0 &&
            cq_addr(cpl_ring) + 16 * scripts[i].index == a && rd64(a) != CPL_MARK) begin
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
      counted = (scripts[si].err_kind == ERR_CPL_BUS) ? `BXM_ST_BUS : scripts[si].want;
      if (err_count_valid != (counted != 0)) $fatal(1, "command %0d error count pulse wrong", si);
      if (err_count_valid) begin
        if (err_count_code != counted) $fatal(1, "command %0d error count code wrong", si);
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

  // Keys reach 18 MiB and get their own area
  int next_key = 0;

  function automatic logic [AW-1:0] new_key();
    next_key++;
    return 40'h80_0000_0000 + 40'(next_key) * 40'h200_0000;
  endfunction

  function automatic int ring_entries(input int r);
    return 1 << ring_size_log2[r*4+:4];
  endfunction

  // Writes one command into ring r and records its script
  function automatic int post(input int r, input logic [63:0] w[8], input script_t s);
    int idx;
    int si;
    logic [AW-1:0] a;
    idx = ring_fill[r] % ring_entries(r);
    a   = ring_addr(r) + 64 * idx;
    for (int k = 0; k < 8; k++) mem[a+8*k] = w[k];
    s.ring = r;
    s.index = idx;
    s.phase = ((ring_fill[r] / ring_entries(r)) % 2) == 0;
    s.cpl_count = 0;
    s.hdr_done_at = 0;
    s.first_read_at = 0;
    s.first_body_at = 0;
    s.first_key_at = 0;
    s.detect_at = 0;
    s.drained_at = 0;
    s.cpl_at = 0;
    scripts.push_back(s);
    si = scripts.size() - 1;
    by_slot_index[r*65536+idx] = si;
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
    s.k = (op == `BXM_OP_CTMUL || op == `BXM_OP_ROTATE) ? new_key() : 40'd0;
    s.galois = (op == `BXM_OP_ROTATE) ? 15'(2 * $urandom_range(0, 4000) + 1) : 15'd0;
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
    s.at_fetch = 0;
    return s;
  endfunction

  function automatic void cmd_words(input script_t s, output logic [63:0] w[8]);
    w[0] = {17'd0, s.galois, s.tag, 4'd0, s.barrier, s.slot, s.op};
    w[1] = {24'd0, s.a};
    w[2] = {24'd0, s.b};
    w[3] = {24'd0, s.k};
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
    ring_tail[r*16+:16] = 16'(ring_fill[r] % ring_entries(r));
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
  function automatic int unsigned body_of(input script_t s, input logic [AW-1:0] obj, input int c,
                                          input int i);
    return body_token(obj + 64 + (c * s.limbs + i) * (8 << (12 + s.logn)));
  endfunction

  // Key switch of the digits src (l limbs in q), component c, limb i, with an
  // optional joined term
  function automatic int unsigned switched(input script_t s, input int unsigned src[$], input int c,
                                           input int i, input bit joined, input int unsigned term);
    int unsigned acc [$];
    int unsigned toks[$];
    for (int t = 0; t <= s.limbs; t++) begin
      toks = {};
      for (int d = 0; d < s.limbs; d++)
      toks.push_back(op_token(U_NTT, `BXM_NTT_FWD_RED, target_mi(t), 0, {src[d]}));
      toks.push_back(key_token(s.k, t));
      acc.push_back(op_token(
                    U_NTT,
                    `BXM_NTT_INV,
                    target_mi(
                        t
                    ),
                    0,
                    {
                      op_token(U_MMUL, `BXM_MMUL_KEYMAC, target_mi(t), c, toks)
                    }
                    ));
    end
    if (joined) return op_token(U_KSW, `BXM_KSW_MODDOWN_ADD, i, 0, {acc[i+1], acc[0], term});
    return op_token(U_KSW, `BXM_KSW_MODDOWN, i, 0, {acc[i+1], acc[0]});
  endfunction

  // Modulus of LP j of a polynomial in q and Bsk: q limbs, B, then m_sk
  function automatic int poly_mi(input script_t s, input int j);
    if (j < s.limbs) return j;
    if (j - s.limbs < slot_nb[s.slot]) return 9 + j - s.limbs;
    return 19;
  endfunction

  // Multiply: e_c after the tensor, INTT and scale-and-convert, limb i
  function automatic int unsigned scaled(input script_t s, input int c, input int i);
    int unsigned q[4][$];
    int unsigned full[4][$];
    int unsigned e[$];
    int n;
    n = s.limbs + slot_nb[s.slot] + 1;
    for (int p = 0; p < 4; p++) begin
      for (int k = 0; k < s.limbs; k++) q[p].push_back(body_of(s, p < 2 ? s.a : s.b, p % 2, k));
      full[p] = q[p];
      for (int k = 0; k <= slot_nb[s.slot]; k++)
      full[p].push_back(op_token(U_BCONV, `BXM_BCONV_MAP, 0, k, q[p]));
      for (int j = 0; j < n; j++)
      full[p][j] = op_token(U_NTT, `BXM_NTT_FWD, poly_mi(s, j), 0, {full[p][j]});
    end
    for (int j = 0; j < n; j++) begin
      int unsigned t;
      t = op_token(
          U_MMUL,
          `BXM_MMUL_TENSOR,
          poly_mi(
              s, j
          ),
          c,
          {
            full[0][j], full[1][j], full[2][j], full[3][j]
          }
      );
      e.push_back(op_token(U_NTT, `BXM_NTT_INV, poly_mi(s, j), 0, {t}));
    end
    return op_token(U_SKSC, `BXM_SKSC_SCALE, 0, i, e);
  endfunction

  function automatic int unsigned expect_token(input script_t s, input int c, input int i);
    int unsigned ta;
    int unsigned tb;
    int unsigned tp;
    int unsigned src[$];
    ta = body_of(s, s.a, c, i);
    tb = body_of(s, s.b, c, i);
    tp = body_token(s.b + 64);
    case (s.op)
      `BXM_OP_ADD, `BXM_OP_SUB:
      return op_token(
          U_MMUL, (s.op == `BXM_OP_ADD) ? `BXM_MMUL_ADD : `BXM_MMUL_SUB, i, 0, {ta, tb}
      );
      `BXM_OP_PTADD: begin
        if (c == 1) return ta;
        return op_token(U_MMUL, `BXM_MMUL_PTADD, i, 0, {ta, tp});
      end
      `BXM_OP_PTMUL: begin
        int unsigned lift;
        int unsigned fwd;
        lift = op_token(U_NTT, `BXM_NTT_FWD_LIFT, i, 0, {tp});
        fwd  = op_token(U_NTT, `BXM_NTT_FWD, i, 0, {ta});
        return op_token(
            U_NTT, `BXM_NTT_INV, i, 0, {op_token(U_MMUL, `BXM_MMUL_MUL, i, 0, {fwd, lift})}
        );
      end
      `BXM_OP_MODDROP:
      return op_token(U_KSW, `BXM_KSW_MODDROP, i, 0, {ta, body_of(s, s.a, c, s.limbs - 1)});
      `BXM_OP_ROTATE: begin
        for (int d = 0; d < s.limbs; d++)
        src.push_back(op_token(U_AUTO, `BXM_AUTO_MAP, d, 0, {body_of(s, s.a, 1, d), 32'(s.galois)}
                      ));
        return switched(
            s,
            src,
            c,
            i,
            c == 0,
            op_token(
                U_AUTO, `BXM_AUTO_MAP, i, 0, {body_of(s, s.a, 0, i), 32'(s.galois)})
        );
      end
      default: begin
        for (int d = 0; d < s.limbs; d++) src.push_back(scaled(s, 2, d));
        return switched(s, src, c, i, 1, scaled(s, c, i));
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
        if (hdr_writes.exists(s.r) && h0 != 0 && s.err_kind != ERR_HDR_BUS)
          $fatal(1, "failed command %0d left a result header", i);
        continue;
      end
      h1 = rd64(s.r + 8);
      h2 = rd64(s.r + 16);
      h3 = rd64(s.r + 24);
      h4 = rd64(s.r + 32);
      if (h0 != {8'd0, 8'(12 + s.logn), 8'(8'h30 + s.slot), `BXM_OBJ_CT, `BXM_MAGIC})
        $fatal(1, "command %0d header word 0 %h", i, h0);
      if (h1 != {48'd0, s.level + 8'(s.op == `BXM_OP_MODDROP), 4'd0, 4'(result_limbs(s))})
        $fatal(1, "command %0d header word 1 %h", i, h1);
      if (h2 != {48'd0, s.noise}) $fatal(1, "command %0d header noise", i);
      if (h3[63:32] != 0 || h3[31:16] != 16'hC0C0 && h3[31:16] != 16'hC1C1)
        $fatal(1, "command %0d header CRC %h", i, h3);
      if (h4 != 64'(result_limbs(s) * (16 << (12 + s.logn))))
        $fatal(1, "command %0d body length", i);
      if (hdr_writes[s.r] != 2)
        $fatal(1, "command %0d header written %0d times", i, hdr_writes[s.r]);
      for (int c = 0; c < 2; c++) begin
        for (int k = 0; k < result_limbs(s); k++) begin
          logic [AW-1:0] a;
          a = s.r + 64 + (c * result_limbs(s) + k) * (8 << (12 + s.logn));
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
    by_slot_index.delete();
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

  // Modulus drop, rotation and multiply at the smallest and largest limb
  // counts, on slots with odd and even |Bsk| and with fewer Bsk limbs than q
  // limbs, two of them in flight at once
  task automatic test_key_programs();
    script_t s;
    int si;
    clear_scripts();
    void'(post_script(0, base_script(`BXM_OP_MODDROP, 0, 2)));
    void'(post_script(1, base_script(`BXM_OP_MODDROP, 1, LMAX)));
    s = base_script(`BXM_OP_ROTATE, 1, LMAX);
    s.galois = 15'((2 << (12 + slot_logn[1])) - 1);
    void'(post_script(2, s));
    void'(post_script(3, base_script(`BXM_OP_ROTATE, 0, 1)));
    void'(post_script(0, base_script(`BXM_OP_CTMUL, 1, LMAX)));
    void'(post_script(1, base_script(`BXM_OP_CTMUL, 2, LMAX)));
    void'(post_script(2, base_script(`BXM_OP_CTMUL, 3, LMAX)));
    void'(post_script(3, base_script(`BXM_OP_CTMUL, 0, 1)));
    void'(post_script(0, base_script(`BXM_OP_ROTATE, 3, 2)));
    for (int r = 0; r < 4; r++) ring_doorbell(r);
    wait_all(1_000_000);
    check_results();

    // Abort during key streaming, and a watchdog expiry in a multiply
    s = base_script(`BXM_OP_ROTATE, 1, LMAX);
    s.err_kind = ERR_KEY;
    s.err_after = 3;
    s.want = `BXM_ST_ECC;
    void'(post_script(0, s));
    s = base_script(`BXM_OP_CTMUL, 1, LMAX);
    s.err_kind = ERR_KEY;
    s.err_after = 1;
    s.want = `BXM_ST_ECC;
    void'(post_script(1, s));
    s = base_script(`BXM_OP_MODDROP, 0, 3);
    void'(post_script(1, s));
    // a one-limb drop that the checker passed
    s = base_script(`BXM_OP_MODDROP, 0, 1);
    s.want = `BXM_ST_LIMBS;
    void'(post_script(0, s));
    watchdog_limit = 3000;
    s = base_script(`BXM_OP_CTMUL, 0, 2);
    s.err_kind = ERR_HANG;
    s.want = `BXM_ST_WATCHDOG;
    si = post_script(2, s);
    for (int r = 0; r < 3; r++) ring_doorbell(r);
    wait_all(1_000_000);
    check_results();
    watchdog_limit = 32'h0100_0000;
    $display("modulus drop, rotation and multiply: %0d commands, %0d key streams", scripts.size(),
             key_streams);
  endtask

  // Every malformed form, the unloaded slot and a fetch bus error
  task automatic test_malformed();
    logic [63:0] w[8];
    script_t s;
    int si;
    clear_scripts();
    for (int form = 0; form < 14; form++) begin
      s = base_script(`BXM_OP_ADD, 0, 1);
      s.want = `BXM_ST_MALFORMED;
      s.at_fetch = 1;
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
        9: begin
          w[0][7:0] = `BXM_OP_CTMUL;
          w[3] = 64'h8010;
        end
        10: begin
          // key header just below the result header
          s = base_script(`BXM_OP_ROTATE, 0, 1);
          s.want = `BXM_ST_MALFORMED;
      s.at_fetch = 1;
          s.k = s.r - 64;
          cmd_words(s, w);
        end
        11: begin
          w[0][7:0] = `BXM_OP_MODDROP;
          w[2] = 64'd0;
          w[3] = 64'h8000;
        end
        12: begin
          w[0][7:0] = `BXM_OP_ROTATE;
          w[3] = 64'h8000;
        end
        default: begin
          // key header inside the result body
          s = base_script(`BXM_OP_CTMUL, 0, 1);
          s.want = `BXM_ST_MALFORMED;
      s.at_fetch = 1;
          s.k = s.r + 64'h1000;
          cmd_words(s, w);
        end
      endcase
      void'(post(form % 4, w, s));
    end
    // unloaded slot outranks malformed
    s = base_script(`BXM_OP_ADD, 7, 1);
    s.want = `BXM_ST_SLOT;
    s.at_fetch = 1;
    cmd_words(s, w);
    w[5] = 64'h1;
    void'(post(1, w, s));
    s = base_script(`BXM_OP_PTADD, 7, 1);
    s.want = `BXM_ST_SLOT;
    s.at_fetch = 1;
    void'(post_script(2, s));
    // fetch bus error completes with tag 0
    s = base_script(`BXM_OP_ADD, 0, 1);
    s.want = `BXM_ST_BUS;
    s.at_fetch = 1;
    s.tag = 16'd0;
    si = post_script(3, s);
    fetch_err_addr.push_back(ring_addr(3) + 64 * scripts[si].index);
    for (int r = 0; r < 4; r++) ring_doorbell(r);
    wait_all(50_000);
    check_results();
    fetch_err_addr.delete();
    $display("malformed forms: %0d commands", scripts.size());
  endtask

  // Result next to the key at l below L, with the exact key length
  task automatic test_key_range();
    script_t s;
    longint n;
    longint key_body;
    longint res_body;
    int l;
    clear_scripts();
    l = 2;
    n = longint'(4096) << slot_logn[1];
    key_body = (l + 1) * l * 2 * n * 8;
    res_body = 2 * l * n * 8;

    // result header right after the key body
    s = base_script(`BXM_OP_ROTATE, 1, l);
    s.r = s.k + 40'(64 + key_body);
    void'(post_script(0, s));

    // result header on the last line of the key body
    s = base_script(`BXM_OP_ROTATE, 1, l);
    s.r = s.k + 40'(key_body);
    s.want = `BXM_ST_MALFORMED;
    void'(post_script(1, s));

    // result body ending at the key header
    s = base_script(`BXM_OP_ROTATE, 1, l);
    s.r = s.k - 40'(64 + res_body);
    void'(post_script(2, s));

    // last line of the result body on the key header
    s = base_script(`BXM_OP_ROTATE, 1, l);
    s.r = s.k - 40'(res_body);
    s.want = `BXM_ST_MALFORMED;
    void'(post_script(3, s));

    // multiply with the result right after the key, at l below and at L
    s = base_script(`BXM_OP_CTMUL, 1, l);
    s.r = s.k + 40'(64 + key_body);
    void'(post_script(0, s));
    s = base_script(`BXM_OP_CTMUL, 0, LMAX);
    s.r = s.k + 40'(64 + (LMAX + 1) * LMAX * 2 * 4096 * 8);
    void'(post_script(1, s));

    // the overlap outranks PARAM, and an adjacent key leaves LIMBS alone
    s = base_script(`BXM_OP_ROTATE, 1, l);
    s.r = s.k + 40'(key_body);
    s.hdr_status = `BXM_ST_PARAM;
    s.want = `BXM_ST_MALFORMED;
    void'(post_script(2, s));
    s = base_script(`BXM_OP_ROTATE, 1, l);
    s.r = s.k + 40'(64 + key_body);
    s.hdr_status = `BXM_ST_LIMBS;
    s.want = `BXM_ST_LIMBS;
    void'(post_script(3, s));

    foreach (scripts[i]) if (key_overlap(scripts[i]) != (scripts[i].want == `BXM_ST_MALFORMED))
      $fatal(1, "key range case %0d placed wrongly", i);
    for (int r = 0; r < 4; r++) ring_doorbell(r);
    wait_all(2_000_000);
    check_results();
    $display("key ranges: %0d commands", scripts.size());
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

  // An independent younger job reads its bodies before the older one streams
  // its key
  task automatic test_overlap();
    script_t s;
    int a;
    int b;
    clear_scripts();
    s = base_script(`BXM_OP_CTMUL, 0, LMAX);
    a = post_script(0, s);
    s = base_script(`BXM_OP_ADD, 0, 1);
    b = post_script(1, s);
    ring_doorbell(0);
    repeat (20) @(posedge clk);
    ring_doorbell(1);
    wait_all(1_000_000);
    check_results();
    if (scripts[b].first_body_at == 0 || scripts[b].first_body_at >= scripts[a].first_key_at)
      $fatal(
          1,
          "younger job read its first body at %0d, after the older job's key stream began at %0d",
          scripts[b].first_body_at,
          scripts[a].first_key_at
      );
    $display(
        "overlap: older job read from %0d, key stream from %0d, younger job read from %0d, first body at %0d",
        scripts[a].first_read_at, scripts[a].first_key_at, scripts[b].first_read_at,
        scripts[b].first_body_at);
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
    // bus errors on the new result header and on the completion itself
    s = base_script(`BXM_OP_ADD, 1, 2);
    s.err_kind = ERR_HDR_BUS;
    s.err_after = -1;
    s.want = `BXM_ST_BUS;
    void'(post_script(2, s));
    s = base_script(`BXM_OP_SUB, 0, 1);
    s.err_kind = ERR_CPL_BUS;
    s.err_after = -1;
    void'(post_script(3, s));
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
    logic [7:0] ops[7];
    script_t s;
    int first;
    ops = '{
        `BXM_OP_ADD,
        `BXM_OP_SUB,
        `BXM_OP_PTADD,
        `BXM_OP_PTMUL,
        `BXM_OP_MODDROP,
        `BXM_OP_ROTATE,
        `BXM_OP_CTMUL
    };
    clear_scripts();
    watchdog_limit = 200_000;
    for (int batch = 0; batch < 4; batch++) begin
      first = scripts.size();
      for (int k = 0; k < 12; k++) begin
        int r;
        int pick;
        r = $urandom_range(0, 3);
        s = base_script(ops[$urandom_range(0, 6)], $urandom_range(0, 3), $urandom_range(1, LMAX));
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
            s.at_fetch = 1;
          end
          default: ;
        endcase
        // an even Galois element is rejected at fetch
        if (s.op == `BXM_OP_ROTATE && s.want != `BXM_ST_SLOT && $urandom_range(0, 3) == 0) begin
          s.galois[0] = 1'b0;
          s.want = `BXM_ST_GALOIS;
          s.hdr_status = 0;
          s.err_kind = ERR_NONE;
          s.at_fetch = 1;
        end
        // a one-limb modulus drop fails its limb count at header parse
        if (s.op == `BXM_OP_MODDROP && s.limbs == 1 && !s.at_fetch) begin
          s.hdr_status = `BXM_ST_LIMBS;
          s.want = `BXM_ST_LIMBS;
          s.err_kind = ERR_NONE;
        end
        void'(post_script(r, s));
      end
      for (int r = 0; r < 4; r++) ring_doorbell(r);
      wait_all(1_500_000);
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
    begin
      int drops, rotations, multiplies;
      drops = 0;
      rotations = 0;
      multiplies = 0;
      foreach (scripts[i]) begin
        if (scripts[i].want != `BXM_ST_OK) continue;
        drops += (scripts[i].op == `BXM_OP_MODDROP);
        rotations += (scripts[i].op == `BXM_OP_ROTATE);
        multiplies += (scripts[i].op == `BXM_OP_CTMUL);
      end
      $display("random stream: %0d commands, good drops %0d, rotations %0d, multiplies %0d",
               scripts.size(), drops, rotations, multiplies);
    end
  endtask

  // A job aborts while the other writes back a long body. Its completion and
  // the next job's zero header go out ahead of the queued body writes.
  task automatic test_ctl_priority();
    script_t s;
    int a;
    int b;
    int c;
    clear_scripts();
    body_cycles = 2048;
    ctl_past_body = 0;
    s = base_script(`BXM_OP_ADD, 1, LMAX);
    a = post_script(0, s);
    ring_doorbell(0);
    s = base_script(`BXM_OP_SUB, 1, LMAX);
    s.err_kind = ERR_CHK;
    s.err_after = 2;
    s.err_status = `BXM_ST_CRC;
    s.want = `BXM_ST_CRC;
    b = post_script(1, s);
    c = post_script(2, base_script(`BXM_OP_PTADD, 0, 1));
    do @(posedge clk); while (dout_q.size() < 2);
    ring_doorbell(1);
    ring_doorbell(2);
    wait_all(300_000);
    check_results();
    body_cycles = 0;
    if (scripts[b].cpl_at == 0 || scripts[b].cpl_at >= scripts[a].hdr_done_at)
      $fatal(
          1,
          "aborted job completed at %0d, behind the result header at %0d",
          scripts[b].cpl_at,
          scripts[a].hdr_done_at
      );
    if (ctl_past_body == 0) $fatal(1, "no control write offered past queued body writes");
    $display(
        "control writes: abort completed %0d cycles after detection, %0d before the other header",
        scripts[b].cpl_at - scripts[b].detect_at, scripts[a].hdr_done_at - scripts[b].cpl_at);
  endtask

  // A program larger than the scratchpad at its N ends with LIMBS after the
  // header verdict, ahead of NOISE. Only the small build has such a program.
  task automatic test_oversize();
    script_t s;
    int big;
    clear_scripts();
    slot_nb[5] = 10;
    s = base_script(`BXM_OP_CTMUL, 5, LMAX);
    s.want = (peak_lps(s) > lp_capacity(s)) ? `BXM_ST_LIMBS : `BXM_ST_OK;
    big = post_script(0, s);
    s = base_script(`BXM_OP_CTMUL, 5, LMAX);
    s.hdr_status = `BXM_ST_NOISE;
    s.want = (peak_lps(s) > lp_capacity(s)) ? `BXM_ST_LIMBS : `BXM_ST_NOISE;
    void'(post_script(1, s));
    void'(post_script(2, base_script(`BXM_OP_ADD, 5, LMAX)));
    void'(post_script(0, base_script(`BXM_OP_SUB, 5, 1)));
    for (int r = 0; r < 3; r++) ring_doorbell(r);
    wait_all(1_000_000);
    check_results();
    $display("oversized program: %0d LPs against %0d, status %0h", peak_lps(scripts[big]),
             lp_capacity(scripts[big]), scripts[big].want);
    slot_nb[5] = LMAX + 2;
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

  // SIZE_LOG2 written on an idle ring. HEAD is kept modulo the new size with
  // the phase of the pass in progress, as bxm_regs keeps TAIL. ring_fill is
  // set to the count that gives the same index and phase.
  task automatic resize(input int r, input int size_log2, input int fill);
    int fetches;
    fetches = fetch_log_ring.size();
    ring_size_log2[r*4+:4] = 4'(size_log2);
    ring_tail[r*16+:16] = ring_tail[r*16+:16] & 16'((1 << size_log2) - 1);
    ring_fill[r] = fill;
    repeat (2) @(posedge clk);
    if (int'(ring_head[r*16+:16]) != fill % (1 << size_log2))
      $fatal(1, "HEAD %0d after a resize to %0d entries", ring_head[r*16+:16], 1 << size_log2);
    repeat (50) @(posedge clk);
    if (fetch_log_ring.size() != fetches || job_active != 2'b00)
      $fatal(1, "fetch from an idle ring after a resize");
  endtask

  task automatic post_adds(input int r, input int count);
    for (int k = 0; k < count; k++) void'(post_script(r, base_script(`BXM_OP_ADD, k % 2, 1)));
    ring_doorbell(r);
    wait_all(100_000);
  endtask

  // 8 entries, 4, 8 again and 4 again on ring 2, across two wraps
  task automatic test_resize();
    clear_scripts();
    resize(2, 3, 0);
    post_adds(2, 5);
    if (ring_head[32+:16] != 16'd5) $fatal(1, "HEAD %0d after five commands", ring_head[32+:16]);
    resize(2, 2, 1);
    resize(2, 3, 1);
    post_adds(2, 7);
    post_adds(2, 2);
    resize(2, 2, 6);
    post_adds(2, 3);
    check_results();
    if (fetch_log_ring.size() != scripts.size())
      $fatal(1, "%0d fetches for %0d commands", fetch_log_ring.size(), scripts.size());
    if (ring_head[32+:16] != 16'd1) $fatal(1, "HEAD %0d at the end", ring_head[32+:16]);

    // Back to the bench's own size under reset
    rst = 1'b1;
    ring_size_log2[8+:4] = 4'd4;
    ring_tail = '0;
    for (int r = 0; r < 4; r++) ring_fill[r] = 0;
    reset_dut();
    region_live = '{0, 0};
    $display("ring resize: %0d commands", scripts.size());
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
    region_live = '{0, 0};
    if (ring_head != '0 || job_active != 2'b00) $fatal(1, "state left after the reset");
    $display("soft reset: quiet after %0d commands", cpl_total);
  endtask


  // Verdicts at fetch: Galois element, a one-limb slot, their priorities and
  // a command whose slot is being loaded
  task automatic test_fetch_verdicts();
    logic [63:0] w[8];
    script_t s;
    int si;
    int blocked;
    int n_slot0;
    clear_scripts();
    n_slot0 = 4096 << slot_logn[0];

    // even, zero, 2N + 1 and a high bit, then 2N - 1 and 1 pass
    for (int form = 0; form < 6; form++) begin
      s = base_script(`BXM_OP_ROTATE, 0, 1);
      s.want = `BXM_ST_GALOIS;
      s.at_fetch = 1;
      case (form)
        0: s.galois = 15'd4;
        1: s.galois = 15'd0;
        2: s.galois = 15'(2 * n_slot0 + 1);
        3: s.galois = 15'd5;
        4: begin
          s.galois = 15'(2 * n_slot0 - 1);
          s.want = `BXM_ST_OK;
          s.at_fetch = 0;
        end
        default: begin
          s.galois = 15'd1;
          s.want = `BXM_ST_OK;
          s.at_fetch = 0;
        end
      endcase
      cmd_words(s, w);
      if (form == 3) w[0][63] = 1'b1;
      void'(post(form % 4, w, s));
    end

    // modulus drop on a one-limb slot
    s = base_script(`BXM_OP_MODDROP, 6, 1);
    s.want = `BXM_ST_LIMBS;
    s.at_fetch = 1;
    void'(post_script(1, s));

    // SLOT over GALOIS, MALFORMED over GALOIS and LIMBS
    s = base_script(`BXM_OP_ROTATE, 7, 1);
    s.galois = 15'd4;
    s.want = `BXM_ST_SLOT;
    s.at_fetch = 1;
    void'(post_script(2, s));
    s = base_script(`BXM_OP_ROTATE, 0, 1);
    s.galois = 15'd4;
    s.want = `BXM_ST_MALFORMED;
    s.at_fetch = 1;
    cmd_words(s, w);
    w[0][13] = 1'b1;
    void'(post(3, w, s));
    s = base_script(`BXM_OP_ROTATE, 0, 1);
    s.galois = 15'd4;
    s.k = s.r - 64;
    s.want = `BXM_ST_MALFORMED;
    s.at_fetch = 1;
    void'(post_script(0, s));
    s = base_script(`BXM_OP_MODDROP, 6, 1);
    s.want = `BXM_ST_MALFORMED;
    s.at_fetch = 1;
    cmd_words(s, w);
    w[7] = 64'h1;
    void'(post(1, w, s));
    for (int r = 0; r < 4; r++) ring_doorbell(r);
    wait_all(200_000);
    check_results();

    // Slot under load: the command waits, then meets the new N
    slot_block[1] = 1'b1;
    s = base_script(`BXM_OP_ROTATE, 1, 1);
    s.galois = 15'(3 * 4096 + 1);
    s.want = `BXM_ST_GALOIS;
    blocked = post_script(2, s);
    ring_doorbell(2);
    repeat (1500) begin
      @(posedge clk);
      if (scripts[blocked].cpl_count != 0 || chk_start_valid)
        $fatal(1, "command on a slot under load went ahead");
      if (slot_busy[1]) $fatal(1, "command waiting for a load counted as a slot user");
    end
    slot_logn[1] = 0;
    slot_block[1] = 1'b0;
    scripts[blocked].detect_at = cycle;
    wait_all(50_000);
    check_results();
    slot_logn[1] = (LOGN_MAX == 14) ? 2 : 1;
    $display("verdicts at fetch: %0d commands", scripts.size());
  endtask

  // Rejected commands against waiting and running jobs: behind a waiting
  // valid command on its ring, two rings in one cycle with a fetch error,
  // and a write error on a rejected completion while a job is in flight
  task automatic test_reject_order();
    logic [63:0] w[8];
    script_t s;
    int held;
    int bad;
    int long0;
    int m[3];
    longint order[$];
    clear_scripts();
    body_cycles = 2048;
    void'(post_script(1, base_script(`BXM_OP_ADD, 0, LMAX)));
    void'(post_script(2, base_script(`BXM_OP_SUB, 1, LMAX)));
    ring_doorbell(1);
    ring_doorbell(2);
    do @(posedge clk); while (job_active != 2'b11);
    held = post_script(0, base_script(`BXM_OP_ADD, 0, 1));
    s = base_script(`BXM_OP_ADD, 0, 1);
    s.want = `BXM_ST_MALFORMED;
    s.at_fetch = 1;
    cmd_words(s, w);
    w[0][7:0] = 8'h00;
    bad = post(0, w, s);
    ring_doorbell(0);
    while (scripts[bad].cpl_count == 0) begin
      @(posedge clk);
      if (scripts[held].first_read_at != 0) $fatal(1, "no job freed, yet the waiting one ran");
    end
    if (job_active != 2'b11) $fatal(1, "rejected command completed only after a job ended");

    // Two rings in one cycle with a fetch error behind them
    s = base_script(`BXM_OP_SUB, 0, 1);
    s.want = `BXM_ST_MALFORMED;
    s.at_fetch = 1;
    s.barrier = 1;
    cmd_words(s, w);
    w[5] = 64'h10;
    m[0] = post(1, w, s);
    s = base_script(`BXM_OP_PTADD, 7, 1);
    s.want = `BXM_ST_SLOT;
    s.at_fetch = 1;
    m[1] = post_script(2, s);
    s = base_script(`BXM_OP_ADD, 0, 1);
    s.want = `BXM_ST_BUS;
    s.tag = 16'd0;
    s.at_fetch = 1;
    m[2] = post_script(3, s);
    fetch_err_addr.push_back(ring_addr(3) + 64 * scripts[m[2]].index);
    ring_doorbell(1);
    ring_doorbell(2);
    ring_doorbell(3);
    while (scripts[m[0]].cpl_count == 0 || scripts[m[1]].cpl_count == 0 ||
           scripts[m[2]].cpl_count == 0)
    @(posedge clk);
    if (job_active != 2'b11) $fatal(1, "rejected commands waited for a job");
    // completions follow the fetch order
    for (int k = 0; k < 3; k++) order.push_back(scripts[m[k]].detect_at);
    for (int a = 0; a < 3; a++)
    for (int b = 0; b < 3; b++)
    if (order[a] < order[b] && scripts[m[a]].cpl_at > scripts[m[b]].cpl_at)
      $fatal(1, "rejected completions out of fetch order");
    wait_all(1_000_000);
    check_results();
    fetch_err_addr.delete();

    // Write error on a rejected completion while a job is in flight
    long0 = post_script(1, base_script(`BXM_OP_ADD, 1, LMAX));
    ring_doorbell(1);
    do @(posedge clk); while (job_active == 2'b00);
    s = base_script(`BXM_OP_ROTATE, 0, 1);
    s.galois = 15'd2;
    s.want = `BXM_ST_GALOIS;
    s.at_fetch = 1;
    s.err_kind = ERR_CPL_BUS;
    bad = post_script(0, s);
    ring_doorbell(0);
    while (scripts[bad].cpl_count == 0) @(posedge clk);
    if (job_active == 2'b00 || scripts[long0].cpl_count != 0)
      $fatal(1, "job ended before the rejected completion");
    wait_all(1_000_000);
    check_results();
    body_cycles = 0;
    $display("rejected commands beside jobs: %0d commands", scripts.size());
  endtask

  // Rejected and job completions offered to the control queue in one cycle
  int ctl_meet;
  always @(posedge clk) begin
    if (!rst && dut.rej_push_valid && dut.ctl_push_valid != 2'b00) ctl_meet++;
  end

  task automatic test_reject_meets_job();
    logic [63:0] w[8];
    script_t s;
    int rejected[3];
    int job;
    clear_scripts();
    ctl_meet  = 0;
    dctl_hold = 1;
    for (int k = 0; k < 2; k++) begin
      s = base_script(`BXM_OP_ADD, 0, 1);
      s.want = `BXM_ST_MALFORMED;
      s.at_fetch = 1;
      cmd_words(s, w);
      w[4][3] = 1'b1;
      rejected[k] = post(2, w, s);
    end
    s = base_script(`BXM_OP_ADD, 0, 1);
    s.want = `BXM_ST_BUS;
    s.tag = 16'd0;
    s.at_fetch = 1;
    rejected[2] = post_script(2, s);
    fetch_err_addr.push_back(ring_addr(2) + 64 * scripts[rejected[2]].index);
    job = post_script(3, base_script(`BXM_OP_PTADD, 0, 1));
    // Two rejected completions fill the stalled queue, and the fetch error's
    // completion waits beside the job's first control write
    ring_doorbell(2);
    while (scripts[rejected[2]].detect_at == 0) @(posedge clk);
    ring_doorbell(3);
    repeat (50_000) begin
      @(posedge clk);
      if (ctl_meet != 0) break;
    end
    dctl_hold = 0;
    if (ctl_meet == 0) $fatal(1, "rejected and job control writes never met");
    wait_all(200_000);
    check_results();
    fetch_err_addr.delete();
    if (scripts[job].cpl_at == 0) $fatal(1, "job did not complete");
    $display("rejected and job control writes met in %0d cycles", ctl_meet);
  endtask

  // Control writes between a job's result header and its completion, and
  // rejected completions passed by a write taken after their verdict
  int ctl_between[2];
  bit ctl_between_on[2];
  int ctl_between_most;
  int rej_after_hdr[2];
  bit rej_after_hdr_on[2];
  int rej_after_hdr_most;
  int job_cpl_behind_rejects;
  bit rej_passed_q[$];
  bit rej_pushed_q[$];
  int rej_cpl_behind;

  always @(posedge clk) begin
    if (rst) begin
      ctl_between_on = '{0, 0};
      rej_after_hdr_on = '{0, 0};
      rej_passed_q.delete();
      rej_pushed_q.delete();
    end else begin
      bit issue;
      bit job_push;
      int first;
      issue = dctl_valid && dctl_ready;
      job_push = (dut.ctl_push_valid & dut.ctl_push_ready) != 2'b00;

      // Order of the reject queue against the pushes of both jobs
      first = -1;
      foreach (rej_pushed_q[i]) if (first < 0 && !rej_pushed_q[i]) first = i;
      if (dut.rej_push_valid && dut.rej_push_ready) rej_pushed_q[first] = 1;
      if (job_push) foreach (rej_pushed_q[i]) if (!rej_pushed_q[i]) rej_passed_q[i] = 1;
      if (issue && dctl_uop[`BXM_DOUT_FREE]) begin
        if (rej_pushed_q.size() == 0) $fatal(1, "rejected completion issued with none queued");
        if (rej_passed_q[0]) rej_cpl_behind++;
        void'(rej_pushed_q.pop_front());
        void'(rej_passed_q.pop_front());
      end
      if (dut.reject_valid && dut.reject_ready) begin
        rej_pushed_q.push_back(0);
        rej_passed_q.push_back(0);
      end

      for (int j = 0; j < 2; j++) begin
        bit own_hdr;
        bit own_cpl;
        own_hdr = issue && !dctl_uop[`BXM_DOUT_FREE] && dctl_uop[`BXM_DOUT_JOB] == j &&
            dctl_uop[`BXM_DOUT_KIND] == `BXM_DOUT_HEADER && dctl_data != 0;
        own_cpl = issue && !dctl_uop[`BXM_DOUT_FREE] && dctl_uop[`BXM_DOUT_JOB] == j &&
            dctl_uop[`BXM_DOUT_KIND] == `BXM_DOUT_CPL;
        if (own_cpl && ctl_between_on[j]) begin
          if (ctl_between[j] > ctl_between_most) ctl_between_most = ctl_between[j];
          if (rej_after_hdr[j] > rej_after_hdr_most) rej_after_hdr_most = rej_after_hdr[j];
          if (rej_after_hdr[j] != 0) job_cpl_behind_rejects++;
          if (ctl_between[j] > 8)
            $fatal(1, "%0d control writes between job %0d's header and completion", ctl_between[j], j);
          if (rej_after_hdr[j] > 5)
            $fatal(1, "%0d rejected completions after job %0d's header response", rej_after_hdr[j], j);
        end
        if (own_cpl || job_killed[j]) begin
          ctl_between_on[j] = 0;
          rej_after_hdr_on[j] = 0;
        end else if (own_hdr) begin
          ctl_between_on[j] = 1;
          ctl_between[j] = 0;
        end else if (issue && ctl_between_on[j]) begin
          ctl_between[j]++;
        end
        if (issue && dctl_uop[`BXM_DOUT_FREE] && rej_after_hdr_on[j]) rej_after_hdr[j]++;
        if (ctl_between_on[j] && !rej_after_hdr_on[j] && job_script[j] >= 0 &&
            scripts[job_script[j]].hdr_done_at != 0) begin
          rej_after_hdr_on[j] = 1;
          rej_after_hdr[j] = 0;
        end
      end
    end
  end

  // Malformed commands on two rings, fetched as fast as the fetch allows,
  // while bxm_dma takes and answers control writes slowly, holds them back
  // for 120 of every 160 cycles, and eight jobs finish their write-back

  task automatic test_reject_flood();
    logic [63:0] w[8];
    script_t s;
    int jobs[8];
    int posted;
    int done;
    int open;
    clear_scripts();
    fetch_quick = 1;
    dctl_slow = 1;
    flood_on = 1;
    ctl_between_most = 0;
    rej_after_hdr_most = 0;
    job_cpl_behind_rejects = 0;
    rej_cpl_behind = 0;
    posted = 0;
    for (int k = 0; k < 8; k++) begin
      jobs[k] = post_script(k % 2 ? 3 : 1, base_script(k % 2 ? `BXM_OP_SUB : `BXM_OP_ADD, 0, 1));
    end
    ring_doorbell(1);
    ring_doorbell(3);
    do begin
      @(posedge clk);
      done = 1;
      foreach (jobs[k]) if (scripts[jobs[k]].cpl_count == 0) done = 0;
      for (int r = 0; r < 4; r += 2) begin
        open = 0;
        foreach (scripts[i]) if (scripts[i].ring == r && scripts[i].cpl_count == 0) open++;
        if (open < 15 && posted < 400) begin
          s = base_script(`BXM_OP_ADD, 0, 1);
          s.want = `BXM_ST_MALFORMED;
          s.at_fetch = 1;
          cmd_words(s, w);
          w[0][7:0] = 8'h00;
          void'(post(r, w, s));
          ring_doorbell(r);
          posted++;
        end
      end
    end while (!done && cycle < 2_000_000);
    flood_on = 0;
    if (!done) $fatal(1, "jobs not completed behind the rejected commands");
    wait_all(1_000_000);
    check_results();
    fetch_quick = 0;
    dctl_slow = 0;
    $display(
        "reject flood: %0d rejected, at most %0d control writes between a header and its completion, %0d rejected after a header response, %0d rejected completions passed",
        posted, ctl_between_most, rej_after_hdr_most, rej_cpl_behind);

    // Rejected completions of each ring leave in fetch order
    foreach (scripts[a])
    foreach (scripts[b])
    if (scripts[a].want == `BXM_ST_MALFORMED && scripts[b].want == `BXM_ST_MALFORMED &&
        scripts[a].detect_at < scripts[b].detect_at && scripts[a].cpl_at > scripts[b].cpl_at)
      $fatal(1, "rejected completions %0d and %0d out of verdict order", a, b);
    if (job_cpl_behind_rejects == 0) $fatal(1, "no job completion waited behind rejected completions");
    if (rej_cpl_behind == 0) $fatal(1, "no rejected completion was passed by a job's write");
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
      slot_logn[s] = (LOGN_MAX == 14) ? (s % 2 ? 2 : 0) : (s % 2 ? 1 : 0);
      slot_limbs[s] = LMAX;
      slot_nb[s] = LMAX + 2;
    end
    // odd |Bsk| and fewer Bsk limbs than q limbs on two slots
    slot_nb[2] = 3;
    slot_nb[3] = LMAX + 1;
    // one q limb on slot 6
    slot_limbs[6] = 1;
    foreach (lp_token[i]) lp_token[i] = 0;
    foreach (lp_writer[i]) lp_writer[i] = 0;
    region_live = '{0, 0};
    for (int r = 0; r < 4; r++) ring_fill[r] = 0;
    cpl_total   = 0;
    body_cycles = 0;
    rejected_writes = 0;
    dctl_hold = 0;
    dctl_slow = 0;
    fetch_quick = 0;
    flood_on = 0;
    reset_dut();

    test_round_robin();
    test_malformed();
    test_fetch_verdicts();
    test_reject_order();
    test_reject_meets_job();
    test_reject_flood();
    test_key_range();
    test_key_programs();
    test_slot_block();
    test_hazards();
    test_overlap();
    test_aborts();
    test_ctl_priority();
    test_oversize();
    test_wrap();
    test_random();
    test_soft_reset();
    test_resize();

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
