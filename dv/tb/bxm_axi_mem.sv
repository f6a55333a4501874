// ============================================================================
// bxm_axi_mem.sv : AXI4 slave memory model for card memory
// ============================================================================
module bxm_axi_mem #(
    parameter int DW   = 512,
    parameter int IW   = 5,
    parameter int AW   = 40,
    parameter int SALT = 0
) (
    input  logic            clk,
    input  logic            rst,
    input  logic            s_awvalid,
    output logic            s_awready,
    input  logic [  IW-1:0] s_awid,
    input  logic [  AW-1:0] s_awaddr,
    input  logic [     7:0] s_awlen,
    input  logic [     2:0] s_awsize,
    input  logic [     1:0] s_awburst,
    input  logic            s_wvalid,
    output logic            s_wready,
    input  logic [  DW-1:0] s_wdata,
    input  logic [DW/8-1:0] s_wstrb,
    input  logic            s_wlast,
    output logic            s_bvalid,
    input  logic            s_bready,
    output logic [  IW-1:0] s_bid,
    output logic [     1:0] s_bresp,
    input  logic            s_arvalid,
    output logic            s_arready,
    input  logic [  IW-1:0] s_arid,
    input  logic [  AW-1:0] s_araddr,
    input  logic [     7:0] s_arlen,
    input  logic [     2:0] s_arsize,
    input  logic [     1:0] s_arburst,
    output logic            s_rvalid,
    input  logic            s_rready,
    output logic [  IW-1:0] s_rid,
    output logic [  DW-1:0] s_rdata,
    output logic [     1:0] s_rresp,
    output logic            s_rlast
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int BEAT_BYTES = DW / 8;
  localparam int BEAT_WORDS = DW / 64;
  localparam int FULL_SIZE = $clog2(BEAT_BYTES);
  localparam int MAX_BEATS = 16;
  localparam int SLOTS = 64;
  localparam int W_EARLY = 16;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [1:0] BURST_INCR = 2'b01;

  localparam int CH_AR = 0;
  localparam int CH_R = 1;
  localparam int CH_AW = 2;
  localparam int CH_W = 3;
  localparam int CH_B = 4;

  localparam int DIR_READ = 1;
  localparam int DIR_WRITE = 2;
  localparam int DIR_BOTH = 3;

  // --------------------------------------------------------------------------
  // Settings, changed through the tasks below
  // --------------------------------------------------------------------------
  int          rd_lat_min = 200;
  int          rd_lat_max = 200;
  int          wr_lat_min = 200;
  int          wr_lat_max = 200;
  bit          reorder_en = 1'b0;
  int          stall_pct             [5] = '{default: 0};
  int          max_reads = 32;
  int          max_writes = 32;
  bit          fatal_on_error = 1'b1;
  logic [63:0] fill_word = 64'h0;
  bit          fault_rlast = 1'b0;
  bit          fault_bid = 1'b0;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    logic [1:0]      resp;
    int              dir;
  } window_t;
  window_t error_windows[$];

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int              min_cycles;
    int              max_cycles;
  } latency_window_t;
  latency_window_t latency_windows[$];

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    logic [31:0]     magic;
  } guard_t;
  guard_t                     body_guards                         [longint unsigned];

  // --------------------------------------------------------------------------
  // Storage and logs
  // --------------------------------------------------------------------------
  logic            [    63:0] mem                                 [longint unsigned];
  longint                     write_log                           [longint unsigned];
  longint                     read_watch                          [longint unsigned];
  longint                     b_watch                             [longint unsigned];
  longint unsigned            cycle = 0;
  int                         error_count = 0;
  int                         reorder_seen = 0;
  int                         interleave_seen = 0;
  int                         w_lead_seen = 0;
  logic            [    63:0] rng_state = 64'h9E37_79B9_7F4A_7C15;

  // --------------------------------------------------------------------------
  // Outstanding bursts, one slot each
  // --------------------------------------------------------------------------
  logic            [  IW-1:0] rd_id                               [SLOTS];
  longint unsigned            rd_addr                             [SLOTS];
  int                         rd_len                              [SLOTS];
  int                         rd_size                             [SLOTS];
  int                         rd_beat                             [SLOTS];
  logic            [     1:0] rd_resp                             [SLOTS];
  longint unsigned            rd_due                              [SLOTS];
  logic            [  DW-1:0] rd_data                             [SLOTS]            [MAX_BEATS];
  int                         rd_order                            [    $];
  int                         rd_free                             [    $];
  int                         rd_last_slot = -1;

  logic            [  IW-1:0] wr_id                               [SLOTS];
  longint unsigned            wr_addr                             [SLOTS];
  int                         wr_len                              [SLOTS];
  int                         wr_size                             [SLOTS];
  int                         wr_beats                            [SLOTS];
  bit                         wr_full                             [SLOTS];
  logic            [     1:0] wr_resp                             [SLOTS];
  longint unsigned            wr_due                              [SLOTS];
  logic            [  DW-1:0] wr_data                             [SLOTS]            [MAX_BEATS];
  logic            [DW/8-1:0] wr_strb                             [SLOTS]            [MAX_BEATS];
  int                         wr_order                            [    $];
  int                         wr_filling                          [    $];
  int                         wr_free                             [    $];

  typedef struct packed {
    logic [DW-1:0]   data;
    logic [DW/8-1:0] strb;
    logic            last;
  } wbeat_t;
  wbeat_t w_early   [$];

  // --------------------------------------------------------------------------
  // Output registers
  // --------------------------------------------------------------------------
  logic   awready_q;
  logic   wready_q;
  logic   arready_q;
  logic   bvalid_q;
  logic   rvalid_q;
  int     r_slot_q;
  int     b_slot_q;

  assign s_awready = awready_q && !rst;
  assign s_wready  = wready_q && !rst;
  assign s_arready = arready_q && !rst;
  assign s_bvalid  = bvalid_q && !rst;
  assign s_rvalid  = rvalid_q && !rst;

  // ==========================================================================
  // Settings
  // ==========================================================================
  task automatic set_seed(input int unsigned seed);
    rng_state = {32'h5DEE_CE66 ^ SALT, seed} ^ 64'h9E37_79B9_7F4A_7C15;
    if (rng_state == 64'h0) rng_state = 64'h1;
  endtask

  task automatic set_latency(input int min_cycles, input int max_cycles);
    if (min_cycles < 1 || max_cycles < min_cycles)
      $fatal(1, "axi_mem: bad latency %0d %0d", min_cycles, max_cycles);
    rd_lat_min = min_cycles;
    rd_lat_max = max_cycles;
    wr_lat_min = min_cycles;
    wr_lat_max = max_cycles;
  endtask

  // Write responses alone, after set_latency
  task automatic set_write_latency(input int min_cycles, input int max_cycles);
    if (min_cycles < 1 || max_cycles < min_cycles)
      $fatal(1, "axi_mem: bad write latency %0d %0d", min_cycles, max_cycles);
    wr_lat_min = min_cycles;
    wr_lat_max = max_cycles;
  endtask

  task automatic set_reorder(input bit enable);
    reorder_en = enable;
  endtask

  task automatic set_backpressure(input int pct);
    foreach (stall_pct[i]) stall_pct[i] = pct;
  endtask

  // One channel alone: ar, r, aw, w or b
  task automatic set_stall(input string channel, input int pct);
    if (pct < 0 || pct > 99) $fatal(1, "axi_mem: bad stall percentage %0d", pct);
    case (channel)
      "ar":    stall_pct[CH_AR] = pct;
      "r":     stall_pct[CH_R] = pct;
      "aw":    stall_pct[CH_AW] = pct;
      "w":     stall_pct[CH_W] = pct;
      "b":     stall_pct[CH_B] = pct;
      default: $fatal(1, "axi_mem: unknown channel %s", channel);
    endcase
  endtask

  task automatic add_error_window(input longint unsigned lo, input longint unsigned hi,
                                  input string kind, input string dir);
    window_t window;
    window.lo = lo;
    window.hi = hi;
    if (kind == "slverr") window.resp = RESP_SLVERR;
    else if (kind == "decerr") window.resp = RESP_DECERR;
    else $fatal(1, "axi_mem: unknown error kind %s", kind);
    if (dir == "read") window.dir = DIR_READ;
    else if (dir == "write") window.dir = DIR_WRITE;
    else if (dir == "both") window.dir = DIR_BOTH;
    else $fatal(1, "axi_mem: unknown error direction %s", dir);
    error_windows.push_back(window);
  endtask

  // Protocol faults for checker tests: "rlast" flips RLAST on the next beat,
  // "bid" sends one B with no write outstanding
  task automatic inject_fault(input string name);
    if (name == "rlast") fault_rlast = 1'b1;
    else if (name == "bid") fault_bid = 1'b1;
    else $fatal(1, "axi_mem: unknown fault %s", name);
  endtask

  task automatic clear_error_windows();
    error_windows.delete();
  endtask

  // Write responses of bursts that start in [lo, hi), ahead of set_write_latency
  task automatic add_latency_window(input longint unsigned lo, input longint unsigned hi,
                                    input int min_cycles, input int max_cycles);
    latency_window_t window;
    if (min_cycles < 1 || max_cycles < min_cycles || hi <= lo)
      $fatal(1, "axi_mem: bad latency window %010h %010h %0d %0d", lo, hi, min_cycles, max_cycles);
    window.lo = lo;
    window.hi = hi;
    window.min_cycles = min_cycles;
    window.max_cycles = max_cycles;
    latency_windows.push_back(window);
  endtask

  task automatic clear_latency_windows();
    latency_windows.delete();
  endtask

  // A committed write into [lo, hi) while the header word holds the magic is an error
  function automatic void guard_body(input longint unsigned header, input longint unsigned lo,
                                     input longint unsigned hi, input logic [31:0] magic);
    guard_t guard;
    guard.lo = lo;
    guard.hi = hi;
    guard.magic = magic;
    body_guards[header] = guard;
  endfunction

  function automatic void unguard_body(input longint unsigned header);
    body_guards.delete(header);
  endfunction

  // ==========================================================================
  // Backdoor access and logs
  // ==========================================================================
  function automatic logic [63:0] peek(input longint unsigned addr);
    longint unsigned word = addr >> 3;
    return mem.exists(word) ? mem[word] : fill_word;
  endfunction

  function automatic void poke(input longint unsigned addr, input logic [63:0] data);
    mem[addr>>3] = data;
  endfunction

  function automatic void clear_memory();
    mem.delete();
    body_guards.delete();
    write_log.delete();
    read_watch.delete();
    b_watch.delete();
  endfunction

  // Cycle of the first R beat carrying the byte after watch_read, else -1
  function automatic void watch_read(input longint unsigned addr);
    read_watch[addr>>3] = -1;
  endfunction

  function automatic longint read_seen(input longint unsigned addr);
    longint unsigned word = addr >> 3;
    return read_watch.exists(word) ? read_watch[word] : -1;
  endfunction

  // Cycle of the first B response of a burst covering the byte after watch_b, else -1
  function automatic void watch_b(input longint unsigned addr);
    b_watch[addr>>3] = -1;
  endfunction

  function automatic longint b_seen(input longint unsigned addr);
    longint unsigned word = addr >> 3;
    return b_watch.exists(word) ? b_watch[word] : -1;
  endfunction

  // Cycle of the last W beat that wrote the byte, else -1
  function automatic longint write_seen(input longint unsigned addr);
    longint unsigned word = addr >> 3;
    return write_log.exists(word) ? write_log[word] : -1;
  endfunction

  // Image files: "@addr" lines set the address, 16 hex digits store a word
  task automatic parse_hex(input string path, input bit compare, output int words,
                           output int mismatches);
    int                     fd;
    int                     count;
    string                  line;
    longint unsigned        addr;
    logic            [63:0] value;
    logic            [63:0] actual;

    words = 0;
    mismatches = 0;
    addr = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "axi_mem: cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n" || line[0] == 8'h0D) continue;
      if (line[0] == "@") begin
        count = $sscanf(line.substr(1, line.len() - 1), "%h", addr);
        if (count != 1 || addr[2:0] != 3'b000)
          $fatal(1, "axi_mem: bad address line in %s: %s", path, line);
        continue;
      end
      count = $sscanf(line, "%h", value);
      if (count != 1) $fatal(1, "axi_mem: bad data line in %s: %s", path, line);
      if (compare) begin
        actual = peek(addr);
        if (actual !== value) begin
          if (mismatches < 10)
            $display(
                "axi_mem: %s mismatch at %010h: expected %016h, found %016h",
                path,
                addr,
                value,
                actual
            );
          mismatches++;
        end
      end else begin
        poke(addr, value);
      end
      addr += 8;
      words++;
    end
    $fclose(fd);
  endtask

  task automatic load_hex(input string path);
    int words;
    int mismatches;
    parse_hex(path, 1'b0, words, mismatches);
  endtask

  task automatic compare_hex(input string path, output int mismatches);
    int words;
    parse_hex(path, 1'b1, words, mismatches);
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic int unsigned rand32();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int rand_range(input int lo, input int hi);
    if (hi <= lo) return lo;
    return lo + int'(rand32() % unsigned'(hi - lo + 1));
  endfunction

  function automatic bit stall(input int channel);
    if (stall_pct[channel] <= 0) return 1'b0;
    return (rand32() % 100) < unsigned'(stall_pct[channel]);
  endfunction

  function automatic void protocol_error(input string text);
    error_count++;
    if (fatal_on_error) $fatal(1, "axi_mem: cycle %0d: %s", cycle, text);
    else $display("axi_mem: cycle %0d: error: %s", cycle, text);
  endfunction

  // Byte address of beat i of an INCR burst
  function automatic longint unsigned beat_addr(input longint unsigned addr, input int size,
                                                input int i);
    longint unsigned bytes = longint'(1) << size;
    if (i == 0) return addr;
    return (addr & ~(bytes - 1)) + longint'(i) * bytes;
  endfunction

  function automatic void check_burst(input string name, input longint unsigned addr, input int len,
                                      input int size, input logic [1:0] burst);
    longint unsigned last;
    if (burst != BURST_INCR)
      protocol_error($sformatf("%s burst type %0d at %010h is not INCR", name, burst, addr));
    if (len + 1 > MAX_BEATS)
      protocol_error($sformatf("%s burst of %0d beats at %010h", name, len + 1, addr));
    if (size > FULL_SIZE) protocol_error($sformatf("%s size %0d wider than the bus", name, size));
    last = beat_addr(addr, size, len) | ((longint'(1) << size) - 1);
    if ((addr >> 12) != (last >> 12))
      protocol_error($sformatf("%s burst %010h to %010h crosses 4 KiB", name, addr, last));
  endfunction

  function automatic logic [1:0] window_resp(input longint unsigned addr, input int len,
                                             input int size, input int dir);
    longint unsigned last = beat_addr(addr, size, len) | ((longint'(1) << size) - 1);
    foreach (error_windows[k]) begin
      if ((error_windows[k].dir & dir) != 0 && addr < error_windows[k].hi && last >= error_windows[k].lo)
        return error_windows[k].resp;
    end
    return RESP_OKAY;
  endfunction

  function automatic int write_delay(input longint unsigned addr);
    foreach (latency_windows[k]) begin
      if (addr >= latency_windows[k].lo && addr < latency_windows[k].hi)
        return rand_range(latency_windows[k].min_cycles, latency_windows[k].max_cycles);
    end
    return rand_range(wr_lat_min, wr_lat_max);
  endfunction

  function automatic logic [DW-1:0] read_beat(input longint unsigned addr);
    logic [DW-1:0] beat;
    longint unsigned base = (addr >> FULL_SIZE) << (FULL_SIZE - 3);
    for (int k = 0; k < BEAT_WORDS; k++) beat[64*k+:64] = peek((base + longint'(k)) << 3);
    return beat;
  endfunction

  function automatic void check_guards(input longint unsigned addr);
    longint unsigned lo = (addr >> FULL_SIZE) << FULL_SIZE;
    logic [63:0] header;
    foreach (body_guards[h]) begin
      if (lo + BEAT_BYTES <= body_guards[h].lo || lo >= body_guards[h].hi) continue;
      header = peek(h);
      if (header[31:0] == body_guards[h].magic)
        protocol_error($sformatf("body write at %010h under the valid header at %010h", lo, h));
    end
  endfunction

  function automatic void write_beat(input longint unsigned addr, input logic [DW-1:0] data,
                                     input logic [DW/8-1:0] strb);
    longint unsigned base = (addr >> FULL_SIZE) << (FULL_SIZE - 3);
    logic [63:0] word;
    if (body_guards.num() != 0) check_guards(addr);
    for (int k = 0; k < BEAT_WORDS; k++) begin
      if (strb[8*k+:8] == 8'h00) continue;
      word = peek((base + longint'(k)) << 3);
      for (int b = 0; b < 8; b++) if (strb[8*k+b]) word[8*b+:8] = data[64*k+8*b+:8];
      mem[base+longint'(k)] = word;
    end
  endfunction

  function automatic void log_beat_write(input longint unsigned addr, input logic [DW/8-1:0] strb);
    longint unsigned base = (addr >> FULL_SIZE) << (FULL_SIZE - 3);
    for (int k = 0; k < BEAT_WORDS; k++) begin
      if (strb[8*k+:8] != 8'h00) write_log[base+longint'(k)] = longint'(cycle);
    end
  endfunction

  function automatic void log_beat_read(input longint unsigned addr);
    longint unsigned base = (addr >> FULL_SIZE) << (FULL_SIZE - 3);
    if (read_watch.num() == 0) return;
    for (int k = 0; k < BEAT_WORDS; k++) begin
      if (read_watch.exists(base + longint'(k)) && read_watch[base+longint'(k)] < 0)
        read_watch[base+longint'(k)] = longint'(cycle);
    end
  endfunction

  function automatic void log_b(input longint unsigned addr, input int len, input int size);
    longint unsigned lo = addr >> 3;
    longint unsigned hi = (beat_addr(addr, size, len) | ((longint'(1) << size) - 1)) >> 3;
    if (b_watch.num() == 0) return;
    foreach (b_watch[word])
    if (word >= lo && word <= hi && b_watch[word] < 0) b_watch[word] = longint'(cycle);
  endfunction

  // Oldest burst of an ID is the only one that may answer
  function automatic bit first_of_id(ref int order[$], input int position,
                                     ref logic [IW-1:0] ids[SLOTS]);
    for (int k = 0; k < position; k++) if (ids[order[k]] == ids[order[position]]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void reset_state();
    rd_order.delete();
    rd_free.delete();
    wr_order.delete();
    wr_filling.delete();
    wr_free.delete();
    w_early.delete();
    for (int s = 0; s < SLOTS; s++) begin
      rd_free.push_back(s);
      wr_free.push_back(s);
    end
    rd_last_slot = -1;
  endfunction

  initial reset_state();

  // ==========================================================================
  // Cycle counter
  // ==========================================================================
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Read channels
  // ==========================================================================
  always @(posedge clk) begin
    int slot;
    int candidates[$];
    longint unsigned addr;

    if (rst) begin
      rd_order.delete();
      rd_free.delete();
      for (int s = 0; s < SLOTS; s++) rd_free.push_back(s);
      rd_last_slot = -1;
      arready_q <= 1'b0;
      rvalid_q  <= 1'b0;
      r_slot_q  <= -1;
    end else begin

      // R beat handed over
      if (s_rvalid && s_rready) begin
        slot = r_slot_q;
        log_beat_read(beat_addr(rd_addr[slot], rd_size[slot], rd_beat[slot]));
        rd_last_slot = slot;
        if (rd_beat[slot] == rd_len[slot]) begin
          foreach (rd_order[k]) begin
            if (rd_order[k] == slot) begin
              if (k != 0) reorder_seen++;
              rd_order.delete(k);
              break;
            end
          end
          rd_free.push_back(slot);
          rd_last_slot = -1;
        end else begin
          rd_beat[slot]++;
        end
      end

      // AR accepted
      if (s_arvalid && s_arready) begin
        slot = rd_free.pop_front();
        addr = longint'(s_araddr);
        check_burst("read", addr, int'(s_arlen), int'(s_arsize), s_arburst);
        rd_id[slot]   = s_arid;
        rd_addr[slot] = addr;
        rd_len[slot]  = (int'(s_arlen) < MAX_BEATS) ? int'(s_arlen) : MAX_BEATS - 1;
        rd_size[slot] = int'(s_arsize);
        rd_beat[slot] = 0;
        rd_resp[slot] = window_resp(addr, rd_len[slot], rd_size[slot], DIR_READ);
        rd_due[slot]  = cycle + longint'(rand_range(rd_lat_min, rd_lat_max));
        for (int i = 0; i <= rd_len[slot]; i++) begin
          rd_data[slot][i] = (rd_resp[slot] == RESP_OKAY) ?
              read_beat(beat_addr(addr, rd_size[slot], i)) : '0;
        end
        rd_order.push_back(slot);
      end

      // Next R beat
      if (!s_rvalid || s_rready) begin
        candidates.delete();
        if (!reorder_en && rd_last_slot >= 0) begin
          candidates.push_back(rd_last_slot);
        end else begin
          foreach (rd_order[k]) begin
            if (rd_due[rd_order[k]] > cycle + 1) begin
              if (!reorder_en) break;
              continue;
            end
            if (!reorder_en) begin
              candidates.push_back(rd_order[k]);
              break;
            end
            if (first_of_id(rd_order, k, rd_id)) candidates.push_back(rd_order[k]);
          end
        end
        if (candidates.size() != 0 && !stall(CH_R)) begin
          slot = candidates[rand32()%candidates.size()];
          if (rd_last_slot >= 0 && slot != rd_last_slot) interleave_seen++;
          rvalid_q <= 1'b1;
          r_slot_q <= slot;
          s_rid    <= rd_id[slot];
          s_rdata  <= rd_data[slot][rd_beat[slot]];
          s_rresp  <= rd_resp[slot];
          s_rlast  <= (rd_beat[slot] == rd_len[slot]) ^ fault_rlast;
          fault_rlast = 1'b0;
        end else begin
          rvalid_q <= 1'b0;
        end
      end

      arready_q <= (rd_order.size() < max_reads) && (rd_free.size() != 0) && !stall(CH_AR);
    end
  end

  // ==========================================================================
  // Write channels
  // ==========================================================================
  always @(posedge clk) begin
    int              slot;
    int              candidates[$];
    wbeat_t          beat;
    longint unsigned addr;

    if (rst) begin
      wr_order.delete();
      wr_filling.delete();
      wr_free.delete();
      w_early.delete();
      for (int s = 0; s < SLOTS; s++) wr_free.push_back(s);
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
      bvalid_q  <= 1'b0;
      b_slot_q  <= -1;
    end else begin

      // B handed over, data becomes visible
      // A stray response from fault injection has no slot
      if (s_bvalid && s_bready && b_slot_q >= 0) begin
        slot = b_slot_q;
        log_b(wr_addr[slot], wr_len[slot], wr_size[slot]);
        if (wr_resp[slot] == RESP_OKAY)
          for (int i = 0; i <= wr_len[slot]; i++) begin
            write_beat(beat_addr(wr_addr[slot], wr_size[slot], i), wr_data[slot][i],
                       wr_strb[slot][i]);
          end
        foreach (wr_order[k]) begin
          if (wr_order[k] == slot) begin
            wr_order.delete(k);
            break;
          end
        end
        wr_free.push_back(slot);
      end

      // AW accepted
      if (s_awvalid && s_awready) begin
        slot = wr_free.pop_front();
        addr = longint'(s_awaddr);
        check_burst("write", addr, int'(s_awlen), int'(s_awsize), s_awburst);
        wr_id[slot]    = s_awid;
        wr_addr[slot]  = addr;
        wr_len[slot]   = (int'(s_awlen) < MAX_BEATS) ? int'(s_awlen) : MAX_BEATS - 1;
        wr_size[slot]  = int'(s_awsize);
        wr_beats[slot] = 0;
        wr_full[slot]  = 1'b0;
        wr_resp[slot]  = window_resp(addr, wr_len[slot], wr_size[slot], DIR_WRITE);
        wr_order.push_back(slot);
        wr_filling.push_back(slot);
      end

      // W accepted
      if (s_wvalid && s_wready) begin
        beat.data = s_wdata;
        beat.strb = s_wstrb;
        beat.last = s_wlast;
        if (wr_filling.size() == 0) w_lead_seen++;
        w_early.push_back(beat);
      end

      // Match W beats to their bursts
      while (w_early.size() != 0 && wr_filling.size() != 0) begin
        beat = w_early.pop_front();
        slot = wr_filling[0];
        wr_data[slot][wr_beats[slot]] = beat.data;
        wr_strb[slot][wr_beats[slot]] = beat.strb;
        if (wr_resp[slot] == RESP_OKAY)
          log_beat_write(beat_addr(wr_addr[slot], wr_size[slot], wr_beats[slot]), beat.strb);
        if (beat.last != (wr_beats[slot] == wr_len[slot]))
          protocol_error($sformatf(
                         "WLAST %0d on beat %0d of a %0d-beat write to %010h",
                         beat.last,
                         wr_beats[slot],
                         wr_len[slot] + 1,
                         wr_addr[slot]
                         ));
        if (wr_beats[slot] == wr_len[slot]) begin
          wr_full[slot] = 1'b1;
          wr_due[slot]  = cycle + longint'(write_delay(wr_addr[slot]));
          void'(wr_filling.pop_front());
        end else begin
          wr_beats[slot]++;
        end
      end

      // Next B
      if (!s_bvalid || s_bready) begin
        candidates.delete();
        foreach (wr_order[k]) begin
          slot = wr_order[k];
          if (!wr_full[slot] || wr_due[slot] > cycle + 1) begin
            if (!reorder_en) break;
            continue;
          end
          if (!reorder_en) begin
            candidates.push_back(slot);
            break;
          end
          if (first_of_id(wr_order, k, wr_id)) candidates.push_back(slot);
        end
        if (fault_bid && wr_order.size() == 0) begin
          fault_bid = 1'b0;
          bvalid_q <= 1'b1;
          b_slot_q <= -1;
          s_bid    <= '0;
          s_bresp  <= RESP_OKAY;
        end else if (candidates.size() != 0 && !stall(CH_B)) begin
          slot = candidates[rand32()%candidates.size()];
          bvalid_q <= 1'b1;
          b_slot_q <= slot;
          s_bid    <= wr_id[slot];
          s_bresp  <= wr_resp[slot];
        end else begin
          bvalid_q <= 1'b0;
        end
      end

      awready_q <= (wr_order.size() < max_writes) && (wr_free.size() != 0) && !stall(CH_AW);
      wready_q  <= (w_early.size() < W_EARLY) && !stall(CH_W);
    end
  end

endmodule
