// ============================================================================
// tb_axi_bfm.sv : memory model, lite master and checker bench
// ============================================================================
module tb_axi_bfm #(
    parameter int LANES     = 64,
    parameter int AXI_DW    = 512,
    parameter int LOGN_MAX  = 14,
    parameter int LMAX      = 8,
    parameter int MAC_LANES = 64
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int DW = AXI_DW;
  localparam int IW = 5;
  localparam int IDS = 1 << IW;
  localparam int BEAT_BYTES = DW / 8;
  localparam int BEAT_WORDS = DW / 64;
  localparam int FULL_SIZE = $clog2(BEAT_BYTES);
  localparam longint REGION_BASE = 40'h00_0010_0000;
  localparam int REGION_BEATS = 65536 / BEAT_BYTES;
  localparam int PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam longint MAX_CYCLES = 2_000_000;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1250ps clk = ~clk;

  // --------------------------------------------------------------------------
  // AXI4 between the traffic generator and the memory model
  // --------------------------------------------------------------------------
  logic            awvalid;
  logic            awready;
  logic [  IW-1:0] awid;
  logic [    39:0] awaddr;
  logic [     7:0] awlen;
  logic [     2:0] awsize;
  logic [     1:0] awburst;
  logic            wvalid;
  logic            wready;
  logic [  DW-1:0] wdata;
  logic [DW/8-1:0] wstrb;
  logic            wlast;
  logic            bvalid;
  logic            bready;
  logic [  IW-1:0] bid;
  logic [     1:0] bresp;
  logic            arvalid;
  logic            arready;
  logic [  IW-1:0] arid;
  logic [    39:0] araddr;
  logic [     7:0] arlen;
  logic [     2:0] arsize;
  logic [     1:0] arburst;
  logic            rvalid;
  logic            rready;
  logic [  IW-1:0] rid;
  logic [  DW-1:0] rdata;
  logic [     1:0] rresp;
  logic            rlast;

  bxm_axi_mem #(
      .DW(DW),
      .IW(IW),
      .AW(40)
  ) u_mem (
      .clk      (clk),
      .rst      (rst),
      .s_awvalid(awvalid),
      .s_awready(awready),
      .s_awid   (awid),
      .s_awaddr (awaddr),
      .s_awlen  (awlen),
      .s_awsize (awsize),
      .s_awburst(awburst),
      .s_wvalid (wvalid),
      .s_wready (wready),
      .s_wdata  (wdata),
      .s_wstrb  (wstrb),
      .s_wlast  (wlast),
      .s_bvalid (bvalid),
      .s_bready (bready),
      .s_bid    (bid),
      .s_bresp  (bresp),
      .s_arvalid(arvalid),
      .s_arready(arready),
      .s_arid   (arid),
      .s_araddr (araddr),
      .s_arlen  (arlen),
      .s_arsize (arsize),
      .s_arburst(arburst),
      .s_rvalid (rvalid),
      .s_rready (rready),
      .s_rid    (rid),
      .s_rdata  (rdata),
      .s_rresp  (rresp),
      .s_rlast  (rlast)
  );

  // --------------------------------------------------------------------------
  // AXI4-Lite between the master model and a small register responder
  // --------------------------------------------------------------------------
  logic        l_awvalid;
  logic        l_awready;
  logic [15:0] l_awaddr;
  logic        l_wvalid;
  logic        l_wready;
  logic [31:0] l_wdata;
  logic [ 3:0] l_wstrb;
  logic        l_bvalid;
  logic        l_bready;
  logic [ 1:0] l_bresp;
  logic        l_arvalid;
  logic        l_arready;
  logic [15:0] l_araddr;
  logic        l_rvalid;
  logic        l_rready;
  logic [31:0] l_rdata;
  logic [ 1:0] l_rresp;

  bxm_axil_master u_lite (
      .clk      (clk),
      .rst      (rst),
      .m_awvalid(l_awvalid),
      .m_awready(l_awready),
      .m_awaddr (l_awaddr),
      .m_wvalid (l_wvalid),
      .m_wready (l_wready),
      .m_wdata  (l_wdata),
      .m_wstrb  (l_wstrb),
      .m_bvalid (l_bvalid),
      .m_bready (l_bready),
      .m_bresp  (l_bresp),
      .m_arvalid(l_arvalid),
      .m_arready(l_arready),
      .m_araddr (l_araddr),
      .m_rvalid (l_rvalid),
      .m_rready (l_rready),
      .m_rdata  (l_rdata),
      .m_rresp  (l_rresp)
  );

  tb_axi_bfm_regs u_regs (
      .clk      (clk),
      .rst      (rst),
      .s_awvalid(l_awvalid),
      .s_awready(l_awready),
      .s_awaddr (l_awaddr),
      .s_wvalid (l_wvalid),
      .s_wready (l_wready),
      .s_wdata  (l_wdata),
      .s_wstrb  (l_wstrb),
      .s_bvalid (l_bvalid),
      .s_bready (l_bready),
      .s_bresp  (l_bresp),
      .s_arvalid(l_arvalid),
      .s_arready(l_arready),
      .s_araddr (l_araddr),
      .s_rvalid (l_rvalid),
      .s_rready (l_rready),
      .s_rdata  (l_rdata),
      .s_rresp  (l_rresp)
  );

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================
  logic   [    63:0] shadow                              [longint];
  int                read_busy                           [REGION_BEATS];
  int                write_busy                          [REGION_BEATS];
  int                read_serials                        [         IDS] [$];
  int                write_serials                       [         IDS] [$];
  longint            exp_addr                            [int];
  int                exp_len                             [int];
  logic   [     1:0] exp_resp                            [int];
  logic   [  DW-1:0] exp_data                            [int];
  logic   [DW/8-1:0] exp_strb                            [int];
  int                exp_beat                            [int];
  int                exp_id                              [int];
  int                aw_queue                            [           $];
  int                w_queue                             [           $];
  int                serial = 0;
  int                reads_open = 0;
  int                writes_open = 0;
  int                beats_checked = 0;
  int                bursts_checked = 0;
  int                errors_seen = 0;
  int                tb_stall_pct = 0;
  bit                w_lead_en = 1'b0;
  bit                monitors_on = 1'b1;
  longint            burst_first_cycle = -1;
  longint            last_r_cycle = -1;
  longint            last_w_cycle = -1;
  longint            last_ar_cycle = -1;
  longint            first_r_cycle = -1;
  longint            last_b_cycle = -1;
  longint            read_err_lo = 0;
  longint            read_err_hi = 0;
  longint            write_err_lo = 0;
  longint            write_err_hi = 0;
  logic   [    63:0] rng_state = 64'h2545_F491_4F6C_DD1D;
  string             fault = "";

  function automatic int unsigned rand32();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int rand_below(input int limit);
    return (limit <= 1) ? 0 : int'(rand32() % unsigned'(limit));
  endfunction

  function automatic logic [63:0] shadow_word(input longint addr);
    longint word = addr >> 3;
    return shadow.exists(word) ? shadow[word] : 64'h0;
  endfunction

  function automatic logic [DW-1:0] shadow_beat(input longint addr);
    logic [DW-1:0] beat;
    for (int k = 0; k < BEAT_WORDS; k++) beat[64*k+:64] = shadow_word(addr + 8 * k);
    return beat;
  endfunction

  function automatic logic [1:0] expected_resp(input longint addr, input int len,
                                               input bit is_write);
    longint last = addr + longint'(len + 1) * BEAT_BYTES;
    if (is_write && addr < write_err_hi && last > write_err_lo) return RESP_DECERR;
    if (!is_write && addr < read_err_hi && last > read_err_lo) return RESP_SLVERR;
    return RESP_OKAY;
  endfunction

  // ==========================================================================
  // Bus drivers
  // ==========================================================================
  logic gen_awvalid = 1'b0;
  logic gen_wvalid = 1'b0;
  logic gen_arvalid = 1'b0;
  logic force_arvalid = 1'b0;
  int ar_queue[$];
  int ar_gap;
  int aw_gap;
  int w_gap;
  int w_number;
  int w_beat;
  int gap_max = 0;

  // The generator drops its requests in reset like a master reset with the block
  assign awvalid = gen_awvalid && !rst;
  assign wvalid  = gen_wvalid && !rst;
  assign arvalid = (gen_arvalid && !rst) || force_arvalid;

  initial begin
    awsize  = 3'(FULL_SIZE);
    arsize  = 3'(FULL_SIZE);
    awburst = 2'b01;
    arburst = 2'b01;
  end

  always @(posedge clk) begin
    rready <= !rst && (rand_below(100) >= tb_stall_pct);
    bready <= !rst && (rand_below(100) >= tb_stall_pct);
  end

  // Pick a burst that stays inside one 4 KiB page and touches no busy beat
  task automatic pick_burst(input bit is_write, output longint addr, output int len);
    int start;
    bit clear;
    forever begin
      len   = rand_below(16);
      start = rand_below(REGION_BEATS);
      if ((start % PAGE_BEATS) + len + 1 > PAGE_BEATS) start -= len + 1;
      if (start < 0) start = 0;
      clear = 1'b1;
      for (int i = start; i <= start + len; i++) begin
        if (write_busy[i] != 0 || (is_write && read_busy[i] != 0)) clear = 1'b0;
      end
      if (clear) break;
      @(posedge clk);
    end
    for (int i = start; i <= start + len; i++) begin
      if (is_write) write_busy[i]++;
      else read_busy[i]++;
    end
    addr = REGION_BASE + longint'(start) * BEAT_BYTES;
  endtask

  function automatic void release_burst(input longint addr, input int len, input bit is_write);
    int start = int'((addr - REGION_BASE) / BEAT_BYTES);
    for (int i = start; i <= start + len; i++) begin
      if (is_write) write_busy[i]--;
      else read_busy[i]--;
    end
  endfunction

  task automatic issue_read(input int id, input longint addr, input int len);
    int number = serial++;
    exp_addr[number] = addr;
    exp_len[number]  = len;
    exp_resp[number] = expected_resp(addr, len, 1'b0);
    exp_beat[number] = 0;
    exp_id[number]   = id;
    for (int i = 0; i <= len; i++) begin
      exp_data[number*16+i] = shadow_beat(addr + longint'(i) * BEAT_BYTES);
    end
    read_serials[id].push_back(number);
    reads_open++;
    ar_queue.push_back(number);
  endtask

  task automatic queue_write(input int id, input longint addr, input int len,
                             input bit full_strobe);
    int number = serial++;
    exp_addr[number] = addr;
    exp_len[number]  = len;
    exp_resp[number] = expected_resp(addr, len, 1'b1);
    exp_id[number]   = id;
    for (int i = 0; i <= len; i++) begin
      for (int k = 0; k < BEAT_WORDS; k++) exp_data[number*16+i][64*k+:64] = {rand32(), rand32()};
      for (int k = 0; k < BEAT_BYTES / 32; k++) exp_strb[number*16+i][32*k+:32] = rand32();
      if (full_strobe || rand_below(2) == 0) exp_strb[number*16+i] = '1;
    end
    write_serials[id].push_back(number);
    writes_open++;
    aw_queue.push_back(number);
    w_queue.push_back(number);
  endtask

  // One process per channel, so each valid has a single driver per edge
  always @(posedge clk) begin
    int number;
    if (rst) begin
      gen_arvalid <= 1'b0;
      ar_gap = 0;
    end else begin
      if (arvalid && arready) last_ar_cycle = longint'(u_mem.cycle);
      if (!gen_arvalid || arready) begin
        if (ar_gap != 0) begin
          ar_gap--;
          gen_arvalid <= 1'b0;
        end else if (ar_queue.size() != 0) begin
          number = ar_queue.pop_front();
          arid        <= IW'(exp_id[number]);
          araddr      <= 40'(exp_addr[number]);
          arlen       <= 8'(exp_len[number]);
          gen_arvalid <= 1'b1;
          ar_gap = rand_below(gap_max + 1);
        end else begin
          gen_arvalid <= 1'b0;
        end
      end else if (fault == "ar_stable") begin
        araddr <= araddr + 40'(BEAT_BYTES);
      end
    end
  end

  always @(posedge clk) begin
    int number;
    if (rst) begin
      gen_awvalid <= 1'b0;
      aw_gap = 0;
    end else begin
      if (!gen_awvalid || awready) begin
        if (aw_gap != 0) begin
          aw_gap--;
          gen_awvalid <= 1'b0;
        end else if (aw_queue.size() != 0) begin
          number = aw_queue.pop_front();
          awid        <= IW'(exp_id[number]);
          awaddr      <= 40'(exp_addr[number]);
          awlen       <= 8'(exp_len[number]);
          gen_awvalid <= 1'b1;
          aw_gap = w_lead_en ? rand_below(8) : rand_below(gap_max + 1);
        end else begin
          gen_awvalid <= 1'b0;
        end
      end else if (fault == "aw_hold") begin
        gen_awvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      gen_wvalid <= 1'b0;
      w_number = -1;
      w_beat   = 0;
      w_gap    = 0;
    end else begin
      if (wvalid && wready) last_w_cycle = longint'(u_mem.cycle);
      if (!gen_wvalid || wready) begin
        if (w_number < 0 && w_queue.size() != 0) begin
          w_number = w_queue.pop_front();
          w_beat   = 0;
        end
        if (w_gap != 0) begin
          w_gap--;
          gen_wvalid <= 1'b0;
        end else if (w_number >= 0) begin
          wdata      <= exp_data[w_number*16+w_beat];
          wstrb      <= exp_strb[w_number*16+w_beat];
          wlast      <= (w_beat == exp_len[w_number]) ^ (fault == "wlast" && w_beat == 1);
          gen_wvalid <= 1'b1;
          if (w_beat == exp_len[w_number]) w_number = -1;
          else w_beat++;
          w_gap = (tb_stall_pct != 0) ? rand_below(3) : 0;
        end else begin
          gen_wvalid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Response monitors
  // ==========================================================================
  always @(posedge clk) begin
    int number;
    int beat;
    if (!rst && rvalid && rready && monitors_on) begin
      if (read_serials[rid].size() == 0)
        $fatal(1, "R beat for ID %0d with nothing outstanding", rid);
      number = read_serials[rid][0];
      beat   = exp_beat[number];
      if (beat == 0) burst_first_cycle = longint'(u_mem.cycle);
      if (first_r_cycle < 0) first_r_cycle = longint'(u_mem.cycle);
      last_r_cycle = longint'(u_mem.cycle);
      if (rresp != exp_resp[number])
        $fatal(
            1,
            "read %010h beat %0d: RRESP %0d, expected %0d",
            exp_addr[number],
            beat,
            rresp,
            exp_resp[number]
        );
      if (rresp == RESP_OKAY && rdata !== exp_data[number*16+beat])
        $fatal(1, "read %010h beat %0d: data mismatch", exp_addr[number], beat);
      if (rlast != (beat == exp_len[number]))
        $fatal(1, "read %010h beat %0d: RLAST %0d", exp_addr[number], beat, rlast);
      if (rresp != RESP_OKAY) errors_seen++;
      beats_checked++;
      if (rlast) begin
        void'(read_serials[rid].pop_front());
        release_burst(exp_addr[number], exp_len[number], 1'b0);
        reads_open--;
        bursts_checked++;
      end else begin
        exp_beat[number] = beat + 1;
      end
    end
  end

  always @(posedge clk) begin
    int     number;
    longint addr;
    if (!rst && bvalid && bready && monitors_on) begin
      if (write_serials[bid].size() == 0) $fatal(1, "B for ID %0d with nothing outstanding", bid);
      number = write_serials[bid].pop_front();
      last_b_cycle = longint'(u_mem.cycle);
      if (bresp != exp_resp[number])
        $fatal(
            1, "write %010h: BRESP %0d, expected %0d", exp_addr[number], bresp, exp_resp[number]
        );
      if (bresp == RESP_OKAY) begin
        for (int i = 0; i <= exp_len[number]; i++) begin
          addr = exp_addr[number] + longint'(i) * BEAT_BYTES;
          for (int k = 0; k < BEAT_WORDS; k++) begin
            for (int b = 0; b < 8; b++) begin
              if (exp_strb[number*16+i][8*k+b]) begin
                if (!shadow.exists((addr >> 3) + k)) shadow[(addr>>3)+k] = 64'h0;
                shadow[(addr>>3)+k][8*b+:8] = exp_data[number*16+i][64*k+8*b+:8];
              end
            end
          end
        end
      end else begin
        errors_seen++;
      end
      release_burst(exp_addr[number], exp_len[number], 1'b1);
      writes_open--;
      bursts_checked++;
    end
  end

  // ==========================================================================
  // Traffic phases
  // ==========================================================================
  task automatic traffic(input int count);
    fork
      begin
        longint addr;
        int     len;
        for (int n = 0; n < count; n++) begin
          pick_burst(1'b0, addr, len);
          issue_read(rand_below(IDS), addr, len);
          while (ar_queue.size() > 2) @(posedge clk);
        end
      end
      begin
        longint addr;
        int     len;
        for (int n = 0; n < count; n++) begin
          pick_burst(1'b1, addr, len);
          queue_write(rand_below(IDS), addr, len, 1'b0);
          while (aw_queue.size() > 2 || writes_open > 40) @(posedge clk);
        end
      end
    join
    drain();
  endtask

  task automatic drain();
    longint start = longint'(u_mem.cycle);
    while (reads_open != 0 || writes_open != 0) begin
      @(posedge clk);
      if (longint'(u_mem.cycle) - start > 100000) $fatal(1, "traffic did not drain");
    end
  endtask

  task automatic reset_pulse(input int cycles);
    rst <= 1'b1;
    repeat (cycles) @(posedge clk);
    foreach (read_serials[i]) read_serials[i].delete();
    foreach (write_serials[i]) write_serials[i].delete();
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    foreach (read_busy[i]) begin
      read_busy[i]  = 0;
      write_busy[i] = 0;
    end
    reads_open  = 0;
    writes_open = 0;
    rst <= 1'b0;
  endtask

  // Image with a comment, two address jumps and the last word of memory
  logic [63:0] image_top;

  task automatic write_image(input string path);
    int fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot write %s", path);
    $fdisplay(fd, "# memory model bench image");
    $fdisplay(fd, "@%010h", REGION_BASE);
    for (int i = 0; i < 64; i++) $fdisplay(fd, "%08h%08h", rand32(), rand32());
    $fdisplay(fd, "@%010h", REGION_BASE + 8184);
    for (int i = 0; i < 3; i++) $fdisplay(fd, "%08h%08h", rand32(), rand32());
    image_top = {rand32(), rand32()};
    $fdisplay(fd, "@%010h\n%016h", 40'hFF_FFFF_FFF8, image_top);
    $fclose(fd);
  endtask

  // ==========================================================================
  // Lite register traffic
  // ==========================================================================
  task automatic lite_traffic(input int count);
    logic [31:0] model [16];
    logic [31:0] value;
    int          index;
    foreach (model[i]) model[i] = u_regs.regs[i];
    for (int n = 0; n < count; n++) begin
      index = rand_below(16);
      if (rand_below(2) == 0) begin
        value = rand32();
        u_lite.write(16'(4 * index), value);
        model[index] = value;
      end else begin
        u_lite.read(16'(4 * index), value);
        if (value !== model[index])
          $fatal(1, "lite read %0d: %08h, expected %08h", index, value, model[index]);
      end
    end
  endtask

  // ==========================================================================
  // Fault injection, each fault must trip its assertion
  // ==========================================================================
  task automatic inject(input string name);
    u_mem.fatal_on_error = 1'b0;
    monitors_on = 1'b0;
    $display("injecting fault %s", name);
    repeat (10) @(posedge clk);
    case (name)
      "aw_hold": begin
        u_mem.stall_pct[2] = 100;
        queue_write(0, REGION_BASE, 0, 1'b1);
      end
      "ar_stable": begin
        u_mem.stall_pct[0] = 100;
        issue_read(0, REGION_BASE, 0);
      end
      "wlast": begin
        queue_write(0, REGION_BASE, 3, 1'b1);
      end
      "rlast": begin
        u_mem.inject_fault("rlast");
        issue_read(0, REGION_BASE, 3);
      end
      "bid": begin
        u_mem.inject_fault("bid");
      end
      "read_limit": begin
        u_mem.max_reads = 40;
        for (int n = 0; n < 34; n++) issue_read(n % IDS, REGION_BASE + longint'(n) * BEAT_BYTES, 0);
      end
      "cross4k": begin
        issue_read(0, REGION_BASE + 4096 - BEAT_BYTES, 1);
      end
      "valid_in_reset": begin
        rst           <= 1'b1;
        force_arvalid <= 1'b1;
        repeat (3) @(posedge clk);
        force_arvalid <= 1'b0;
        rst           <= 1'b0;
      end
      "lite_b": begin
        u_regs.drop_b = 1'b1;
        u_lite.set_delays(4, 1'b0);
        repeat (50) u_lite.write(16'h0004, rand32());
      end
      default: $fatal(1, "unknown fault %s", name);
    endcase
    repeat (2000) @(posedge clk);
    $fatal(1, "fault %s was not detected", name);
  endtask

  // ==========================================================================
  // Checker binding
  // ==========================================================================
  bind bxm_axi_mem bxm_axi4_checker #(
      .DW       (DW),
      .IW       (IW),
      .AW       (AW),
      .DUT_GATED(1'b0)
  ) u_axi4_checker (
      .clk    (clk),
      .rst    (rst),
      .awvalid(s_awvalid),
      .awready(s_awready),
      .awid   (s_awid),
      .awaddr (s_awaddr),
      .awlen  (s_awlen),
      .awsize (s_awsize),
      .awburst(s_awburst),
      .wvalid (s_wvalid),
      .wready (s_wready),
      .wdata  (s_wdata),
      .wstrb  (s_wstrb),
      .wlast  (s_wlast),
      .bvalid (s_bvalid),
      .bready (s_bready),
      .bid    (s_bid),
      .bresp  (s_bresp),
      .arvalid(s_arvalid),
      .arready(s_arready),
      .arid   (s_arid),
      .araddr (s_araddr),
      .arlen  (s_arlen),
      .arsize (s_arsize),
      .arburst(s_arburst),
      .rvalid (s_rvalid),
      .rready (s_rready),
      .rid    (s_rid),
      .rdata  (s_rdata),
      .rresp  (s_rresp),
      .rlast  (s_rlast)
  );

  bind tb_axi_bfm_regs bxm_axil_checker #(
      .DUT_GATED(1'b0)
  ) u_axil_checker (
      .clk    (clk),
      .rst    (rst),
      .awvalid(s_awvalid),
      .awready(s_awready),
      .awaddr (s_awaddr),
      .wvalid (s_wvalid),
      .wready (s_wready),
      .wdata  (s_wdata),
      .wstrb  (s_wstrb),
      .bvalid (s_bvalid),
      .bready (s_bready),
      .bresp  (s_bresp),
      .arvalid(s_arvalid),
      .arready(s_arready),
      .araddr (s_araddr),
      .rvalid (s_rvalid),
      .rready (s_rready),
      .rdata  (s_rdata),
      .rresp  (s_rresp)
  );

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  always @(posedge clk) begin
    if (u_mem.cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", MAX_CYCLES);
  end

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  initial begin
    int unsigned        seed;
    int                 mismatches;
    longint             addr;
    longint             cycle_mark;
    logic        [31:0] value;
    string              outdir;
    string              image;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("fault=%s", fault));
    rng_state = rng_state ^ {32'h0, seed};
    u_mem.set_seed(seed);
    u_lite.set_seed(seed);

    // Image load and compare
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    image = {outdir, "/image.hex"};
    write_image(image);
    u_mem.load_hex(image);
    u_mem.compare_hex(image, mismatches);
    if (mismatches != 0) $fatal(1, "image compare found %0d mismatches after load", mismatches);
    u_mem.poke(REGION_BASE + 8, ~u_mem.peek(REGION_BASE + 8));
    u_mem.compare_hex(image, mismatches);
    if (mismatches != 1) $fatal(1, "image compare found %0d mismatches, expected 1", mismatches);
    u_mem.poke(REGION_BASE + 8, ~u_mem.peek(REGION_BASE + 8));
    if (u_mem.peek(40'hFF_FFFF_FFF8) != image_top)
      $fatal(1, "image word at the top of memory not loaded");
    for (int i = 0; i < REGION_BEATS * BEAT_WORDS; i++) begin
      shadow[(REGION_BASE>>3)+i] = u_mem.peek(REGION_BASE + 8 * longint'(i));
    end

    // Reset with ready held low
    repeat (10) @(posedge clk);
    if (awready || wready || arready || bvalid || rvalid)
      $fatal(1, "memory model not quiet in reset");
    rst <= 1'b0;
    @(posedge clk);

    if (fault != "") inject(fault);

    // Fixed latency, one read and one write alone
    issue_read(3, REGION_BASE + 3 * BEAT_BYTES, 0);
    drain();
    if (first_r_cycle - last_ar_cycle != 200)
      $fatal(1, "read latency %0d, expected 200", first_r_cycle - last_ar_cycle);
    u_mem.watch_read(REGION_BASE + 4096 + 16);
    issue_read(4, REGION_BASE + 4096, 3);
    drain();
    if (u_mem.read_seen(REGION_BASE + 4096 + 16) != burst_first_cycle)
      $fatal(
          1,
          "watch recorded cycle %0d, first R beat at %0d",
          u_mem.read_seen(
              REGION_BASE + 4096 + 16
          ),
          burst_first_cycle
      );
    queue_write(5, REGION_BASE + 64 * BEAT_BYTES, 0, 1'b1);
    drain();
    if (last_b_cycle - last_w_cycle != 200)
      $fatal(1, "write latency %0d, expected 200", last_b_cycle - last_w_cycle);
    if (u_mem.write_seen(REGION_BASE + 64 * BEAT_BYTES) != last_w_cycle)
      $fatal(
          1,
          "write log %0d, W beat at %0d",
          u_mem.write_seen(
              REGION_BASE + 64 * BEAT_BYTES
          ),
          last_w_cycle
      );
    $display("fixed latency checks done");

    // Body write under a valid header, then under an invalid one
    addr = REGION_BASE + 32768;
    u_mem.fatal_on_error = 1'b0;
    mismatches = u_mem.error_count;
    u_mem.poke(addr, 64'h0000_0001_4F4D_5842);
    shadow[addr>>3] = 64'h0000_0001_4F4D_5842;
    u_mem.guard_body(addr, addr + 64, addr + 4096, 32'h4F4D_5842);
    queue_write(6, addr + 128, 0, 1'b1);
    drain();
    if (u_mem.error_count != mismatches + 1)
      $fatal(1, "body write under a valid header not flagged");
    u_mem.poke(addr, 64'h0);
    shadow[addr>>3] = 64'h0;
    queue_write(6, addr + 128, 0, 1'b1);
    drain();
    if (u_mem.error_count != mismatches + 1)
      $fatal(1, "body write under an invalid header flagged");
    u_mem.unguard_body(addr);
    u_mem.fatal_on_error = 1'b1;

    // In order, fixed latency, full outstanding
    traffic(300);
    $display("in-order traffic: %0d bursts, %0d beats", bursts_checked, beats_checked);
    if (u_mem.reorder_seen != 0)
      $fatal(1, "%0d bursts answered out of order with reordering off", u_mem.reorder_seen);

    // Random latency, reordering, backpressure, data ahead of address
    u_mem.set_latency(1, 300);
    u_mem.set_reorder(1'b1);
    u_mem.set_backpressure(30);
    tb_stall_pct = 30;
    gap_max = 2;
    w_lead_en = 1'b1;
    traffic(1500);
    $display(
        "random traffic: %0d bursts, %0d reordered, %0d interleaved, %0d data beats ahead of address",
        bursts_checked, u_mem.reorder_seen, u_mem.interleave_seen, u_mem.w_lead_seen);
    if (u_mem.reorder_seen == 0 || u_mem.interleave_seen == 0)
      $fatal(1, "no reordering or interleaving seen");
    if (u_mem.w_lead_seen == 0) $fatal(1, "no write data ahead of its address");

    // Error windows
    read_err_lo  = REGION_BASE + 8192;
    read_err_hi  = REGION_BASE + 12288;
    write_err_lo = REGION_BASE + 20480;
    write_err_hi = REGION_BASE + 24576;
    u_mem.add_error_window(longint'(read_err_lo), longint'(read_err_hi), "slverr", "read");
    u_mem.add_error_window(longint'(write_err_lo), longint'(write_err_hi), "decerr", "write");
    traffic(600);
    if (errors_seen == 0) $fatal(1, "no error responses seen");
    u_mem.clear_error_windows();
    read_err_hi  = 0;
    write_err_hi = 0;
    $display("error traffic: %0d error responses", errors_seen);

    // Reset with reads and writes outstanding, then an access in the first cycle
    u_mem.set_latency(200, 200);
    for (int n = 0; n < 20; n++) begin
      pick_burst(1'b0, addr, mismatches);
      issue_read(n, addr, mismatches);
    end
    for (int n = 0; n < 8; n++) begin
      pick_burst(1'b1, addr, mismatches);
      queue_write(n, addr, mismatches, 1'b0);
    end
    repeat (40) @(posedge clk);
    reset_pulse(5);
    cycle_mark = longint'(u_mem.cycle);
    issue_read(7, REGION_BASE, 15);
    drain();
    repeat (300) @(posedge clk);
    for (int i = 0; i < REGION_BEATS * BEAT_WORDS; i++) begin
      shadow[(REGION_BASE>>3)+i] = u_mem.peek(REGION_BASE + 8 * longint'(i));
    end
    u_mem.set_latency(1, 50);
    traffic(200);
    $display("reset under traffic: first read issued at cycle %0d", cycle_mark);

    // Lite master
    lite_traffic(200);
    u_lite.set_delays(4, 1'b1);
    u_regs.max_delay = 5;
    lite_traffic(400);
    $display("lite traffic: %0d writes, %0d reads", u_lite.writes_done, u_lite.reads_done);

    $display("cycles %0d, bursts %0d, beats %0d", u_mem.cycle, bursts_checked, beats_checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule

// ============================================================================
// Register responder for the lite master
// ============================================================================
module tb_axi_bfm_regs (
    input  logic        clk,
    input  logic        rst,
    input  logic        s_awvalid,
    output logic        s_awready,
    input  logic [15:0] s_awaddr,
    input  logic        s_wvalid,
    output logic        s_wready,
    input  logic [31:0] s_wdata,
    input  logic [ 3:0] s_wstrb,
    output logic        s_bvalid,
    input  logic        s_bready,
    output logic [ 1:0] s_bresp,
    input  logic        s_arvalid,
    output logic        s_arready,
    input  logic [15:0] s_araddr,
    output logic        s_rvalid,
    input  logic        s_rready,
    output logic [31:0] s_rdata,
    output logic [ 1:0] s_rresp
);

  logic [31:0] regs          [16];
  int          max_delay = 0;
  bit          drop_b = 1'b0;
  logic [15:0] write_addr;
  bit          have_addr;
  logic [31:0] write_data;
  logic [ 3:0] write_strb;
  bit          have_data;
  bit          reading;
  int          wait_count;

  initial foreach (regs[i]) regs[i] = 32'h1000_0000 + i;

  always @(posedge clk) begin
    if (rst) begin
      s_awready  <= 1'b0;
      s_wready   <= 1'b0;
      s_bvalid   <= 1'b0;
      s_arready  <= 1'b0;
      s_rvalid   <= 1'b0;
      have_addr  <= 1'b0;
      have_data  <= 1'b0;
      reading    <= 1'b0;
      wait_count <= 0;
    end else begin
      s_awready <= 1'b0;
      s_wready  <= 1'b0;
      s_arready <= 1'b0;

      // Write address and data, taken in either order
      if (s_awvalid && s_awready) begin
        write_addr <= s_awaddr;
        have_addr  <= 1'b1;
      end
      if (s_wvalid && s_wready) begin
        write_data <= s_wdata;
        write_strb <= s_wstrb;
        have_data  <= 1'b1;
      end
      if (s_arvalid && s_arready) begin
        s_rvalid   <= 1'b1;
        s_rdata    <= regs[s_araddr[5:2]];
        s_rresp    <= 2'b00;
        reading    <= 1'b1;
        wait_count <= (max_delay != 0) ? int'($urandom % unsigned'(max_delay + 1)) : 0;
      end
      if (s_bvalid && (s_bready || drop_b)) s_bvalid <= 1'b0;
      if (s_rvalid && s_rready) begin
        s_rvalid <= 1'b0;
        reading  <= 1'b0;
      end

      if (wait_count != 0) begin
        wait_count <= wait_count - 1;
      end else if (have_addr && have_data && !s_bvalid) begin
        for (int b = 0; b < 4; b++) begin
          if (write_strb[b]) regs[write_addr[5:2]][8*b+:8] <= write_data[8*b+:8];
        end
        have_addr  <= 1'b0;
        have_data  <= 1'b0;
        s_bvalid   <= 1'b1;
        s_bresp    <= 2'b00;
        wait_count <= (max_delay != 0) ? int'($urandom % unsigned'(max_delay + 1)) : 0;
      end else if (!have_addr && s_awvalid && !s_awready && !s_bvalid) begin
        s_awready <= 1'b1;
      end else if (!have_data && s_wvalid && !s_wready && !s_bvalid) begin
        s_wready <= 1'b1;
      end else if (s_arvalid && !s_arready && !s_rvalid && !reading && !have_addr && !have_data) begin
        s_arready <= 1'b1;
      end
    end
  end

endmodule
