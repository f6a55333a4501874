// ============================================================================
// tb_ksw.sv : bxm_ksw unit bench
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_ksw_defs.vh"

module tb_ksw;

  parameter integer LANES = 64;
  parameter integer AXI_DW = 512;
  parameter integer LOGN_MAX = 14;
  parameter integer LMAX = 8;
  parameter integer MAC_LANES = 64;

  localparam integer MW = `BXM_MW;
  localparam integer ROW_W = LANES * MW;
  localparam integer NMAX = 1 << LOGN_MAX;
  localparam integer LPS = 4;
  localparam integer COEF_PER_BEAT = AXI_DW / 64;
  localparam integer BEAT_BYTES = AXI_DW / 8;
  localparam integer KEY_BEATS = LANES / COEF_PER_BEAT;
  localparam integer WATCHDOG_CYCLES = 3_000_000;
  localparam integer KILL_BOUND = 100;
  localparam integer KEY_LATENCY = 60;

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
  logic                  ks_req_valid;
  logic                  ks_req_ready;
  logic                  ks_req_job;
  logic [          39:0] ks_req_addr;
  logic [          23:0] ks_req_bytes;
  logic [          31:0] ks_req_after;
  logic                  ks_req_first;
  logic                  ks_valid;
  logic                  ks_ready;
  logic [    AXI_DW-1:0] ks_data;
  logic                  ks_last;
  logic                  key_valid;
  logic                  key_ready;
  logic [    AXI_DW-1:0] key_data;

  bxm_ksw #(
      .LANES (LANES),
      .AXI_DW(AXI_DW),
      .LMAX  (LMAX),
      .MW    (MW)
  ) u_dut (
      .clk         (clk),
      .rst         (rst),
      .uop_valid   (uop_valid),
      .uop_ready   (uop_ready),
      .uop         (uop),
      .uop_done    (uop_done),
      .kill_valid  (kill_valid),
      .kill_job    (kill_job),
      .kill_ack    (kill_ack),
      .req_valid   (req_valid),
      .req_ready   (req_ready),
      .req_write   (req_write),
      .req_mode    (req_mode),
      .req_job     (req_job),
      .req_lp      (req_lp),
      .req_row     (req_row),
      .req_logn    (req_logn),
      .req_wdata   (req_wdata),
      .rd_valid    (rd_valid),
      .rd_data     (rd_data),
      .c_req_valid (c_req_valid),
      .c_req_ready (c_req_ready),
      .c_req_addr  (c_req_addr),
      .c_rsp_valid (c_rsp_valid),
      .c_rsp_data  (c_rsp_data),
      .ks_req_valid(ks_req_valid),
      .ks_req_ready(ks_req_ready),
      .ks_req_job  (ks_req_job),
      .ks_req_addr (ks_req_addr),
      .ks_req_bytes(ks_req_bytes),
      .ks_req_after(ks_req_after),
      .ks_req_first(ks_req_first),
      .ks_valid    (ks_valid),
      .ks_ready    (ks_ready),
      .ks_data     (ks_data),
      .ks_last     (ks_last),
      .key_valid   (key_valid),
      .key_ready   (key_ready),
      .key_data    (key_data)
  );

  // Every lane's result valid matches the fire-side count that the unit
  // writes its results by
  always @(posedge clk) begin
    if (!rst && (u_dut.lane_valid !== {LANES{u_dut.result_out}})) begin
      $fatal(1, "lane result valids %0h against the fire-side count %0d at cycle %0d",
             u_dut.lane_valid, u_dut.result_out, cycle);
    end
  end

  // --------------------------------------------------------------------------
  // Scratchpad and constant port
  // --------------------------------------------------------------------------
  bxm_unit_resp #(
      .LANES(LANES),
      .LPS  (LPS),
      .NMAX (NMAX),
      .UNIT ("bxm_ksw")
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
  end

  // --------------------------------------------------------------------------
  // Key memory and the key-stream client of bxm_dma
  // --------------------------------------------------------------------------
  typedef struct {
    longint addr;
    int     beats;
    int     ready_at;
  } key_read_t;

  key_read_t pending[$];
  bit        stream_open;
  int        stream_job;
  longint    body_base;
  longint    body_end;
  longint    block_base;
  longint    block_end;
  bit        beat_seen[];
  int        key_requests;
  int        short_requests;
  int        head_beat;
  int        ks_percent = 85;
  int        request_percent = 80;
  bit        drop_keys;

  function automatic logic [MW-1:0] key_word(input longint index);
    longint mixed;
    mixed = index * 64'h9E37_79B1 + 64'h1234_5;
    return mixed[MW-1:0] ^ MW'(index);
  endfunction

  // Requests are checked as they are taken
  always @(posedge clk) begin
    ks_req_ready <= ($urandom_range(99) < request_percent);
    if (!rst && ks_req_valid && !stream_open) $fatal(1, "key request without a key-stream micro-op");
    if (!rst && ks_req_valid && ks_req_ready) begin
      longint addr;
      longint bytes;
      longint beat;
      addr  = longint'(ks_req_addr);
      bytes = longint'(ks_req_bytes);
      if (ks_req_job != stream_job[0]) $fatal(1, "key request for job %0d", ks_req_job);
      if (addr % 64 != 0 || bytes % BEAT_BYTES != 0 || bytes == 0) begin
        $fatal(1, "key request %0h of %0d bytes not in whole beats", addr, bytes);
      end
      if (bytes > 16 * BEAT_BYTES) $fatal(1, "key request of %0d beats", bytes / BEAT_BYTES);
      if ((addr % 4096) + bytes > 4096) $fatal(1, "key request %0h of %0d bytes crosses 4 KiB", addr, bytes);
      // Only the lead up to the 16-beat grid and the rest after it are short
      if (bytes != 16 * BEAT_BYTES || addr % (16 * BEAT_BYTES) != 0) begin
        if ((addr + bytes) % (16 * BEAT_BYTES) != 0 && addr % (16 * BEAT_BYTES) != 0) begin
          $fatal(1, "short key request %0h of %0d bytes off the 16-beat grid", addr, bytes);
        end
        short_requests++;
      end
      if (addr < block_base || addr + bytes > block_end) $fatal(1, "key request %0h outside the block", addr);
      if (longint'(ks_req_after) != body_end - addr - bytes) begin
        $fatal(1, "key request %0h: after %0d, expected %0d", addr, ks_req_after, body_end - addr - bytes);
      end
      if (ks_req_first != (addr == body_base)) $fatal(1, "key request %0h: first flag %0d", addr, ks_req_first);
      for (beat = (addr - block_base) / BEAT_BYTES; beat < (addr + bytes - block_base) / BEAT_BYTES; beat++) begin
        if (beat_seen[beat]) $fatal(1, "key beat at %0h read twice", block_base + beat * BEAT_BYTES);
        beat_seen[beat] = 1'b1;
      end
      pending.push_back('{addr, int'(bytes / BEAT_BYTES), cycle + KEY_LATENCY + $urandom_range(40)});
      key_requests++;
    end
  end

  // Data in request order, held until taken
  always @(posedge clk) begin
    if (rst || drop_keys) begin
      ks_valid  <= 1'b0;
      head_beat = 0;
      pending.delete();
    end else begin
      if (ks_valid && ks_ready) begin
        head_beat = head_beat + 1;
        if (head_beat == pending[0].beats) begin
          void'(pending.pop_front());
          head_beat = 0;
        end
      end
      if (!ks_valid || ks_ready) begin
        ks_valid <= 1'b0;
        if (pending.size() != 0 && pending[0].ready_at <= cycle && $urandom_range(99) < ks_percent) begin
          longint beat_addr;
          beat_addr = pending[0].addr + longint'(head_beat) * BEAT_BYTES;
          for (int k = 0; k < COEF_PER_BEAT; k++) begin
            ks_data[k*64+:64] <= {28'h5A5A5A5, key_word((beat_addr - body_base) / 8 + k)};
          end
          ks_last  <= (head_beat == pending[0].beats - 1);
          ks_valid <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Key rows as bxm_mmul takes them
  // --------------------------------------------------------------------------
  int key_percent = 70;
  int key_beats;
  int key_n;
  int key_limbs;
  int key_target;
  bit key_closed;

  always @(posedge clk) begin
    key_ready <= ($urandom_range(99) < key_percent);
    if (!rst && key_valid && key_closed) $fatal(1, "key row offered after the stream ended");
    if (!rst && key_valid && key_ready) begin
      int row;
      int digit;
      int component;
      int beat;
      longint index;
      beat      = key_beats % KEY_BEATS;
      component = (key_beats / KEY_BEATS) % 2;
      digit     = (key_beats / KEY_BEATS / 2) % key_limbs;
      row       = key_beats / KEY_BEATS / 2 / key_limbs;
      for (int k = 0; k < COEF_PER_BEAT; k++) begin
        index = longint'(((key_target * key_limbs + digit) * 2 + component)) * key_n + row * LANES
                + beat * COEF_PER_BEAT + k;
        if (key_data[k*64+:64] !== {28'd0, key_word(index)}) begin
          $fatal(1, "key beat %0d (row %0d digit %0d component %0d) word %0d: %0h, expected %0h", key_beats,
                 row, digit, component, k, key_data[k*64+:64], key_word(index));
        end
      end
      key_beats++;
    end
  end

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
  // Micro-ops
  // --------------------------------------------------------------------------
  function automatic logic [`BXM_UOP_W-1:0] make_uop(input int job, input int op, input int src0,
                                                      input int src1, input int dst, input int mi,
                                                      input int logn, input int slot, input int limbs,
                                                      input int index, input logic [31:0] aux,
                                                      input logic [4:0] flags);
    logic [`BXM_UOP_W-1:0] word;
    word = '0;
    word[`BXM_UOP_JOB]   = job[0];
    word[`BXM_UOP_OP]    = 4'(op);
    word[`BXM_UOP_SRC0]  = 9'(src0);
    word[`BXM_UOP_SRC1]  = 9'(src1);
    word[`BXM_UOP_DST]   = 9'(dst);
    word[`BXM_UOP_MI]    = 5'(mi);
    word[`BXM_UOP_LOGN]  = 2'(logn);
    word[`BXM_UOP_SLOT]  = 3'(slot);
    word[`BXM_UOP_LIMBS] = 4'(limbs);
    word[`BXM_UOP_IDX]   = 4'(index);
    word[`BXM_UOP_COUNT] = 9'(limbs);
    word[`BXM_UOP_AUX]   = aux;
    word[`BXM_UOP_FLAGS] = flags;
    return word;
  endfunction

  task automatic send_uop(input logic [`BXM_UOP_W-1:0] word);
    uop_valid <= 1'b1;
    uop <= word;
    @(posedge clk);
    while (!uop_ready) @(posedge clk);
    uop_valid <= 1'b0;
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

  task automatic wait_ack(input int seen);
    int start;
    start = cycle;
    while (ack_count == seen) begin
      @(posedge clk);
      if (cycle - start > KILL_BOUND) $fatal(1, "kill_ack later than %0d cycles", KILL_BOUND);
    end
  endtask

  // --------------------------------------------------------------------------
  // Key-stream cases
  // --------------------------------------------------------------------------
  task automatic open_stream(input int job, input longint header, input int target, input int limbs,
                             input int logn);
    longint block_bytes;
    stream_job  = job;
    key_n       = 4096 << logn;
    key_limbs   = limbs;
    key_target  = target;
    key_beats   = 0;
    key_closed  = 1'b0;
    body_base   = header + 64;
    block_bytes = longint'(2 * limbs) * key_n * 8;
    body_end    = body_base + longint'(limbs + 1) * block_bytes;
    block_base  = body_base + longint'(target) * block_bytes;
    block_end   = block_base + block_bytes;
    beat_seen   = new[block_bytes / BEAT_BYTES];
    key_requests = 0;
    short_requests = 0;
    done_count  = 0;
    stream_open = 1'b1;
    send_uop(make_uop(job, `BXM_KSW_KSTREAM, 5, 0, 0, 0, logn, 0, limbs, target, header[37:6],
                      {3'b000, header[39:38]}));
  endtask

  task automatic run_stream(input int job, input longint header, input int target, input int limbs,
                            input int logn);
    int start;
    int expected;
    start = cycle;
    open_stream(job, header, target, limbs, logn);
    wait_done(1_000_000);
    stream_open = 1'b0;
    key_closed  = 1'b1;
    repeat (3) @(posedge clk);
    expected = (key_n / LANES) * 2 * limbs * KEY_BEATS;
    if (done_count != 1) $fatal(1, "%0d uop_done pulses for a key stream", done_count);
    if (key_beats != expected) $fatal(1, "%0d key beats, expected %0d", key_beats, expected);
    foreach (beat_seen[b]) if (!beat_seen[b]) $fatal(1, "key beat %0d of the block never read", b);
    if (short_requests != ((block_base % (16 * BEAT_BYTES) != 0) ? 4 * limbs : 0))
      $fatal(1, "%0d short key requests for %0d polynomials", short_requests, 2 * limbs);
    $display("key stream target %0d of %0d, N %0d: %0d requests (%0d short), %0d cycles for %0d beats",
             target, limbs, key_n, key_requests, short_requests, cycle - start, expected);
  endtask

  // --------------------------------------------------------------------------
  // Mod-down cases
  // --------------------------------------------------------------------------
  int            fd;
  int            case_op;
  int            case_limbs;
  int            case_index;
  int            case_logn;
  int            case_n;
  logic [MW-1:0] case_out[NMAX];
  logic [MW-1:0] case_in[3][NMAX];

  task automatic load_case();
    int code;
    code = $fscanf(fd, "%d %d %d %d", case_op, case_limbs, case_index, case_logn);
    if (code != 4) $fatal(1, "bad case header");
    case_n = 4096 << case_logn;
    for (int r = 0; r < 3; r++) begin
      for (int i = 0; i < case_n; i++) begin
        code = $fscanf(fd, "%h", case_in[r][i]);
        if (code != 1) $fatal(1, "bad input word");
      end
    end
    for (int i = 0; i < case_n; i++) begin
      code = $fscanf(fd, "%h", case_out[i]);
      if (code != 1) $fatal(1, "bad output word");
    end
  endtask

  // LP 0 holds the q_i row, LP 1 the top row, LP 2 the joined term, LP 3 the result
  function automatic logic [`BXM_UOP_W-1:0] mod_down_uop(input int job, input int slot);
    int src1;
    logic [31:0] aux;
    src1 = (case_op == `BXM_KSW_MODDROP) ? 1 : 2;
    aux  = (case_op == `BXM_KSW_MODDROP) ? 32'hFFFF_FFFF : 32'h0000_0001;
    return make_uop(job, case_op, 0, src1, 3, case_index, case_logn, slot, case_limbs, case_index, aux, 5'h1C);
  endfunction

  task automatic prepare_mod_down();
    for (int r = 0; r < 3; r++) for (int i = 0; i < case_n; i++) u_resp.mem[r][i] = case_in[r][i];
    for (int i = 0; i < case_n; i++) u_resp.mem[3][i] = MW'({$urandom(), $urandom()});
    u_resp.write_window(3, 3);
  endtask

  task automatic check_mod_down(input int index);
    for (int i = 0; i < case_n; i++) begin
      if (u_resp.mem[3][i] !== case_out[i]) begin
        $fatal(1, "case %0d (op %0d, l %0d, i %0d): coefficient %0d expected %0h got %0h (a %0h top %0h)",
               index, case_op, case_limbs, case_index, i, case_out[i], u_resp.mem[3][i], case_in[0][i],
               case_in[1][i]);
      end
    end
    for (int r = 0; r < 3; r++) begin
      for (int i = 0; i < case_n; i++) begin
        if (u_resp.mem[r][i] !== case_in[r][i]) $fatal(1, "case %0d: source LP %0d changed", index, r);
      end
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
    int    start;
    int    rows;
    int    sources;
    int    seen;
    int    kill_cycle;

    uop_valid     = 1'b0;
    uop           = '0;
    kill_valid    = 1'b0;
    kill_job      = 1'b0;
    stream_open   = 1'b0;
    drop_keys     = 1'b0;
    key_closed    = 1'b1;
    u_resp.write_window(-1, -1);
    u_resp.only_slot = 0;
    ks_data       = '0;
    ks_last       = 1'b0;

    // The generator is found by walking up from the run folder
    if (!$value$plusargs("outdir=%s", vec_dir)) vec_dir = ".";
    command = {
      "d=$PWD; while [ ! -f $d/dv/unit/ksw/gen_vectors.py ] && [ $d != / ]; do d=$(dirname $d); done; ",
      $sformatf("python3 $d/dv/unit/ksw/gen_vectors.py --lmax %0d --logn-max %0d --out %s", LMAX, LOGN_MAX,
                vec_dir)
    };
    rc = $system(command);
    if (rc != 0) $fatal(1, "vector generator failed (%0d)", rc);
    $readmemh({vec_dir, "/slot.hex"}, u_resp.words);
    fd = $fopen({vec_dir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open cases.txt");
    rc = $fscanf(fd, "%d", cases);

    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (20) @(posedge clk);
    if (key_requests != 0) $fatal(1, "key request before any micro-op");

    // Key streams: target P with the first flag, the last target at the largest N
    run_stream(0, 40'hC0_1234_5A40, 0, LMAX, 0);
    run_stream(1, 40'h3F_FFFF_FFC0, LMAX, LMAX, LOGN_MAX - 12);

    // Full rate on both sides keeps close to one beat per cycle
    ks_percent  = 100;
    key_percent = 100;
    start = cycle;
    run_stream(0, 40'h00_0ABC_0040, 1, LMAX, 0);
    if (cycle - start > key_beats + key_beats / 16 + 400) begin
      $fatal(1, "%0d cycles for %0d key beats at full rate", cycle - start, key_beats);
    end
    key_percent = 70;

    // Kill while key reads are outstanding, then a stream of the other job
    ks_percent = 40;
    open_stream(1, 40'h01_0000_0F80, 1, LMAX, 0);
    while (key_beats < 200) @(posedge clk);
    if (pending.size() == 0) $fatal(1, "no key reads outstanding at the kill");
    seen = ack_count;
    kill_cycle = cycle;
    kill_valid <= 1'b1;
    kill_job   <= 1'b1;
    @(posedge clk);
    if (ks_req_valid) $fatal(1, "key request offered in the kill cycle");
    stream_open = 1'b0;
    kill_valid <= 1'b0;
    drop_keys = 1'b1;
    @(posedge clk);
    drop_keys = 1'b0;
    key_closed = 1'b1;
    wait_ack(seen);
    $display("key stream killed after %0d beats, answered in %0d cycles", key_beats, cycle - kill_cycle);
    repeat (30) @(posedge clk);
    if (done_count != 0) $fatal(1, "uop_done after a kill");
    ks_percent = 85;
    run_stream(0, 40'h00_0000_1000, 2, 2, 0);

    // Kill while a key request waits, with earlier reads still outstanding
    open_stream(1, 40'h01_0000_2F80, 2, LMAX, 0);
    while (key_requests < 6) @(posedge clk);
    request_percent = 0;
    while (!(ks_req_valid && !ks_req_ready)) @(posedge clk);
    repeat (4) @(posedge clk);
    if (!ks_req_valid) $fatal(1, "key request withdrawn before the kill");
    if (pending.size() == 0) $fatal(1, "no key reads outstanding at the kill");
    seen = ack_count;
    kill_cycle = cycle;
    kill_valid <= 1'b1;
    kill_job   <= 1'b1;
    @(negedge clk);
    if (ks_req_valid || ks_ready || key_valid)
      $fatal(1, "key request, key beat or key row still offered in the kill cycle");
    @(posedge clk);
    kill_valid <= 1'b0;
    stream_open = 1'b0;
    key_closed  = 1'b1;
    drop_keys   = 1'b1;
    @(posedge clk);
    drop_keys = 1'b0;
    wait_ack(seen);
    $display("key stream killed with a request waiting after %0d requests, answered in %0d cycles",
             key_requests, cycle - kill_cycle);
    request_percent = 80;
    repeat (30) @(posedge clk);
    if (done_count != 0) $fatal(1, "uop_done after a kill with a request waiting");
    run_stream(0, 40'h00_0004_0000, 1, 2, 0);

    // Mod-down and modulus drop against the model
    for (int c = 0; c < cases; c++) begin
      load_case();
      prepare_mod_down();
      u_resp.only_slot = (c + 5) % 8;
      u_resp.grant_percent = (c == 0) ? 100 : 70;
      done_count = 0;
      u_resp.row_reads = 0;
      u_resp.row_writes = 0;
      start = cycle;
      send_uop(mod_down_uop(c % 2, u_resp.only_slot));
      wait_done(200_000);
      repeat (3) @(posedge clk);
      if (done_count != 1) $fatal(1, "case %0d: %0d uop_done pulses", c, done_count);
      check_mod_down(c);
      rows = case_n / LANES;
      sources = (case_op == `BXM_KSW_MODDOWN_ADD) ? 3 : 2;
      if (u_resp.row_reads != rows * sources || u_resp.row_writes != rows) begin
        $fatal(1, "case %0d: %0d reads and %0d writes for %0d rows", c, u_resp.row_reads, u_resp.row_writes, rows);
      end
      $display("mod-down case %0d (op %0d, l %0d, i %0d, N %0d): %0d cycles for %0d rows (grant %0d%%)", c,
               case_op, case_limbs, case_index, case_n, cycle - start, rows, u_resp.grant_percent);
      if (u_resp.grant_percent == 100 && (cycle - start) > rows * (sources + 1) + 60) begin
        $fatal(1, "case %0d: slower than one request per cycle", c);
      end
    end

    // Kill in the middle of a mod-down, then the last case again
    done_count = 0;
    prepare_mod_down();
    send_uop(mod_down_uop(1, u_resp.only_slot));
    repeat (150) @(posedge clk);
    seen = ack_count;
    pulse_kill(1);
    wait_ack(seen);
    repeat (30) @(posedge clk);
    if (done_count != 0) $fatal(1, "uop_done after a mod-down kill");

    // Kill of a job the unit holds nothing of
    seen = ack_count;
    pulse_kill(0);
    wait_ack(seen);

    prepare_mod_down();
    send_uop(mod_down_uop(0, u_resp.only_slot));
    wait_done(200_000);
    repeat (3) @(posedge clk);
    check_mod_down(cases);

    // Reset in the middle of a key stream, then a mod-down offered in the
    // first cycle after it
    open_stream(0, 40'h00_0200_0000, 0, 2, 0);
    while (key_beats < 100) @(posedge clk);
    rst <= 1'b1;
    @(posedge clk);
    stream_open = 1'b0;
    key_closed  = 1'b1;
    drop_keys   = 1'b1;
    repeat (2) @(posedge clk);
    drop_keys = 1'b0;
    expect_accept = 1'b1;
    rst <= 1'b0;
    prepare_mod_down();
    done_count = 0;
    uop_valid <= 1'b1;
    uop <= mod_down_uop(1, u_resp.only_slot);
    @(posedge clk);
    uop_valid <= 1'b0;
    wait_done(200_000);
    repeat (3) @(posedge clk);
    if (done_count != 1) $fatal(1, "%0d uop_done pulses after a reset", done_count);
    check_mod_down(cases + 1);

    $fclose(fd);
    $display("TEST PASSED");
    $finish;
  end

endmodule
