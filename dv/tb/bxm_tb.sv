// ============================================================================
// bxm_tb.sv : top-level testbench and case script runner
// ============================================================================
`include "bxm_defs.vh"

module bxm_tb #(
    parameter int LANES      = 64,
    parameter int AXI_DW     = 512,
    parameter int LOGN_MAX   = 14,
    parameter int LMAX       = 8,
    parameter int MAC_LANES  = 64,
    parameter int SPAD_DEPTH = `BXM_SPAD_DEPTH,
    parameter int CMD_LPS    = 128,
    parameter int UOP_DEPTH  = 4,
    parameter int UOP_TRACK  = 8
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int IW = `BXM_AXI_ID_W;
  localparam int AW = `BXM_ADDR_W;
  localparam int LITE_AW = `BXM_LITE_ADDR_W;
  localparam int LITE_DW = `BXM_LITE_DATA_W;
  localparam int RINGS = `BXM_RINGS;
  localparam int RESET_CYCLES = 16;
  localparam longint DEFAULT_MAX_CYCLES = 5_000_000;

  // --------------------------------------------------------------------------
  // Clock and pin reset, 400 MHz
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1250ps clk = ~clk;

  // --------------------------------------------------------------------------
  // Register port
  // --------------------------------------------------------------------------
  logic                 s_awvalid;
  logic                 s_awready;
  logic [  LITE_AW-1:0] s_awaddr;
  logic                 s_wvalid;
  logic                 s_wready;
  logic [  LITE_DW-1:0] s_wdata;
  logic [LITE_DW/8-1:0] s_wstrb;
  logic                 s_bvalid;
  logic                 s_bready;
  logic [          1:0] s_bresp;
  logic                 s_arvalid;
  logic                 s_arready;
  logic [  LITE_AW-1:0] s_araddr;
  logic                 s_rvalid;
  logic                 s_rready;
  logic [  LITE_DW-1:0] s_rdata;
  logic [          1:0] s_rresp;

  // --------------------------------------------------------------------------
  // Memory port
  // --------------------------------------------------------------------------
  logic                 m_awvalid;
  logic                 m_awready;
  logic [       IW-1:0] m_awid;
  logic [       AW-1:0] m_awaddr;
  logic [          7:0] m_awlen;
  logic [          2:0] m_awsize;
  logic [          1:0] m_awburst;
  logic                 m_wvalid;
  logic                 m_wready;
  logic [   AXI_DW-1:0] m_wdata;
  logic [ AXI_DW/8-1:0] m_wstrb;
  logic                 m_wlast;
  logic                 m_bvalid;
  logic                 m_bready;
  logic [       IW-1:0] m_bid;
  logic [          1:0] m_bresp;
  logic                 m_arvalid;
  logic                 m_arready;
  logic [       IW-1:0] m_arid;
  logic [       AW-1:0] m_araddr;
  logic [          7:0] m_arlen;
  logic [          2:0] m_arsize;
  logic [          1:0] m_arburst;
  logic                 m_rvalid;
  logic                 m_rready;
  logic [       IW-1:0] m_rid;
  logic [   AXI_DW-1:0] m_rdata;
  logic [          1:0] m_rresp;
  logic                 m_rlast;
  logic [    RINGS-1:0] irq;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  bxm_top #(
      .LANES     (LANES),
      .AXI_DW    (AXI_DW),
      .LOGN_MAX  (LOGN_MAX),
      .LMAX      (LMAX),
      .MAC_LANES (MAC_LANES),
      .SPAD_DEPTH(SPAD_DEPTH),
      .CMD_LPS   (CMD_LPS),
      .UOP_DEPTH (UOP_DEPTH),
      .UOP_TRACK (UOP_TRACK)
  ) dut (
      .clk      (clk),
      .rst      (rst),
      .s_awvalid(s_awvalid),
      .s_awready(s_awready),
      .s_awaddr (s_awaddr),
      .s_wvalid (s_wvalid),
      .s_wready (s_wready),
      .s_wdata  (s_wdata),
      .s_wstrb  (s_wstrb),
      .s_bvalid (s_bvalid),
      .s_bready (s_bready),
      .s_bresp  (s_bresp),
      .s_arvalid(s_arvalid),
      .s_arready(s_arready),
      .s_araddr (s_araddr),
      .s_rvalid (s_rvalid),
      .s_rready (s_rready),
      .s_rdata  (s_rdata),
      .s_rresp  (s_rresp),
      .m_awvalid(m_awvalid),
      .m_awready(m_awready),
      .m_awid   (m_awid),
      .m_awaddr (m_awaddr),
      .m_awlen  (m_awlen),
      .m_awsize (m_awsize),
      .m_awburst(m_awburst),
      .m_wvalid (m_wvalid),
      .m_wready (m_wready),
      .m_wdata  (m_wdata),
      .m_wstrb  (m_wstrb),
      .m_wlast  (m_wlast),
      .m_bvalid (m_bvalid),
      .m_bready (m_bready),
      .m_bid    (m_bid),
      .m_bresp  (m_bresp),
      .m_arvalid(m_arvalid),
      .m_arready(m_arready),
      .m_arid   (m_arid),
      .m_araddr (m_araddr),
      .m_arlen  (m_arlen),
      .m_arsize (m_arsize),
      .m_arburst(m_arburst),
      .m_rvalid (m_rvalid),
      .m_rready (m_rready),
      .m_rid    (m_rid),
      .m_rdata  (m_rdata),
      .m_rresp  (m_rresp),
      .m_rlast  (m_rlast),
      .irq      (irq)
  );

  // ==========================================================================
  // Card memory and host register master
  // ==========================================================================
  bxm_axi_mem #(
      .DW(AXI_DW),
      .IW(IW),
      .AW(AW)
  ) u_mem (
      .clk      (clk),
      .rst      (rst),
      .s_awvalid(m_awvalid),
      .s_awready(m_awready),
      .s_awid   (m_awid),
      .s_awaddr (m_awaddr),
      .s_awlen  (m_awlen),
      .s_awsize (m_awsize),
      .s_awburst(m_awburst),
      .s_wvalid (m_wvalid),
      .s_wready (m_wready),
      .s_wdata  (m_wdata),
      .s_wstrb  (m_wstrb),
      .s_wlast  (m_wlast),
      .s_bvalid (m_bvalid),
      .s_bready (m_bready),
      .s_bid    (m_bid),
      .s_bresp  (m_bresp),
      .s_arvalid(m_arvalid),
      .s_arready(m_arready),
      .s_arid   (m_arid),
      .s_araddr (m_araddr),
      .s_arlen  (m_arlen),
      .s_arsize (m_arsize),
      .s_arburst(m_arburst),
      .s_rvalid (m_rvalid),
      .s_rready (m_rready),
      .s_rid    (m_rid),
      .s_rdata  (m_rdata),
      .s_rresp  (m_rresp),
      .s_rlast  (m_rlast)
  );

  bxm_axil_master #(
      .AW(LITE_AW),
      .DW(LITE_DW)
  ) u_lite (
      .clk      (clk),
      .rst      (rst),
      .m_awvalid(s_awvalid),
      .m_awready(s_awready),
      .m_awaddr (s_awaddr),
      .m_wvalid (s_wvalid),
      .m_wready (s_wready),
      .m_wdata  (s_wdata),
      .m_wstrb  (s_wstrb),
      .m_bvalid (s_bvalid),
      .m_bready (s_bready),
      .m_bresp  (s_bresp),
      .m_arvalid(s_arvalid),
      .m_arready(s_arready),
      .m_araddr (s_araddr),
      .m_rvalid (s_rvalid),
      .m_rready (s_rready),
      .m_rdata  (s_rdata),
      .m_rresp  (s_rresp)
  );

  // ==========================================================================
  // Scratchpad bit flips, one hook per bank
  // ==========================================================================
  int   flip_bank = -1;
  int   flip_word;
  int   flip_bit;
  event flip_event;

`ifndef BXM_GL_SPAD
  for (genvar bank = 0; bank < LANES; bank++) begin : g_flip
    always @(flip_event) begin
      if (flip_bank == bank) dut.u_spad.g_bank[bank].u_ram.flip_bit(flip_word, flip_bit);
    end
  end
`else
  always @(flip_event) fail("no scratchpad bank wrappers in the bxm_spad netlist");
`endif

  // Double-bit flips over a run of words of one bank, all in one step
  int   span_bank = -1;
  int   span_first;
  int   span_count;
  int   span_bit;
  event span_event;

`ifndef BXM_GL_SPAD
  for (genvar bank = 0; bank < LANES; bank++) begin : g_flip_span
    always @(span_event) begin
      if (span_bank == bank)
        for (int w = span_first; w < span_first + span_count; w++)
          dut.u_spad.g_bank[bank].u_ram.flip_bit(w, span_bit);
    end
  end
`else
  always @(span_event) fail("no scratchpad bank wrappers in the bxm_spad netlist");
`endif

  // ==========================================================================
  // Bit flips ahead of a watched scratchpad read
  // ==========================================================================
  localparam int LP_W = `BXM_LP_W;
  localparam int ROW_W = `BXM_SPAD_ROW_W;
  localparam int LOGN_W = `BXM_LOGN_CODE_W;

  // Error log fields of ECC_ULOG and ECC_CLOG
  localparam int LOG_BANK = 16;
  localparam int LOG_REQ = 24;
  localparam int LOG_JOB = 27;
  localparam int LOG_VALID = 31;

  typedef struct {
    int     requester;
    int     bank;
    int     word;
    bit     job;
    longint grant_cycle;
    longint data_cycle;
  } read_flip_t;

  read_flip_t read_flips      [string];
  int         read_flip_bank = -1;
  int         read_flip_word;
  int         read_flip_bits  [$];
  event       read_flip_event;

`ifndef BXM_GL_SPAD
  for (genvar bank = 0; bank < LANES; bank++) begin : g_read_flip
    always @(read_flip_event) begin
      if (read_flip_bank == bank)
        foreach (read_flip_bits[k])
          dut.u_spad.g_bank[bank].u_ram.flip_bit(read_flip_word, read_flip_bits[k]);
    end
  end
`else
  always @(read_flip_event) fail("no scratchpad bank wrappers in the bxm_spad netlist");
`endif

  // Bank and word that hold one lane of a request
  function automatic void lane_place(input int lp, input int row, input bit mode,
                                     input int logn_code, input int lane, output int bank,
                                     output int word);
    longint n = 64'd4096 << logn_code;
    longint group = logn_code == 0 ? 64 : 128;
    longint rows_per_group = n / group / LANES;
    longint coefficient;

    if (mode == `BXM_SPAD_STRIDE)
      coefficient = ((longint'(row) % rows_per_group) * LANES + lane) * group +
          longint'(row) / rows_per_group;
    else coefficient = longint'(row) * LANES + lane;
    bank = int'((coefficient / group + coefficient % group) % LANES);
    word = int'(longint'(lp) * n / LANES + coefficient / LANES);
  endfunction

  function automatic logic [31:0] read_flip_log(input read_flip_t flip);
    logic [31:0] log = '0;
    log[14:0]           = 15'(flip.word);
    log[LOG_BANK+:6]    = 6'(flip.bank);
    log[LOG_REQ+:3]     = 3'(flip.requester);
    log[LOG_JOB]        = flip.job;
    log[LOG_VALID]      = 1'b1;
    return log;
  endfunction

  // The request is sampled between edges, so the flip lands before the
  // grant and the bank is read after it
  task automatic spad_read_flip(input string name, input int requester, input int lane,
                                input longint limit, input int bits[$]);
    read_flip_t flip;
    longint     start = now();
    int         lp;
    int         row;
    int         logn_code;
    bit         mode;

    forever begin
      @(negedge clk);
      if (!rst && dut.sp_req_valid[requester] && !dut.sp_req_write[requester]) break;
      if (now() - start > limit)
        fail($sformatf("no read by requester %0d within %0d cycles", requester, limit));
    end

    lp        = int'(dut.sp_req_lp[requester*LP_W+:LP_W]);
    row       = int'(dut.sp_req_row[requester*ROW_W+:ROW_W]);
    mode      = dut.sp_req_mode[requester];
    logn_code = int'(dut.sp_req_logn[requester*LOGN_W+:LOGN_W]);
    flip.requester = requester;
    flip.job = dut.sp_req_job[requester];
    lane_place(lp, row, mode, logn_code, lane, flip.bank, flip.word);

    read_flip_bank = flip.bank;
    read_flip_word = flip.word;
    read_flip_bits = bits;
    ->read_flip_event;

    while (!dut.sp_req_ready[requester]) @(negedge clk);
    flip.grant_cycle = now();
    flip.data_cycle  = flip.grant_cycle + `BXM_SPAD_RD_LAT;
    @(posedge clk);
    read_flips[name] = flip;
    $display("cycle %0d: %0d bits flipped in bank %0d word %0d ahead of a read by requester %0d (LP %0d, %s %0d, lane %0d, logn code %0d, job %0d), grant at cycle %0d",
             now(), bits.size(), flip.bank, flip.word, requester, lp,
             mode == `BXM_SPAD_STRIDE ? "stride row" : "row", row, lane, logn_code, flip.job,
             flip.grant_cycle);
  endtask

  // ==========================================================================
  // Run state
  // ==========================================================================
  string           case_dir;
  string           script_path;
  int              line_number = 0;
  longint          max_cycles = DEFAULT_MAX_CYCLES;
  longint          max_job_cycles = 0;
  longint unsigned watch_addr                      [string];
  bit              watch_on_b                      [string];
  int              commands = 0;
  int              jobs_measured = 0;
  int              cpl_rules_checked = 0;
  int              cpl_rules_measured = 0;
  int              cpl_rules_writes                [    $];
  int              cpl_rules_bodies                [    $];
  int              cpl_rules_counted               [    $];
  longint          worst_job_cycles = 0;

  // Ring registers as last written by the host, for the latency report
  longint unsigned ring_base                       [RINGS];
  longint unsigned ring_cq                         [RINGS];
  int              ring_size_log2                  [RINGS];
  int              ring_tail                       [RINGS];
  longint          ring_issued                     [RINGS];
  longint          doorbell_cycle                  [RINGS]  [longint];
  longint unsigned result_header                   [RINGS]  [longint];
  longint unsigned result_end                      [RINGS]  [longint];

  function automatic longint now();
    return longint'(u_mem.cycle);
  endfunction

  function automatic void clear_rings();
    for (int r = 0; r < RINGS; r++) begin
      ring_base[r]      = 0;
      ring_cq[r]        = 0;
      ring_size_log2[r] = 0;
      ring_tail[r]      = 0;
      ring_issued[r]    = 0;
      doorbell_cycle[r].delete();
      result_header[r].delete();
      result_end[r].delete();
    end
    u_mem.body_guards.delete();
  endfunction

  // ==========================================================================
  // Script parsing helpers
  // ==========================================================================
  function automatic void fail(input string reason);
    $fatal(1, "%s line %0d: %s", script_path, line_number, reason);
  endfunction

  function automatic void split(input string line, ref string words[$]);
    string word = "";
    words.delete();
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == 8'h0D) begin
        if (word.len() != 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(line[i])};
      end
    end
    if (word.len() != 0) words.push_back(word);
  endfunction

  function automatic longint unsigned hex(input string text);
    longint unsigned value;
    if (text.len() > 2 && text.substr(0, 1) == "0x") text = text.substr(2, text.len() - 1);
    if ($sscanf(text, "%h", value) != 1) fail($sformatf("bad hex number %s", text));
    return value;
  endfunction

  function automatic longint dec(input string text);
    longint value;
    if ($sscanf(text, "%d", value) != 1) fail($sformatf("bad decimal number %s", text));
    return value;
  endfunction

  function automatic void need(ref string words[$], input int count);
    if (words.size() != count + 1) fail($sformatf("%s takes %0d arguments", words[0], count));
  endfunction

  function automatic string case_file(input string name);
    return (name.len() != 0 && name[0] == "/") ? name : {case_dir, "/", name};
  endfunction

  // ==========================================================================
  // Host register access
  // ==========================================================================
  // Software reset request, its cycle once the write is accepted
  bit     srst_armed = 1'b0;
  longint srst_request = -1;

  // Note the ring registers on the way, so completions can be matched to doorbells
  task automatic host_write(input longint unsigned addr, input longint unsigned data);
    int ring;
    int offset;
    int advance;

    // A second request while one drains keeps the first request's check
    if (addr == `BXM_REG_CTRL && data[`BXM_CTRL_SOFT_RESET] && !srst_armed) arm_soft_reset();
    u_lite.write(LITE_AW'(addr), LITE_DW'(data));

    // Jobs killed by a software reset never complete
    if (addr == `BXM_REG_CTRL && data[`BXM_CTRL_SOFT_RESET]) begin
      if (srst_request < 0) srst_request = u_lite.write_accept_cycle;
      clear_rings();
    end

    if (addr >= `BXM_REG_RING_BASE && addr < `BXM_REG_RING_BASE + RINGS * `BXM_REG_RING_STRIDE) begin
      ring   = int'((addr - `BXM_REG_RING_BASE) / `BXM_REG_RING_STRIDE);
      offset = int'((addr - `BXM_REG_RING_BASE) % `BXM_REG_RING_STRIDE);
      case (offset)
        `BXM_RING_BASE_LO:   ring_base[ring][31:0] = data[31:0];
        `BXM_RING_BASE_HI:   ring_base[ring][63:32] = data[31:0];
        `BXM_RING_CQ_LO:     ring_cq[ring][31:0] = data[31:0];
        `BXM_RING_CQ_HI:     ring_cq[ring][63:32] = data[31:0];
        `BXM_RING_SIZE_LOG2: ring_size_log2[ring] = int'(data[4:0]);
        `BXM_RING_TAIL: begin
          advance = int'((data - longint'(ring_tail[ring])) & ((64'd1 << ring_size_log2[ring]) - 1));
          for (int k = 0; k < advance; k++) begin
            doorbell_cycle[ring][ring_issued[ring]+k] = u_lite.write_accept_cycle;
            guard_result(ring, ring_issued[ring] + k);
          end
          ring_issued[ring] += advance;
          ring_tail[ring] = int'(data);
        end
        default:             ;
      endcase
    end
  endtask

  // Guard the result body of a posted command, so no body write can land
  // under a header that is still valid
  function automatic void guard_result(input int ring, input longint index);
    longint unsigned        size = 64'd1 << ring_size_log2[ring];
    longint unsigned        command = ring_base[ring] + 64 * (longint'(index) % size);
    logic            [63:0] word0 = u_mem.peek(command);
    logic            [63:0] a_addr = u_mem.peek(command + 8 * `BXM_CMD_WORD_A);
    logic            [63:0] r_addr = u_mem.peek(command + 8 * `BXM_CMD_WORD_RES);
    logic            [63:0] a_word0 = u_mem.peek(a_addr);
    logic            [63:0] a_word1 = u_mem.peek(a_addr + 8);
    longint unsigned        limbs = longint'(a_word1[`BXM_HDR_LIMBS]);
    longint unsigned        logn = longint'(a_word0[`BXM_HDR_LOGN]);

    if (word0[`BXM_CMD_OPCODE] == `BXM_OP_MODDROP) limbs -= 1;
    if (r_addr == 0 || r_addr[5:0] != 0 || r_addr[63:40] != 0) return;
    if (a_word0[`BXM_HDR_MAGIC] != `BXM_MAGIC || logn < 12 || logn > 14 || limbs < 1 || limbs > 8)
      return;
    u_mem.guard_body(r_addr, r_addr + 64, r_addr + 64 + 16 * limbs * (64'd1 << logn), `BXM_MAGIC);
    result_header[ring][index] = r_addr;
    result_end[ring][index] = r_addr + 64 + 16 * limbs * (64'd1 << logn);
  endfunction

  // The model keeps one guard per header, so a completion must hand the guard
  // back to any open command that writes the same result
  function automatic void reguard(input longint unsigned header);
    for (int r = 0; r < RINGS; r++) begin
      foreach (result_header[r][k]) begin
        if (result_header[r][k] == header && doorbell_cycle[r].exists(k))
          u_mem.guard_body(header, header + 64, result_end[r][k], `BXM_MAGIC);
      end
    end
  endfunction

  task automatic host_read(input longint unsigned addr, output longint unsigned data);
    logic [LITE_DW-1:0] value;
    u_lite.read(LITE_AW'(addr), value);
    data = longint'(value);
  endtask

  // ==========================================================================
  // Completions
  // ==========================================================================
  // Report doorbell to completion for the oldest open command of that entry
  function automatic void report_completion(input longint unsigned addr);
    longint unsigned        size;
    longint                 index;
    longint                 written;
    logic            [63:0] word0 = u_mem.peek(addr);
    logic            [63:0] word1 = u_mem.peek(addr + 8);

    for (int r = 0; r < RINGS; r++) begin
      size = 64'd1 << ring_size_log2[r];
      if (ring_cq[r] == 0 || addr < ring_cq[r] || addr >= ring_cq[r] + 16 * size) continue;
      index = longint'((addr - ring_cq[r]) / 16);
      foreach (doorbell_cycle[r][k]) begin
        if ((k % longint'(size)) != index) continue;
        written = u_mem.write_seen(addr);
        $display(
            "job ring %0d command %0d tag %04h status %02h noise %04h t_detect %0d t_done %0d: %s %0d cycles",
            r, k, word0[`BXM_CPL_TAG], word0[`BXM_CPL_STATUS], word0[`BXM_CPL_NOISE],
            word1[`BXM_CPL_T_DETECT], word1[`BXM_CPL_T_DONE], "doorbell to completion",
            written - doorbell_cycle[r][k]);
        if (written - doorbell_cycle[r][k] > worst_job_cycles)
          worst_job_cycles = written - doorbell_cycle[r][k];
        jobs_measured++;
        doorbell_cycle[r].delete(k);
        if (result_header[r].exists(k)) begin
          u_mem.unguard_body(result_header[r][k]);
          reguard(result_header[r][k]);
          result_header[r].delete(k);
        end
        return;
      end
    end
  endfunction

  // ==========================================================================
  // Write-back order and outstanding reads, seen on the memory port
  // ==========================================================================
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int MAX_WATCHES = 16;

  typedef struct {
    string           name;
    longint unsigned header;
    longint unsigned body_end;
    longint unsigned cpl;
    int              header_open;
    int              body_open;
    int              header_writes;
    int              header_responses;
    int              body_writes;
    int              cpl_writes;
    int              header_responses_at_cpl;
    int              header_seq;
    int              control_at_header;
    int              cq_at_header;
    longint          header_done;
    int              idle_cycles;
    int              bodies_after_header;
    longint          cpl_offer_cycle;
    longint          cpl_aw_cycle;
    int              control_between;
    int              cq_between;
  } wb_watch_t;

  wb_watch_t        wb_watches       [$];
  // Per AWID in AW order: watches whose body (63:32) or header (31:0) the write touches
  logic      [63:0] write_touch      [int][$];
  int               reads_open = 0;
  int               writes_open = 0;
  bit               axi_trace = 1'b0;

  // AW handshakes so far, the control writes and completions among them,
  // the first cycle in which the address now on AW was offered, and the
  // bursts still without a response, by their AW number
  int               aw_total = 0;
  int               aw_control_total = 0;
  int               aw_cq_total = 0;
  longint           aw_offer = -1;
  int               write_seq            [int] [$];
  bit               seq_open             [int];

  // An AW that reaches a watched completion entry, as it stood at the
  // handshake. Its W strobes decide whether it wrote that entry, because
  // a completion beat may start at the entry below in the same beat.
  typedef struct {
    int     watch;
    longint offer_cycle;
    longint aw_cycle;
    int     control_between;
    int     cq_between;
    int     idle_cycles;
    int     bodies_after_header;
    int     header_open;
    int     body_open;
    int     header_responses;
    bit     hit;
  } cpl_candidate_t;

  typedef struct {
    longint unsigned addr;
    int              beats;
    cpl_candidate_t  candidates[$];
  } w_burst_t;

  typedef struct {
    logic [AXI_DW/8-1:0] strb;
    bit                  last;
  } w_beat_t;

  // Write bursts waiting for their data in AW order, and W beats taken
  // ahead of their AW
  w_burst_t w_bursts[$];
  w_beat_t  w_beats [$];

  function automatic bit in_ring_cq(input longint unsigned addr);
    for (int r = 0; r < RINGS; r++) begin
      if (ring_cq[r] != 0 && addr >= ring_cq[r] &&
          addr < ring_cq[r] + 16 * (64'd1 << ring_size_log2[r]))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A control write goes to a completion queue or to the result header of
  // a posted command
  function automatic bit is_control(input longint unsigned addr);
    if (in_ring_cq(addr)) return 1'b1;
    for (int r = 0; r < RINGS; r++)
    foreach (result_header[r][k]) if (result_header[r][k] == addr) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit overlap(input longint unsigned lo, input longint unsigned hi,
                                 input longint unsigned range_lo, input longint unsigned range_hi);
    return lo < range_hi && range_lo < hi;
  endfunction

  function automatic void wb_fail(input int w, input string reason);
    $fatal(1, "cycle %0d: write-back of %s at %010h: %s", now(), wb_watches[w].name,
           wb_watches[w].header, reason);
  endfunction

  // The totals already count this write
  function automatic void wb_address(input int id, input longint unsigned addr, input int len,
                                     input bit control);
    longint unsigned        hi = addr + longint'(len + 1) * BEAT_BYTES;
    logic            [63:0] touch = '0;
    logic            [63:0] header_word;
    w_burst_t               burst;
    cpl_candidate_t         candidate;

    burst.addr  = addr;
    burst.beats = 0;

    foreach (wb_watches[w]) begin
      if (wb_watches[w].header_writes != 0 && wb_watches[w].cpl_aw_cycle < 0 && !control)
        wb_watches[w].bodies_after_header++;

      if (overlap(addr, hi, wb_watches[w].header, wb_watches[w].header + 64)) begin
        if (wb_watches[w].body_open != 0)
          wb_fail(w, $sformatf(
                  "header write with %0d body writes unanswered", wb_watches[w].body_open));
        touch[w] = 1'b1;
        wb_watches[w].header_writes++;
        wb_watches[w].header_open++;
        wb_watches[w].header_seq          = aw_total - 1;
        wb_watches[w].control_at_header   = aw_control_total;
        wb_watches[w].cq_at_header        = aw_cq_total;
        wb_watches[w].header_done         = -1;
        wb_watches[w].idle_cycles         = 0;
        wb_watches[w].bodies_after_header = 0;
      end

      if (overlap(addr, hi, wb_watches[w].header + 64, wb_watches[w].body_end)) begin
        header_word = u_mem.peek(wb_watches[w].header);
        if (wb_watches[w].header_open != 0)
          wb_fail(w, $sformatf("body write at %010h before the header write response", addr));
        if (header_word[`BXM_HDR_MAGIC] == `BXM_MAGIC)
          wb_fail(w, $sformatf("body write at %010h under a valid header", addr));
        touch[32+w] = 1'b1;
        wb_watches[w].body_writes++;
        wb_watches[w].body_open++;
      end

      if (wb_watches[w].cpl != 0 && overlap(
              addr, hi, wb_watches[w].cpl, wb_watches[w].cpl + 16
          )) begin
        candidate.watch = w;
        candidate.offer_cycle = aw_offer;
        candidate.aw_cycle = now();
        candidate.control_between     =
            aw_control_total - int'(control) - wb_watches[w].control_at_header;
        candidate.cq_between = aw_cq_total - 1 - wb_watches[w].cq_at_header;
        candidate.idle_cycles = wb_watches[w].idle_cycles;
        candidate.bodies_after_header = wb_watches[w].bodies_after_header;
        candidate.header_open = wb_watches[w].header_open;
        candidate.body_open = wb_watches[w].body_open;
        candidate.header_responses = wb_watches[w].header_responses;
        candidate.hit = 1'b0;
        burst.candidates.push_back(candidate);
      end
    end
    write_touch[id].push_back(touch);
    w_bursts.push_back(burst);
  endfunction

  // The completion write of a watch, once its strobes show it
  function automatic void wb_completion(input cpl_candidate_t candidate);
    int w = candidate.watch;
    if (candidate.header_open != 0 || candidate.body_open != 0)
      wb_fail(w, $sformatf(
              "completion write with %0d header and %0d body writes unanswered",
              candidate.header_open,
              candidate.body_open
              ));
    if (wb_watches[w].cpl_writes == 0) begin
      wb_watches[w].cpl_offer_cycle     = candidate.offer_cycle;
      wb_watches[w].cpl_aw_cycle        = candidate.aw_cycle;
      wb_watches[w].control_between     = candidate.control_between;
      wb_watches[w].cq_between          = candidate.cq_between;
      wb_watches[w].idle_cycles         = candidate.idle_cycles;
      wb_watches[w].bodies_after_header = candidate.bodies_after_header;
    end
    wb_watches[w].cpl_writes++;
    wb_watches[w].header_responses_at_cpl = candidate.header_responses;
  endfunction

  // W beats follow AW order. A candidate whose burst ends without a strobe
  // on its entry belonged to a neighbouring entry and is dropped.
  function automatic void wb_data();
    w_beat_t         beat;
    longint unsigned beat_lo;
    longint unsigned offset;
    int              w;

    while (w_beats.size() != 0 && w_bursts.size() != 0) begin
      beat = w_beats.pop_front();
      beat_lo = (w_bursts[0].addr & ~longint'(BEAT_BYTES - 1)) +
          longint'(w_bursts[0].beats) * BEAT_BYTES;
      foreach (w_bursts[0].candidates[c]) begin
        w = w_bursts[0].candidates[c].watch;
        if (wb_watches[w].cpl >= beat_lo && wb_watches[w].cpl < beat_lo + BEAT_BYTES) begin
          offset = wb_watches[w].cpl - beat_lo;
          if (beat.strb[offset+:16] != '0) w_bursts[0].candidates[c].hit = 1'b1;
        end
      end
      w_bursts[0].beats++;
      if (beat.last) begin
        foreach (w_bursts[0].candidates[c])
        if (w_bursts[0].candidates[c].hit) wb_completion(w_bursts[0].candidates[c]);
        void'(w_bursts.pop_front());
      end
    end
  endfunction

  function automatic void wb_response(input int id);
    logic [63:0] touch;
    if (!write_touch.exists(id) || write_touch[id].size() == 0) return;
    touch = write_touch[id].pop_front();
    foreach (wb_watches[w]) begin
      if (touch[w]) begin
        wb_watches[w].header_open--;
        wb_watches[w].header_responses++;
      end
      if (touch[32+w]) wb_watches[w].body_open--;
    end
  endfunction

  // t_H of the completion rules at the ports: the header and every write
  // issued before it have their responses. From then on the cycles with no
  // write offered and none outstanding are counted.
  function automatic void wb_cycle();
    int first;
    bit any_open;
    bit earlier_open;

    any_open = seq_open.first(first) != 0;
    foreach (wb_watches[w]) begin
      if (wb_watches[w].header_writes == 0 || wb_watches[w].cpl_aw_cycle >= 0) continue;
      earlier_open = any_open && first <= wb_watches[w].header_seq;
      if (wb_watches[w].header_done < 0 && wb_watches[w].header_open == 0 && !earlier_open)
        wb_watches[w].header_done = now();
      if (wb_watches[w].header_done >= 0 && !m_awvalid && !m_wvalid && writes_open == 0)
        wb_watches[w].idle_cycles++;
    end
  endfunction

  // Addresses are taken ahead of responses of the same cycle, because a
  // request in the cycle of a response was issued before that response
  always @(posedge clk) begin
    int seq;
    bit control;

    if (rst) begin
      write_touch.delete();
      write_seq.delete();
      seq_open.delete();
      w_bursts.delete();
      w_beats.delete();
      reads_open  = 0;
      writes_open = 0;
      aw_offer    = -1;
      foreach (wb_watches[w]) begin
        wb_watches[w].header_open = 0;
        wb_watches[w].body_open   = 0;
      end
    end else begin
      if (axi_trace) trace_handshakes();
      if (m_awvalid && aw_offer < 0) aw_offer = now();
      if (m_awvalid && m_awready) begin
        control = is_control(longint'(m_awaddr));
        write_seq[int'(m_awid)].push_back(aw_total);
        seq_open[aw_total] = 1'b1;
        aw_total++;
        if (control) aw_control_total++;
        if (in_ring_cq(longint'(m_awaddr))) aw_cq_total++;
        wb_address(int'(m_awid), longint'(m_awaddr), int'(m_awlen), control);
        writes_open++;
        aw_offer = -1;
      end
      if (m_wvalid && m_wready) begin
        w_beats.push_back('{strb: m_wstrb, last: m_wlast});
        wb_data();
      end else if (m_awvalid && m_awready) begin
        wb_data();
      end
      if (m_bvalid && m_bready) begin
        wb_response(int'(m_bid));
        if (write_seq.exists(int'(m_bid)) && write_seq[int'(m_bid)].size() != 0) begin
          seq = write_seq[int'(m_bid)].pop_front();
          seq_open.delete(seq);
        end
        writes_open--;
      end
      wb_cycle();
      if (m_arvalid && m_arready) reads_open++;
      if (m_rvalid && m_rready && m_rlast) reads_open--;
    end
  end

  // Bursts outstanding per cycle, sampled between edges, for the count at a
  // software reset request
  localparam int HISTORY = 64;

  int reads_history[HISTORY];
  int reset_reads = -1;

  always @(negedge clk) reads_history[now()%HISTORY] = reads_open;

  function automatic int reads_at(input longint cycle);
    int at = reads_history[cycle%HISTORY];
    int next = reads_history[(cycle+1)%HISTORY];
    return at < next ? at : next;
  endfunction

  function automatic void trace_handshakes();
    if (m_arvalid && m_arready)
      $display("%0d AR id %0d addr %010h len %0d", now(), m_arid, m_araddr, m_arlen);
    if (m_rvalid && m_rready && (m_rlast || m_rresp != 2'b00))
      $display("%0d R  id %0d resp %0d last %0d", now(), m_rid, m_rresp, m_rlast);
    if (m_awvalid && m_awready)
      $display("%0d AW id %0d addr %010h len %0d", now(), m_awid, m_awaddr, m_awlen);
    if (m_bvalid && m_bready) $display("%0d B  id %0d resp %0d", now(), m_bid, m_bresp);
  endfunction

  // Register port, every cycle with a valid high, as valid and ready per channel
  always @(posedge clk) begin
    if (axi_trace && !rst && (s_awvalid || s_wvalid || s_bvalid || s_arvalid || s_rvalid))
      $display(
          "%0d lite aw %b%b %04h w %b%b %08h b %b%b ar %b%b %04h r %b%b %08h",
          now(),
          s_awvalid,
          s_awready,
          s_awaddr,
          s_wvalid,
          s_wready,
          s_wdata,
          s_bvalid,
          s_bready,
          s_arvalid,
          s_arready,
          s_araddr,
          s_rvalid,
          s_rready,
          s_rdata
      );
  end

  function automatic int wb_find(input string name);
    foreach (wb_watches[w]) if (wb_watches[w].name == name) return w;
    return -1;
  endfunction

  // ==========================================================================
  // Resets with an access in the first cycle after
  // ==========================================================================
  // Units' reset as seen at bxm_cmd, driven by the probe bound below
  logic unit_rst;

  always @(unit_rst) if (axi_trace) $display("%0d unit reset %b", now(), unit_rst);

  int unit_rst_falls = 0;

  always @(negedge unit_rst) unit_rst_falls++;

  bind bxm_cmd bxm_tb_reset_probe u_tb_reset_probe (.rst(rst));

  // Pin reset as sampled at the last edge, and the cycle of that edge
  bit     rst_sampled = 1'b1;
  longint pin_reset_last = 0;
  int     soft_clears = 0;

  always @(posedge clk) begin
    rst_sampled = rst;
    if (rst) pin_reset_last = now();
  end

  // A units' reset that falls with the pin low and away from a pin reset
  // ends the clear step of a software reset
  always @(negedge unit_rst) if (!rst && now() - pin_reset_last > 2) soft_clears++;

  // No transfer may meet logic in reset, and the clear finds no burst open.
  // Sampled between edges, after the bookkeeping of the last edge.
  always @(negedge clk) begin
    if (!rst && unit_rst) begin
      if (m_arvalid || m_awvalid || m_wvalid)
        fail($sformatf("AXI4 valid raised while the units are in reset (AR %b, AW %b, W %b)",
                       m_arvalid, m_awvalid, m_wvalid));
      if (reads_open != 0 || writes_open != 0)
        fail($sformatf("%0d read and %0d write bursts open while the units are in reset",
                       reads_open, writes_open));
    end
    if (!rst && rst_sampled) begin
      if (m_arvalid || m_awvalid || m_wvalid || s_bvalid || s_rvalid)
        fail($sformatf(
             "valid raised in the first cycle after reset (AR %b, AW %b, W %b, lite B %b, lite R %b)",
             m_arvalid, m_awvalid, m_wvalid, s_bvalid, s_rvalid));
    end
  end

  // ==========================================================================
  // Software reset drain
  // ==========================================================================
  // Clear after the last response, interface specification section 9.2
  localparam int SOFT_RESET_SETTLE = 500;
  // A burst granted before SOFT_RESET reaches bxm_dma shows by this cycle
  localparam int SOFT_RESET_STOP = 2;

  typedef struct {
    longint          shown;
    bit              write;
    int              id;
    longint unsigned addr;
  } burst_t;

  longint unsigned srst_cq_lo                      [RINGS];
  longint unsigned srst_cq_hi                      [RINGS];
  burst_t          srst_bursts                     [$];
  longint          ar_shown = -1;
  longint          aw_shown = -1;
  longint          last_response = -1;
  int              srst_clears = 0;

  // The completion queues are kept before clear_rings drops them
  function automatic void arm_soft_reset();
    for (int r = 0; r < RINGS; r++) begin
      srst_cq_lo[r] = ring_cq[r] & ~longint'(BEAT_BYTES - 1);
      srst_cq_hi[r] = ring_cq[r] == 0 ? 0 : ring_cq[r] + 16 * (64'd1 << ring_size_log2[r]);
    end
    srst_bursts.delete();
    srst_request = -1;
    srst_clears  = soft_clears;
    srst_armed   = 1'b1;
  endfunction

  function automatic bit in_cq(input longint unsigned addr);
    for (int r = 0; r < RINGS; r++) if (addr >= srst_cq_lo[r] && addr < srst_cq_hi[r]) return 1'b1;
    return 1'b0;
  endfunction

  // Each burst is stamped with the first cycle its address was offered
  always @(posedge clk) begin
    if (rst) begin
      ar_shown   = -1;
      aw_shown   = -1;
      srst_bursts.delete();
    end else begin
      if (m_arvalid && ar_shown < 0) ar_shown = now();
      if (m_awvalid && aw_shown < 0) aw_shown = now();
      if (m_arvalid && m_arready) begin
        if (srst_armed) srst_bursts.push_back('{ar_shown, 1'b0, int'(m_arid), longint'(m_araddr)});
        ar_shown = -1;
      end
      if (m_awvalid && m_awready) begin
        if (srst_armed) srst_bursts.push_back('{aw_shown, 1'b1, int'(m_awid), longint'(m_awaddr)});
        aw_shown = -1;
      end
      if ((m_rvalid && m_rready && m_rlast) || (m_bvalid && m_bready)) last_response = now();
    end
  end

  task automatic check_soft_reset(input longint clear);
    int     fetches = 0;
    int     completions = 0;
    longint settle;

    wait (srst_request >= 0);
    foreach (srst_bursts[b]) begin
      if (srst_bursts[b].shown <= srst_request + SOFT_RESET_STOP || srst_bursts[b].shown >= clear)
        continue;
      if (!srst_bursts[b].write && srst_bursts[b].id >= 28 && srst_bursts[b].id <= 29) fetches++;
      else if (srst_bursts[b].write && in_cq(srst_bursts[b].addr)) completions++;
      else
        fail($sformatf(
             "%s burst ID %0d at %010h offered %0d cycles after the software reset request",
             srst_bursts[b].write ? "write" : "read", srst_bursts[b].id, srst_bursts[b].addr,
             srst_bursts[b].shown - srst_request));
    end
    if (fetches > 1) fail($sformatf("%0d command fetches after the software reset request", fetches));

    settle = clear - (last_response > srst_request ? last_response : srst_request);
    $display(
        "software reset: clear %0d cycles after the request and %0d after the last response, then %0d fetch and %0d completion bursts",
        clear - srst_request, settle, fetches, completions);
    if (settle > SOFT_RESET_SETTLE)
      fail($sformatf(
           "software reset cleared %0d cycles after the last response, limit %0d",
           settle,
           SOFT_RESET_SETTLE
           ));
    srst_armed = 1'b0;
  endtask

  always @(negedge unit_rst)
    if (srst_armed && !rst && now() - pin_reset_last > 2) check_soft_reset(now());

  // Write, and optionally read, with no master delay so that both are
  // presented in the current cycle
  task automatic first_cycle_access(ref string words[$], input int first);
    longint unsigned    addr = hex(words[first]);
    longint unsigned    data = hex(words[first+1]);
    longint unsigned    read_addr;
    longint unsigned    expected;
    longint unsigned    mask;
    logic [LITE_DW-1:0] value;

    u_lite.set_delays(0, 1'b0);
    if (words.size() == first + 2) begin
      host_write(addr, data);
    end else begin
      read_addr = hex(words[first+2]);
      expected  = hex(words[first+3]);
      mask      = hex(words[first+4]);
      fork
        host_write(addr, data);
        u_lite.read(LITE_AW'(read_addr), value);
      join
      if ((longint'(value) & mask) != (expected & mask))
        fail($sformatf(
             "register %04h read %08h in the first cycle after reset, expected %08h under mask %08h",
             read_addr,
             value,
             expected,
             mask
             ));
    end
    u_lite.set_delays(2, 1'b1);
  endtask

  // ==========================================================================
  // Script commands
  // ==========================================================================
  task automatic run_command(ref string words[$]);
    string                  op = words[0];
    longint unsigned        addr;
    longint unsigned        data;
    longint unsigned        mask;
    longint unsigned        value;
    longint                 limit;
    longint                 start;
    longint                 event_cycle;
    longint                 done_cycle;
    int                     mismatches;
    logic            [63:0] word0;
    int                     falls;

    case (op)
      "write": begin
        need(words, 2);
        host_write(hex(words[1]), hex(words[2]));
      end

      "read": begin
        need(words, 3);
        addr = hex(words[1]);
        data = hex(words[2]);
        mask = hex(words[3]);
        host_read(addr, value);
        if ((value & mask) != (data & mask))
          fail($sformatf(
               "register %04h read %08h, expected %08h under mask %08h", addr, value, data, mask));
      end

      "poll": begin
        need(words, 4);
        addr  = hex(words[1]);
        data  = hex(words[2]);
        mask  = hex(words[3]);
        limit = dec(words[4]);
        start = now();
        forever begin
          host_read(addr, value);
          if ((value & mask) == (data & mask)) break;
          if (now() - start > limit)
            fail($sformatf(
                 "register %04h still %08h after %0d cycles, waiting for %08h under mask %08h",
                 addr,
                 value,
                 limit,
                 data,
                 mask
                 ));
        end
      end

      "wait_cpl": begin
        need(words, 3);
        addr  = hex(words[1]);
        data  = hex(words[2]);
        limit = dec(words[3]);
        start = now();
        forever begin
          word0 = u_mem.peek(addr);
          if (word0[`BXM_CPL_PHASE] == data[0]) break;
          if (now() - start > limit)
            fail($sformatf("no completion at %010h within %0d cycles", addr, limit));
          @(posedge clk);
        end
        report_completion(addr);
      end

      "expect_cpl": begin
        need(words, 4);
        addr  = hex(words[1]);
        word0 = u_mem.peek(addr);
        if (words[2] != "-" && word0[`BXM_CPL_TAG] != 16'(hex(words[2])))
          fail($sformatf(
               "completion %010h tag %04h, expected %s", addr, word0[`BXM_CPL_TAG], words[2]));
        if (words[3] != "-" && word0[`BXM_CPL_STATUS] != 8'(hex(words[3])))
          fail($sformatf(
               "completion %010h status %02h, expected %s", addr, word0[`BXM_CPL_STATUS], words[3]
               ));
        if (words[4] != "-" && word0[`BXM_CPL_NOISE] != 16'(hex(words[4])))
          fail($sformatf(
               "completion %010h noise %04h, expected %s", addr, word0[`BXM_CPL_NOISE], words[4]));
      end

      "expect_mem": begin
        need(words, 1);
        u_mem.compare_hex(case_file(words[1]), mismatches);
        if (mismatches != 0) fail($sformatf("%0d words differ from %s", mismatches, words[1]));
      end

      "expect_irq": begin
        need(words, 2);
        mask = hex(words[1]);
        data = hex(words[2]);
        if ((longint'(irq) & mask) != (data & mask))
          fail($sformatf("irq %h, expected %h under mask %h", irq, data, mask));
      end

      "latency": begin
        need(words, 2);
        u_mem.set_latency(int'(dec(words[1])), int'(dec(words[2])));
      end

      "reorder": begin
        need(words, 1);
        u_mem.set_reorder(dec(words[1]) != 0);
      end

      "backpressure": begin
        need(words, 1);
        u_mem.set_backpressure(int'(dec(words[1])));
      end

      "stall": begin
        need(words, 2);
        u_mem.set_stall(words[1], int'(dec(words[2])));
      end

      "write_latency": begin
        need(words, 2);
        u_mem.set_write_latency(int'(dec(words[1])), int'(dec(words[2])));
      end

      "error_window": begin
        need(words, 4);
        u_mem.add_error_window(hex(words[1]), hex(words[2]), words[3], words[4]);
      end

      "error_clear": begin
        need(words, 0);
        u_mem.clear_error_windows();
      end

      "latency_window": begin
        need(words, 4);
        u_mem.add_latency_window(hex(words[1]), hex(words[2]), int'(dec(words[3])),
                                 int'(dec(words[4])));
      end

      "latency_clear": begin
        need(words, 0);
        u_mem.clear_latency_windows();
      end

      "ecc_flip": begin
        need(words, 3);
        flip_bank = int'(dec(words[1]));
        flip_word = int'(dec(words[2]));
        flip_bit  = int'(dec(words[3]));
        if (flip_bank < 0 || flip_bank >= LANES)
          fail($sformatf("no scratchpad bank %0d", flip_bank));
        ->flip_event;
        @(posedge clk);
        flip_bank = -1;
      end

      "watch": begin
        need(words, 2);
        watch_addr[words[1]] = hex(words[2]);
        watch_on_b[words[1]] = 1'b0;
        u_mem.watch_read(watch_addr[words[1]]);
      end

      "watch_b": begin
        need(words, 2);
        watch_addr[words[1]] = hex(words[2]);
        watch_on_b[words[1]] = 1'b1;
        u_mem.watch_b(watch_addr[words[1]]);
      end

      "bound": begin
        need(words, 3);
        if (!watch_addr.exists(words[1]) && !read_flips.exists(words[1]))
          fail($sformatf("no watch named %s", words[1]));
        addr = hex(words[2]);
        limit = dec(words[3]);
        event_cycle = watch_on_b[words[1]] ? u_mem.b_seen(watch_addr[words[1]]) :
            u_mem.read_seen(watch_addr[words[1]]);
        if (read_flips.exists(words[1])) event_cycle = read_flips[words[1]].data_cycle;
        done_cycle = u_mem.write_seen(addr);
        if (event_cycle < 0)
          fail($sformatf("watched byte of %s was never read or answered", words[1]));
        if (done_cycle < event_cycle)
          fail($sformatf("completion %010h not written after event %s", addr, words[1]));
        $display("bound %s: completion %0d cycles after the event, limit %0d", words[1],
                 done_cycle - event_cycle, limit);
        if (done_cycle - event_cycle > limit)
          fail(
              $sformatf(
              "completion %0d cycles after %s, limit %0d", done_cycle - event_cycle, words[1], limit
              ));
      end

      "cycles": begin
        need(words, 1);
        repeat (dec(words[1])) @(posedge clk);
      end

      // A pin reset drops the drain check here rather than on its edges, so
      // a software reset requested in the first cycle after it stays armed
      "reset": begin
        need(words, 1);
        reset_reads = reads_open;
        srst_armed  = 1'b0;
        rst <= 1'b1;
        repeat (dec(words[1])) @(posedge clk);
        clear_rings();
        rst <= 1'b0;
      end

      "reset_then_write": begin
        if (words.size() != 4 && words.size() != 7)
          fail("reset_then_write takes N ADDR DATA [RADDR RDATA RMASK]");
        reset_reads = reads_open;
        srst_armed  = 1'b0;
        rst <= 1'b1;
        repeat (dec(words[1])) @(posedge clk);
        clear_rings();
        rst <= 1'b0;
        first_cycle_access(words, 2);
      end

      "soft_reset_then_write": begin
        if (words.size() != 4 && words.size() != 7)
          fail("soft_reset_then_write takes TIMEOUT ADDR DATA [RADDR RDATA RMASK]");
        limit = dec(words[1]);
        falls = unit_rst_falls;
        u_lite.set_delays(0, 1'b0);
        host_write(`BXM_REG_CTRL, 64'd1 << `BXM_CTRL_SOFT_RESET);
        u_lite.set_delays(2, 1'b1);
        reset_reads = reads_at(u_lite.write_accept_cycle);
        if (unit_rst_falls != falls) fail("software reset ended before its write was answered");
        start = now();
        while (unit_rst_falls == falls && now() - start <= limit) @(unit_rst_falls or posedge clk);
        if (unit_rst_falls == falls)
          fail($sformatf("software reset did not clear the units within %0d cycles", limit));
        $display("software reset cleared the units %0d cycles after the request", now() - start);
        first_cycle_access(words, 2);
      end

      "clear_then_write": begin
        if (words.size() != 4 && words.size() != 7)
          fail("clear_then_write takes TIMEOUT ADDR DATA [R D M]");
        if (!srst_armed) fail("clear_then_write with no software reset requested");
        limit = dec(words[1]);
        falls = srst_clears;
        if (soft_clears != falls) fail("software reset ended before clear_then_write");
        start = now();
        while (soft_clears == falls && now() - start <= limit) @(soft_clears or posedge clk);
        if (soft_clears == falls)
          fail($sformatf("software reset did not clear the units within %0d cycles", limit));
        $display("software reset cleared the units %0d cycles after the request",
                 now() - srst_request);
        first_cycle_access(words, 2);
      end

      "expect_soft_clears": begin
        need(words, 1);
        $display("%0d software reset clears so far", soft_clears);
        if (soft_clears != int'(dec(words[1])))
          fail($sformatf("%0d software reset clears, expected %s", soft_clears, words[1]));
      end

      "expect_reads": begin
        need(words, 1);
        $display("%0d read bursts and %0d write bursts outstanding", reads_open, writes_open);
        if (reads_open < int'(dec(words[1])))
          fail($sformatf("%0d read bursts outstanding, expected at least %s", reads_open, words[1]
               ));
      end

      "wb_watch": begin
        wb_watch_t watch;
        int        w;
        need(words, 4);
        watch.name = words[1];
        watch.header = hex(words[2]);
        watch.body_end = hex(words[3]);
        watch.cpl = hex(words[4]);
        watch.header_done = -1;
        watch.cpl_offer_cycle = -1;
        watch.cpl_aw_cycle = -1;
        w = wb_find(words[1]);
        if (w >= 0) wb_watches[w] = watch;
        else if (wb_watches.size() == MAX_WATCHES) fail("too many write-back watches");
        else wb_watches.push_back(watch);
      end

      "wb_expect": begin
        int w;
        int count;
        need(words, 2);
        w = wb_find(words[1]);
        if (w < 0) fail($sformatf("no write-back watch named %s", words[1]));
        count = int'(dec(words[2]));
        $display(
            "write-back %s: %0d header and %0d body writes, %0d completion writes, %0d header responses before the completion",
            words[1], wb_watches[w].header_writes, wb_watches[w].body_writes,
            wb_watches[w].cpl_writes, wb_watches[w].header_responses_at_cpl);
        if (wb_watches[w].header_open != 0 || wb_watches[w].body_open != 0)
          fail($sformatf("write-back %s has writes unanswered", words[1]));
        if (count == 0 && wb_watches[w].header_writes + wb_watches[w].body_writes != 0)
          fail($sformatf("write-back %s: result range written by an aborted job", words[1]));
        if (count != 0 && wb_watches[w].header_writes != 2 * count)
          fail($sformatf(
               "write-back %s: %0d header writes, expected %0d",
               words[1],
               wb_watches[w].header_writes,
               2 * count
               ));
        if (count != 0 && wb_watches[w].body_writes < count)
          fail($sformatf("write-back %s: no body write", words[1]));
        if (count != 0 && wb_watches[w].cpl != 0 &&
            wb_watches[w].header_responses_at_cpl != 2 * count)
          fail($sformatf(
               "write-back %s: completion written after %0d header responses",
               words[1],
               wb_watches[w].header_responses_at_cpl
               ));
      end

      "order": begin
        longint first_cycle;
        longint second_cycle;
        need(words, 2);
        if (!watch_addr.exists(words[1]) || !watch_addr.exists(words[2]))
          fail("order needs two watched reads");
        first_cycle  = u_mem.read_seen(watch_addr[words[1]]);
        second_cycle = u_mem.read_seen(watch_addr[words[2]]);
        $display("read %s at cycle %0d, read %s at cycle %0d", words[1], first_cycle, words[2],
                 second_cycle);
        if (first_cycle < 0 || second_cycle < 0)
          fail($sformatf("read %s or %s never seen", words[1], words[2]));
        if (second_cycle <= first_cycle)
          fail($sformatf(
               "%s read at cycle %0d, not after %s at cycle %0d",
               words[2],
               second_cycle,
               words[1],
               first_cycle
               ));
      end

      "load", "ecc_flip_span", "cpl_near", "cpl_order", "max_cycles": run_stream_command(words);

      "held_write", "held_write_count", "wait_cpl_entry": run_register_command(words);

      default: begin
        bit known;
        corner_command(words, known);
        if (!known) timing_command(words, known);
        if (!known) fail($sformatf("unknown command %s", op));
      end
    endcase
  endtask

  // ==========================================================================
  // Stream commands: memory loads between jobs, bank flips, completion gaps
  // ==========================================================================
  task automatic run_stream_command(ref string words[$]);
    longint unsigned addr;
    longint          limit;
    longint          done_cycle;
    longint          other_cycle;
    longint          gap;
    longint          best = -1;

    case (words[0])
      "load": begin
        need(words, 1);
        u_mem.load_hex(case_file(words[1]));
      end

      "ecc_flip_span": begin
        need(words, 4);
        span_bank  = int'(dec(words[1]));
        span_first = int'(dec(words[2]));
        span_count = int'(dec(words[3]));
        span_bit   = int'(dec(words[4]));
        if (span_bank < 0 || span_bank >= LANES)
          fail($sformatf("no scratchpad bank %0d", span_bank));
        if (span_first < 0 || span_count < 1 || span_first + span_count > SPAD_DEPTH)
          fail($sformatf("words %0d to %0d outside the bank", span_first,
                         span_first + span_count - 1));
        ->span_event;
        @(posedge clk);
        span_bank = -1;
      end

      // The W beat of completion CPL lies within CYCLES of one of the others
      "cpl_near": begin
        if (words.size() < 4) fail("cpl_near takes CPL CYCLES CPL1 [CPL2 ...]");
        addr = hex(words[1]);
        limit = dec(words[2]);
        done_cycle = u_mem.write_seen(addr);
        if (done_cycle < 0) fail($sformatf("completion %010h never written", addr));
        for (int k = 3; k < words.size(); k++) begin
          other_cycle = u_mem.write_seen(hex(words[k]));
          if (other_cycle < 0) fail($sformatf("completion %s never written", words[k]));
          gap = other_cycle > done_cycle ? other_cycle - done_cycle : done_cycle - other_cycle;
          if (best < 0 || gap < best) best = gap;
        end
        $display("completion %010h: nearest other completion %0d cycles away, limit %0d", addr,
                 best, limit);
        if (best > limit)
          fail($sformatf("no completion within %0d cycles of %010h, nearest %0d", limit, addr,
                         best));
      end

      // Completion W beats strictly in the order listed
      "cpl_order": begin
        if (words.size() < 3) fail("cpl_order takes CPL1 CPL2 [CPL3 ...]");
        other_cycle = -1;
        for (int k = 1; k < words.size(); k++) begin
          done_cycle = u_mem.write_seen(hex(words[k]));
          if (done_cycle < 0) fail($sformatf("completion %s never written", words[k]));
          if (done_cycle <= other_cycle)
            fail($sformatf("completion %s written at cycle %0d, not after %s at cycle %0d",
                           words[k], done_cycle, words[k-1], other_cycle));
          other_cycle = done_cycle;
        end
      end

      "max_cycles": begin
        need(words, 1);
        max_cycles = dec(words[1]);
      end

      default: fail($sformatf("unknown command %s", words[0]));
    endcase
  endtask

  // ==========================================================================
  // Register commands: writes behind a held response, completion entries
  // ==========================================================================
  int held_after = 0;
  int held_same = 0;
  int held_before = 0;

  task automatic run_register_command(ref string words[$]);
    longint unsigned               addr;
    longint unsigned               first;
    longint unsigned               second;
    longint                        limit;
    longint                        start;
    int                            aw_accept;
    int                            w_accept;
    int                            ar_accept;
    int                            written;
    int                            steps     [4];
    string                         place;
    logic            [LITE_DW-1:0] value;
    logic            [       63:0] word0;

    case (words[0])
      // A read accepted in or after the step in which both AW and W of the
      // second write are accepted returns the second value, and an earlier
      // read either value
      "held_write": begin
        need(words, 8);
        addr   = hex(words[1]);
        first  = hex(words[2]);
        second = hex(words[3]);
        for (int k = 0; k < 4; k++) steps[k] = int'(dec(words[5+k]));
        u_lite.held_response(LITE_AW'(addr), LITE_DW'(first), LITE_AW'(addr), LITE_DW'(second),
                             LITE_AW'(addr), steps[0], steps[1], steps[2], steps[3], aw_accept,
                             w_accept, ar_accept, value);
        first &= hex(words[4]);
        second &= hex(words[4]);
        written = aw_accept > w_accept ? aw_accept : w_accept;
        if (ar_accept > written) begin
          place = "after";
          held_after++;
        end else if (ar_accept == written) begin
          place = "in the same step as";
          held_same++;
        end else begin
          place = "before";
          held_before++;
        end
        $display("held write %04h: AW at step %0d, W at %0d, AR at %0d, read %08h", addr,
                 aw_accept, w_accept, ar_accept, value);
        if (ar_accept >= written && longint'(value) != second)
          fail($sformatf(
               "register %04h read %08h with AR accepted %s the second write (AW %0d, W %0d, AR %0d), expected %08h",
               addr,
               value,
               place,
               aw_accept,
               w_accept,
               ar_accept,
               second
               ));
        if (ar_accept < written && longint'(value) != first && longint'(value) != second)
          fail($sformatf(
               "register %04h read %08h with AR accepted before the second write, expected %08h or %08h",
               addr,
               value,
               first,
               second
               ));
      end

      "held_write_count": begin
        need(words, 1);
        $display("held writes: reads accepted %0d after, %0d with and %0d before the second write",
                 held_after, held_same, held_before);
        if (held_after + held_same < int'(dec(words[1])))
          fail($sformatf(
               "%0d reads accepted with or after the second write, expected at least %s",
               held_after + held_same,
               words[1]
               ));
      end

      // Waits until the entry's tag is no longer the host's marker, then checks its phase
      "wait_cpl_entry": begin
        need(words, 4);
        addr  = hex(words[1]);
        limit = dec(words[4]);
        start = now();
        forever begin
          word0 = u_mem.peek(addr);
          if (word0[`BXM_CPL_TAG] != 16'(hex(words[2]))) break;
          if (now() - start > limit)
            fail($sformatf("no completion at %010h within %0d cycles", addr, limit));
          @(posedge clk);
        end
        if (word0[`BXM_CPL_PHASE] != hex(words[3]))
          fail($sformatf(
               "completion %010h tag %04h phase %0d, expected %s",
               addr,
               word0[`BXM_CPL_TAG],
               word0[`BXM_CPL_PHASE],
               words[3]
               ));
        report_completion(addr);
      end

      default: fail($sformatf("unknown command %s", words[0]));
    endcase
  endtask

  task automatic run_script(input string path);
    int    fd;
    string line;
    string words[$];

    script_path = path;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      split(line, words);
      if (words.size() == 0 || words[0][0] == "#") continue;
      if (words[0] == "end") break;
      run_command(words);
      commands++;
    end
    $fclose(fd);
  endtask

  // Butterfly lane use from the NTT counters, against +min_lane_use (percent)
  // or +no_ntt_cycles. Its verdict is a line of its own, apart from TEST
  // PASSED, so that a miss of the floor does not hide the data checks.
  task automatic report_lane_use();
    longint unsigned busy;
    longint unsigned total;
    int              minimum = 0;
    bit              floor_given;
    bit              none_expected;
    string           verdict = "";

    floor_given   = $value$plusargs("min_lane_use=%d", minimum);
    none_expected = $test$plusargs("no_ntt_cycles");
    host_read(`BXM_REG_NTT_CYCLES, total);
    host_read(`BXM_REG_NTT_BUSY, busy);
    if (total == 0) begin
      $display("butterfly lane use: no NTT cycles");
    end else begin
      $display("butterfly lane use %0d.%0d%% (%0d of %0d NTT cycles)", 100 * busy / total,
               (1000 * busy / total) % 10, busy, total);
    end

    if (floor_given && none_expected) verdict = "both +min_lane_use and +no_ntt_cycles given";
    else if (none_expected && total != 0)
      verdict = $sformatf("%0d NTT cycles where none are expected", total);
    else if (floor_given && minimum <= 0)
      verdict = $sformatf("lane use floor of %0d%% is not a floor", minimum);
    else if (floor_given && total == 0)
      verdict = $sformatf("no NTT cycles counted, lane use floor %0d%%", minimum);
    else if (floor_given && 100 * busy < longint'(minimum) * total)
      verdict = $sformatf("butterfly lane use below the %0d%% floor", minimum);
    if (!floor_given && !none_expected)
      $display("LANE UNCHECKED: no +min_lane_use or +no_ntt_cycles");
    else if (verdict == "") $display("LANE PASSED");
    else $display("LANE FAILED: %s", verdict);
  endtask

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  always @(posedge clk) begin
    if (now() > max_cycles)
      $fatal(1, "watchdog: %0d cycles, case %s line %0d", max_cycles, case_dir, line_number);
  end

  // ==========================================================================
  // Case run
  // ==========================================================================
  initial begin
    int unsigned seed;

    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case=DIR given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("max_job_cycles=%d", max_job_cycles));
    axi_trace = $test$plusargs("axi_trace");
    u_mem.set_seed(seed);
    u_lite.set_seed(seed);
    u_lite.set_delays(2, 1'b1);
    clear_rings();
    u_mem.load_hex(case_file("mem.hex"));

    repeat (RESET_CYCLES) @(posedge clk);
    rst <= 1'b0;

    run_script(case_file("script.txt"));

    $display(
        "case %s: %0d commands, %0d jobs timed, longest doorbell to completion %0d cycles, %0d cycles",
        case_dir, commands, jobs_measured, worst_job_cycles, now());
    report_lane_use();
    if (max_job_cycles != 0 && worst_job_cycles > max_job_cycles)
      $fatal(1, "doorbell to completion %0d cycles, target %0d", worst_job_cycles, max_job_cycles);
    $display("TEST PASSED");
    $finish;
  end


  // ==========================================================================
  // Aborts: reads outstanding at detection, writes after it
  // ==========================================================================
  typedef struct {
    longint unsigned addr;
    bit              on_b;
    string           flip;
    bit              armed;
    longint          cycle;
    int              reads;
    int              writes;
    int              aw_after;
    int              w_after;
    longint unsigned aw_addr[$];
    int              aw_len[$];
  } abort_watch_t;

  abort_watch_t abort_watches[string];

  function automatic longint event_seen(input longint unsigned addr, input bit on_b);
    return on_b ? u_mem.b_seen(addr) : u_mem.read_seen(addr);
  endfunction

  function automatic bit abort_event_seen(input abort_watch_t watch);
    if (watch.flip != "") return now() >= read_flips[watch.flip].data_cycle;
    return event_seen(watch.addr, watch.on_b) >= 0;
  endfunction

  // The watched event is logged by the memory model in the cycle of its
  // beat, so the counts below may lag it by one cycle.
  always @(posedge clk) begin
    if (!rst) begin
      foreach (abort_watches[name]) begin
        if (!abort_watches[name].armed) continue;
        if (abort_watches[name].cycle < 0) begin
          if (abort_event_seen(abort_watches[name])) begin
            abort_watches[name].cycle  = now();
            abort_watches[name].reads  = reads_open;
            abort_watches[name].writes = writes_open;
          end
        end else begin
          if (m_awvalid && m_awready) begin
            abort_watches[name].aw_after++;
            abort_watches[name].aw_addr.push_back(longint'(m_awaddr));
            abort_watches[name].aw_len.push_back(int'(m_awlen));
          end
          if (m_wvalid && m_wready) abort_watches[name].w_after++;
        end
      end
    end
  end

  task automatic abort_check(input string name, input longint unsigned cpl, input int min_reads);
    abort_watch_t watch;
    if (!abort_watches.exists(name)) fail($sformatf("no abort watch named %s", name));
    watch = abort_watches[name];
    if (watch.cycle < 0) fail($sformatf("abort event %s never seen", name));
    $display("abort %s: cycle %0d, %0d reads and %0d writes outstanding, then %0d AW and %0d W",
             name, watch.cycle, watch.reads, watch.writes, watch.aw_after, watch.w_after);
    if (watch.reads < min_reads)
      fail($sformatf(
           "abort %s: %0d read bursts outstanding at detection, expected at least %0d",
           name,
           watch.reads,
           min_reads
           ));
    if (reads_open != 0 || writes_open != 0)
      fail($sformatf(
           "abort %s: %0d reads and %0d writes still outstanding", name, reads_open, writes_open));
    foreach (watch.aw_addr[k]) begin
      if (watch.aw_len[k] != 0 || watch.aw_addr[k] > cpl || watch.aw_addr[k] + BEAT_BYTES <= cpl)
        fail($sformatf(
             "abort %s: write of %0d beats at %010h after detection",
             name,
             watch.aw_len[k] + 1,
             watch.aw_addr[k]
             ));
    end
    if (watch.writes == 0 && (watch.aw_after != 1 || watch.w_after != 1))
      fail($sformatf(
           "abort %s: %0d writes and %0d W beats after detection, expected the completion only",
           name,
           watch.aw_after,
           watch.w_after
           ));
  endtask

  // ==========================================================================
  // Scratchpad snapshot, flips of written words and the scrub check
  // ==========================================================================
  localparam int RESIDUE_W = 36;
  localparam int CHECK_W = `BXM_SPAD_CODE_W - RESIDUE_W;

  logic [`BXM_SPAD_CODE_W-1:0] spad_snap           [LANES] [SPAD_DEPTH];
  int                          spad_changed        [LANES];
  int                          spad_flip_bank = -1;
  int                          spad_flip_bits      [    2];
  logic [`BXM_SPAD_CODE_W-1:0] spad_scrub_word;
  logic [`BXM_SPAD_CODE_W-1:0] spad_first          [LANES];
  int                          spad_first_word     [LANES];
  int                          spad_unscrubbed     [LANES];
  int                          spad_bad_check      [LANES];
  event                        spad_snap_event;
  event                        spad_flip_event;
  event                        spad_scan_event;

`ifndef BXM_GL_SPAD
  for (genvar bank = 0; bank < LANES; bank++) begin : g_spad_scan
    always @(spad_snap_event) begin
      for (int w = 0; w < SPAD_DEPTH; w++) begin
        spad_snap[bank][w] = dut.u_spad.g_bank[bank].u_ram.peek_word(w);
      end
    end

    always @(spad_flip_event) begin
      spad_changed[bank] = 0;
      if (spad_flip_bank == bank) begin
        for (int w = 0; w < SPAD_DEPTH; w++) begin
          if (dut.u_spad.g_bank[bank].u_ram.peek_word(w) != spad_snap[bank][w]) begin
            dut.u_spad.g_bank[bank].u_ram.flip_bit(w, spad_flip_bits[0]);
            dut.u_spad.g_bank[bank].u_ram.flip_bit(w, spad_flip_bits[1]);
            spad_changed[bank]++;
          end
        end
      end
    end

    // Words changed since the snapshot, decoded: a nonzero syndrome, and a
    // residue or check bits other than those of the scrub word
    always @(spad_scan_event) begin
      logic [`BXM_SPAD_CODE_W-1:0] code;
      spad_changed[bank]    = 0;
      spad_unscrubbed[bank] = 0;
      spad_bad_check[bank]  = 0;
      spad_first[bank]      = '0;
      for (int w = 0; w < SPAD_DEPTH; w++) begin
        code = dut.u_spad.g_bank[bank].u_ram.peek_word(w);
        if (code != spad_snap[bank][w]) begin
          spad_changed[bank]++;
          if (secded_syndrome(code) != '0) spad_bad_check[bank]++;
          if (code != spad_scrub_word) begin
            if (spad_unscrubbed[bank] == 0) begin
              spad_first[bank]      = code;
              spad_first_word[bank] = w;
            end
            spad_unscrubbed[bank]++;
          end
        end
      end
    end
  end
`else
  always @(spad_snap_event) fail("no scratchpad bank wrappers in the bxm_spad netlist");
  always @(spad_flip_event) fail("no scratchpad bank wrappers in the bxm_spad netlist");
  always @(spad_scan_event) fail("no scratchpad bank wrappers in the bxm_spad netlist");
`endif

  // Check bits of the (43,36) code, bit k the parity of the residue under
  // row k of the check matrix, stored above the residue
  function automatic logic [CHECK_W-1:0] secded_check(input logic [RESIDUE_W-1:0] residue);
    logic [RESIDUE_W-1:0] rows[CHECK_W] = '{
        `BXM_SECDED_ROW0,
        `BXM_SECDED_ROW1,
        `BXM_SECDED_ROW2,
        `BXM_SECDED_ROW3,
        `BXM_SECDED_ROW4,
        `BXM_SECDED_ROW5,
        `BXM_SECDED_ROW6
    };
    logic [CHECK_W-1:0] check;
    for (int k = 0; k < CHECK_W; k++) check[k] = ^(residue & rows[k]);
    return check;
  endfunction

  function automatic logic [CHECK_W-1:0] secded_syndrome(input logic [`BXM_SPAD_CODE_W-1:0] code);
    return code[`BXM_SPAD_CODE_W-1:RESIDUE_W] ^ secded_check(code[RESIDUE_W-1:0]);
  endfunction

  task automatic spad_total(output int changed, output int unscrubbed, output int bad_check);
    changed = 0;
    unscrubbed = 0;
    bad_check = 0;
    for (int b = 0; b < LANES; b++) begin
      changed += spad_changed[b];
      unscrubbed += spad_unscrubbed[b];
      bad_check += spad_bad_check[b];
    end
  endtask

  // ==========================================================================
  // Corner-case script commands
  // ==========================================================================
  task automatic corner_command(ref string words[$], output bit known);
    longint limit;
    longint start;
    int     changed;
    int     unscrubbed;

    known = 1'b1;
    case (words[0])
      "wait_watch": begin
        need(words, 2);
        if (!watch_addr.exists(words[1])) fail($sformatf("no watch named %s", words[1]));
        limit = dec(words[2]);
        start = now();
        while (event_seen(
            watch_addr[words[1]], watch_on_b[words[1]]
        ) < 0) begin
          if (now() - start > limit)
            fail($sformatf(
                 "watched byte %010h not seen within %0d cycles", watch_addr[words[1]], limit));
          @(posedge clk);
        end
        $display("watch %s seen at cycle %0d", words[1], now());
      end

      "abort_watch": begin
        abort_watch_t watch;
        need(words, 1);
        if (read_flips.exists(words[1])) begin
          watch.flip = words[1];
        end else begin
          if (!watch_addr.exists(words[1])) fail($sformatf("no watch named %s", words[1]));
          watch.addr = watch_addr[words[1]];
          watch.on_b = watch_on_b[words[1]];
          watch.flip = "";
        end
        watch.armed = 1'b1;
        watch.cycle = -1;
        abort_watches[words[1]] = watch;
      end

      "abort_expect": begin
        need(words, 3);
        abort_check(words[1], hex(words[2]), int'(dec(words[3])));
      end

      "spad_snapshot": begin
        need(words, 0);
        ->spad_snap_event;
        @(posedge clk);
      end

      "spad_flip_written": begin
        need(words, 3);
        spad_flip_bank = int'(dec(words[1]));
        spad_flip_bits[0] = int'(dec(words[2]));
        spad_flip_bits[1] = int'(dec(words[3]));
        if (spad_flip_bank < 0 || spad_flip_bank >= LANES)
          fail($sformatf("no scratchpad bank %0d", spad_flip_bank));
        ->spad_flip_event;
        @(posedge clk);
        changed = spad_changed[spad_flip_bank];
        spad_flip_bank = -1;
        $display("cycle %0d: two bits flipped in %0d written words of bank %s", now(), changed,
                 words[1]);
        if (changed == 0) fail("no written word to flip");
      end

      // A scrubbed word holds a zero residue with its check bits
      "spad_expect_scrubbed": begin
        int bad_check;
        need(words, 0);
        spad_scrub_word = {secded_check('0), RESIDUE_W'(0)};
        ->spad_scan_event;
        @(posedge clk);
        spad_total(changed, unscrubbed, bad_check);
        $display(
            "scratchpad: %0d words changed since the snapshot, %0d with a nonzero syndrome, %0d unlike the scrub word %011h",
            changed, bad_check, unscrubbed, spad_scrub_word);
        for (int b = 0; b < LANES; b++) begin
          if (spad_unscrubbed[b] != 0) begin
            $display("bank %0d: %0d words not scrubbed, first at word %0d holds residue %09h check bits %02h",
                     b, spad_unscrubbed[b], spad_first_word[b], spad_first[b][RESIDUE_W-1:0],
                     spad_first[b][`BXM_SPAD_CODE_W-1:RESIDUE_W]);
            break;
          end
        end
        if (changed == 0) fail("no scratchpad word changed since the snapshot");
        if (unscrubbed != 0) fail($sformatf("%0d scratchpad words not scrubbed", unscrubbed));
      end

      "spad_read_flip": begin
        int bits[$];
        if (words.size() < 6 || words.size() > 7)
          fail("spad_read_flip takes NAME REQ LANE TIMEOUT BIT [BIT]");
        for (int k = 5; k < words.size(); k++) bits.push_back(int'(dec(words[k])));
        foreach (bits[k])
          if (bits[k] < 0 || bits[k] >= `BXM_SPAD_CODE_W) fail($sformatf("no code bit %0d", bits[k]));
        if (dec(words[2]) < 0 || dec(words[2]) >= `BXM_SPAD_NREQ)
          fail($sformatf("no scratchpad requester %s", words[2]));
        if (dec(words[3]) < 0 || dec(words[3]) >= LANES) fail($sformatf("no lane %s", words[3]));
        spad_read_flip(words[1], int'(dec(words[2])), int'(dec(words[3])), dec(words[4]), bits);
      end

      "expect_log": begin
        longint unsigned value;
        logic [31:0]     expected;
        need(words, 2);
        if (!read_flips.exists(words[2])) fail($sformatf("no read flip named %s", words[2]));
        expected = read_flip_log(read_flips[words[2]]);
        host_read(hex(words[1]), value);
        $display("error log %s: %08h, expected %08h", words[1], value, expected);
        if (value[31:0] != expected)
          fail($sformatf("error log %s read %08h, expected %08h (bank %0d word %0d requester %0d job %0d)",
                         words[1], value, expected, read_flips[words[2]].bank,
                         read_flips[words[2]].word, read_flips[words[2]].requester,
                         read_flips[words[2]].job));
      end

      "wait_reads": begin
        need(words, 2);
        limit = dec(words[2]);
        start = now();
        forever begin
          @(negedge clk);
          if (reads_open >= int'(dec(words[1]))) break;
          if (now() - start > limit)
            fail($sformatf("%0d read bursts outstanding after %0d cycles, waiting for %s",
                           reads_open, limit, words[1]));
        end
        $display("cycle %0d: %0d read bursts outstanding", now(), reads_open);
      end

      "wait_wb_body": begin
        int w;
        need(words, 2);
        w = wb_find(words[1]);
        if (w < 0) fail($sformatf("no write-back watch named %s", words[1]));
        limit = dec(words[2]);
        start = now();
        forever begin
          @(negedge clk);
          if (wb_watches[w].body_open != 0) break;
          if (now() - start > limit)
            fail($sformatf("no body write of %s unanswered within %0d cycles", words[1], limit));
        end
        $display("cycle %0d: %0d body writes of %s unanswered, %0d write bursts outstanding",
                 now(), wb_watches[w].body_open, words[1], writes_open);
      end

      "wb_idle": begin
        int w;
        need(words, 1);
        w = wb_find(words[1]);
        if (w < 0) fail($sformatf("no write-back watch named %s", words[1]));
        if (wb_watches[w].header_writes + wb_watches[w].body_writes != 0)
          fail($sformatf("write-back %s already started", words[1]));
      end

      // Completion of a job at the ports: other control writes after its
      // header's AW, and counted cycles from t_H to its AW, with an allowance
      // of BASE, PER_WRITE for each of those writes and PER_BODY for each
      // body burst after t_H
      "cpl_after_header": begin
        int     w;
        longint allowed;
        need(words, 5);
        w = wb_find(words[1]);
        if (w < 0) fail($sformatf("no write-back watch named %s", words[1]));
        if (wb_watches[w].cpl == 0)
          fail($sformatf("write-back %s watches no completion", words[1]));
        if (wb_watches[w].cpl_aw_cycle < 0)
          fail($sformatf("write-back %s: completion never written", words[1]));
        if (wb_watches[w].cpl_writes != 1)
          fail($sformatf("write-back %s: %0d completion writes", words[1], wb_watches[w].cpl_writes
               ));
        if (wb_watches[w].header_writes == 0)
          fail($sformatf("write-back %s: no header write before the completion", words[1]));
        if (wb_watches[w].header_done < 0)
          fail($sformatf("write-back %s: completion before t_H", words[1]));
        allowed = dec(words[3]) + dec(words[4]) * wb_watches[w].control_between +
            dec(words[5]) * wb_watches[w].bodies_after_header;
        $display(
            "write-back %s: t_H at cycle %0d, completion offered at %0d and taken at %0d, %0d cycles counted of %0d allowed, %0d other control writes (%0d completions), %0d body bursts after the header's AW",
            words[1], wb_watches[w].header_done, wb_watches[w].cpl_offer_cycle,
            wb_watches[w].cpl_aw_cycle, wb_watches[w].idle_cycles, allowed,
            wb_watches[w].control_between, wb_watches[w].cq_between,
            wb_watches[w].bodies_after_header);
        if (wb_watches[w].control_between > int'(dec(words[2])))
          fail($sformatf(
               "write-back %s: %0d other control writes between the header's AW and the completion's, limit %s",
               words[1],
               wb_watches[w].control_between,
               words[2]
               ));
        if (wb_watches[w].idle_cycles > allowed)
          fail($sformatf(
               "write-back %s: completion AW after %0d counted cycles from t_H, limit %0d",
               words[1],
               wb_watches[w].idle_cycles,
               allowed
               ));
        cpl_rules_checked++;
        if (wb_watches[w].idle_cycles != 0) cpl_rules_measured++;
        cpl_rules_writes.push_back(wb_watches[w].control_between);
        cpl_rules_bodies.push_back(wb_watches[w].bodies_after_header);
        cpl_rules_counted.push_back(wb_watches[w].idle_cycles);
      end

      // A rule on cycles checked over no counted cycle proves nothing
      "cpl_measured": begin
        need(words, 1);
        $display("%0d of %0d completions checked at the ports had counted cycles",
                 cpl_rules_measured, cpl_rules_checked);
        if (cpl_rules_measured < int'(dec(words[1])))
          fail($sformatf(
               "%0d completions measured with counted cycles, the case needs %s",
               cpl_rules_measured,
               words[1]
               ));
      end

      // A rule checked only at small counts leaves its allowances untested.
      // An optional third count asks for counted cycles on the same completion.
      "cpl_reached": begin
        int writes;
        int bodies;
        int counted = 0;
        int most_writes = 0;
        int most_bodies = 0;
        int most_counted = 0;
        bit reached = 1'b0;
        if (words.size() != 3 && words.size() != 4) fail("cpl_reached takes 2 or 3 arguments");
        writes = int'(dec(words[1]));
        bodies = int'(dec(words[2]));
        if (words.size() == 4) counted = int'(dec(words[3]));
        foreach (cpl_rules_writes[k]) begin
          if (cpl_rules_writes[k] > most_writes) most_writes = cpl_rules_writes[k];
          if (cpl_rules_bodies[k] > most_bodies) most_bodies = cpl_rules_bodies[k];
          if (cpl_rules_bodies[k] != 0 && cpl_rules_counted[k] > most_counted)
            most_counted = cpl_rules_counted[k];
          if (cpl_rules_writes[k] >= writes && cpl_rules_bodies[k] >= bodies &&
              cpl_rules_counted[k] >= counted)
            reached = 1'b1;
        end
        $display(
            "%0d completions checked at the ports, at most %0d other control writes and %0d body bursts, at most %0d counted cycles with body bursts",
            cpl_rules_checked, most_writes, most_bodies, most_counted);
        if (!reached)
          fail($sformatf(
               "no completion checked with at least %s other control writes, %s body bursts and %0d counted cycles",
               words[1],
               words[2],
               counted
               ));
      end

      "expect_reset_reads": begin
        need(words, 1);
        $display("%0d read bursts outstanding at the last reset", reset_reads);
        if (reset_reads < int'(dec(words[1])))
          fail($sformatf("%0d read bursts outstanding at the reset, expected at least %s",
                         reset_reads, words[1]));
      end

      default: known = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Event timing: an event against a span of reads, completion counts
  // ==========================================================================
  int during_total = 0;
  int during_inside = 0;

  // Address spans of watch_span
  longint unsigned span_lo[string];
  longint unsigned span_hi[string];

  // Software resets placed against a command beat, by outcome
  int srst_before = 0;
  int srst_between = 0;
  int srst_after = 0;

  function automatic longint watch_cycle(input string name);
    if (read_flips.exists(name)) return read_flips[name].data_cycle;
    if (!watch_addr.exists(name)) fail($sformatf("no watch named %s", name));
    return event_seen(watch_addr[name], watch_on_b[name]);
  endfunction

  task automatic timing_command(ref string words[$], output bit known);
    longint                 first_cycle;
    longint                 last_cycle;
    longint                 event_cycle;
    longint                 cycle;
    longint                 limit;
    longint                 start;
    string                  event_name;
    string                  place;
    longint unsigned        addr;
    logic            [63:0] alone;
    logic            [63:0] behind;

    known = 1'b1;
    case (words[0])
      // The latest of the EVENT watches against the span from the read of
      // FIRST to the read of LAST, reported and counted, never failed
      "during": begin
        if (words.size() < 4) fail("during takes FIRST LAST EVENT [EVENT ...]");
        first_cycle = watch_cycle(words[1]);
        last_cycle  = watch_cycle(words[2]);
        if (first_cycle < 0 || last_cycle < 0)
          fail($sformatf("span %s to %s never read", words[1], words[2]));
        event_cycle = -1;
        for (int k = 3; k < words.size(); k++) begin
          cycle = watch_cycle(words[k]);
          if (cycle < 0) fail($sformatf("event %s never seen", words[k]));
          if (cycle > event_cycle) begin
            event_cycle = cycle;
            event_name  = words[k];
          end
        end
        if (event_cycle < first_cycle) place = "before";
        else if (event_cycle > last_cycle) place = "after";
        else place = "inside";
        during_total++;
        if (place == "inside") during_inside++;
        $display(
            "during: %s at cycle %0d, %s the span %s to %s (cycles %0d to %0d, %0d from its start)",
            event_name, event_cycle, place, words[1], words[2], first_cycle, last_cycle,
            event_cycle - first_cycle);
      end

      // Events of during inside their spans, at least MIN of them
      "during_count": begin
        need(words, 1);
        $display("during: %0d of %0d events inside their spans", during_inside, during_total);
        if (during_inside < int'(dec(words[1])))
          fail($sformatf("%0d events inside their spans, the case needs %s", during_inside, words[1]
               ));
      end

      // Completion of a rejected command against the last software reset
      // request. A request accepted at least BEFORE cycles ahead of the
      // command's last beat leaves no entry, one AFTER cycles or more behind
      // it leaves the entry with TAG, STATUS and NOISE, and one in between
      // may leave either.
      "srst_cpl": begin
        longint beat;
        longint lead;
        longint written;
        logic [63:0] word;
        string outcome;
        need(words, 7);
        if (srst_request < 0) fail("srst_cpl with no software reset requested");
        beat    = watch_cycle(words[1]);
        addr    = hex(words[2]);
        written = u_mem.write_seen(addr);
        word    = u_mem.peek(addr);
        lead    = beat < 0 ? -1 : beat - srst_request;
        if (beat < 0 || lead >= dec(words[6])) begin
          outcome = "before";
          srst_before++;
        end else if (-lead >= dec(words[7])) begin
          outcome = "after";
          srst_after++;
        end else begin
          outcome = "between";
          srst_between++;
        end
        $display("srst_cpl %s: request at cycle %0d, command beat at %0d, %s, completion %s",
                 words[1], srst_request, beat, outcome, written < 0 ? "not written" :
                 $sformatf("written at cycle %0d", written));
        if (outcome == "before" && (written >= 0 || word != '0))
          fail($sformatf("completion %010h written for a command fetched after the request", addr));
        if (outcome == "after" && written < 0)
          fail($sformatf("no completion at %010h for a command checked before the request", addr));
        if (written >= 0) begin
          if (word[`BXM_CPL_TAG] != 16'(hex(words[3])) || word[`BXM_CPL_STATUS] != 8'(hex(words[4]))
              || word[`BXM_CPL_NOISE] != 16'(hex(words[5])) || word[`BXM_CPL_PHASE] != 1'b1)
            fail($sformatf(
                 "completion %010h holds tag %04h status %02h noise %04h phase %0d, expected %s %s %s 1",
                 addr, word[`BXM_CPL_TAG], word[`BXM_CPL_STATUS], word[`BXM_CPL_NOISE],
                 word[`BXM_CPL_PHASE], words[3], words[4], words[5]));
        end
      end

      // Requests of srst_cpl in each place, at least the numbers given
      "srst_cpl_count": begin
        need(words, 3);
        $display("srst_cpl: %0d requests before the command, %0d between, %0d after", srst_before,
                 srst_between, srst_after);
        if (srst_before < int'(dec(words[1])) || srst_between < int'(dec(words[2])) ||
            srst_after < int'(dec(words[3])))
          fail($sformatf("software resets before, between and after the command: need %s %s %s",
                         words[1], words[2], words[3]));
      end

      // Every beat of LO up to HI watched, for wait_span
      "watch_span": begin
        need(words, 3);
        span_lo[words[1]] = hex(words[2]) & ~longint'(BEAT_BYTES - 1);
        span_hi[words[1]] = hex(words[3]);
        for (addr = span_lo[words[1]]; addr < span_hi[words[1]]; addr += BEAT_BYTES)
          u_mem.watch_read(addr);
      end

      // Waits until every beat of span NAME has been read at least once
      "wait_span": begin
        need(words, 2);
        if (!span_lo.exists(words[1])) fail($sformatf("no span named %s", words[1]));
        limit = dec(words[2]);
        start = now();
        addr  = span_lo[words[1]];
        forever begin
          while (addr < span_hi[words[1]] && u_mem.read_seen(addr) >= 0) addr += BEAT_BYTES;
          if (addr >= span_hi[words[1]]) break;
          if (now() - start > limit)
            fail($sformatf("span %s: beat %010h not read within %0d cycles", words[1], addr, limit));
          @(posedge clk);
        end
        $display("span %s read by cycle %0d", words[1], now());
      end

      // At most MAX cycles since the event of watch NAME
      "within": begin
        need(words, 2);
        event_cycle = watch_cycle(words[1]);
        if (event_cycle < 0) fail($sformatf("event %s never seen", words[1]));
        $display("within: %0d cycles since %s, limit %s", now() - event_cycle, words[1], words[2]);
        if (now() - event_cycle > dec(words[2]))
          fail($sformatf("%0d cycles since %s, limit %s", now() - event_cycle, words[1], words[2]));
      end

      // Counts of the same job alone and behind another, for the report
      "cpl_compare": begin
        need(words, 3);
        addr = hex(words[2]);
        if (u_mem.write_seen(addr) < 0) fail($sformatf("completion %s never written", words[2]));
        alone = u_mem.peek(addr + 8);
        addr  = hex(words[3]);
        if (u_mem.write_seen(addr) < 0) fail($sformatf("completion %s never written", words[3]));
        behind = u_mem.peek(addr + 8);
        $display(
            "compare %s: alone T_DETECT %0d T_DONE %0d, behind T_DETECT %0d T_DONE %0d, waits %0d cycles to its checks and %0d to its completion",
            words[1], alone[`BXM_CPL_T_DETECT], alone[`BXM_CPL_T_DONE], behind[`BXM_CPL_T_DETECT],
            behind[`BXM_CPL_T_DONE],
            longint'(behind[`BXM_CPL_T_DETECT]) - longint'(alone[`BXM_CPL_T_DETECT]),
            longint'(behind[`BXM_CPL_T_DONE]) - longint'(alone[`BXM_CPL_T_DONE]));
      end

      default: known = 1'b0;
    endcase
  endtask

endmodule

// ============================================================================
// Reset probe
// ============================================================================
module bxm_tb_reset_probe (
    input logic rst
);
  always @(rst) bxm_tb.unit_rst = rst;
endmodule
