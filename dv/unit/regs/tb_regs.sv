// ============================================================================
// tb_regs.sv : register map, interrupts, soft reset and slot load
// ============================================================================
`timescale 1ns / 1ps
`include "bxm_defs.vh"
`include "bxm_regs_defs.vh"

module tb_regs #(
    parameter LANES     = 64,
    parameter AXI_DW    = 512,
    parameter LOGN_MAX  = 14,
    parameter LMAX      = 8,
    parameter MAC_LANES = 64
);

  localparam int CLIENTS = `BXM_CP_COUNT;
  localparam int WPB = AXI_DW / 64;
  localparam int IMAGE_WORDS = 8 + `BXM_SLOT_WORDS;
  localparam int BEATS = IMAGE_WORDS / WPB;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam logic [39:0] LOAD_ADDR = 40'h12_3456_7840;

  // Image kinds
  localparam int IMG_GOOD = 0;
  localparam int IMG_BAD_CRC = 1;
  localparam int IMG_BAD_LOGN = 2;
  localparam int IMG_EVEN_P = 3;
  localparam int IMG_MU_HIGH = 4;
  localparam int IMG_MU_LOW = 5;
  localparam int IMG_BAD_MAGIC = 6;
  localparam int IMG_BAD_NB = 7;
  localparam int IMG_BAD_T = 8;
  localparam int IMG_NOISE_FIELD = 9;
  localparam int IMG_SMALL_P = 10;
  localparam int IMG_MU_ZERO = 11;
  localparam int IMG_NB_OVER = 12;
  localparam int IMG_NB_FEWER = 13;
  localparam int IMG_NOT_ROOT = 14;
  localparam int IMG_MU_UPPER = 15;
  localparam int IMG_MU_TOP = 16;
  localparam int IMG_P_UPPER = 17;
  localparam int IMG_P_TOP = 18;
  localparam int IMG_UNUSED_UPPER = 19;

  // One header rule broken each
  localparam int IMG_TYPE_CT = 20;
  localparam int IMG_WORD0_RESERVED = 21;
  localparam int IMG_WORD1_RESERVED = 22;
  localparam int IMG_GALOIS_SET = 23;
  localparam int IMG_LEVEL_SET = 24;
  localparam int IMG_WORD2_RESERVED = 25;
  localparam int IMG_WORD3_RESERVED = 26;
  localparam int IMG_LENGTH_LONG = 27;
  localparam int IMG_WORD5_SET = 28;
  localparam int IMG_WORD6_SET = 29;
  localparam int IMG_WORD7_SET = 30;
  localparam int IMG_MAGIC_AND_CRC = 31;

  // One field rule broken each
  localparam int IMG_BODY_PSID = 32;
  localparam int IMG_LOGN_ABOVE = 33;
  localparam int IMG_LOGN_BELOW = 34;
  localparam int IMG_BODY_LOGN_BELOW = 35;
  localparam int IMG_HEADER_LOGN_BELOW = 36;
  localparam int IMG_LIMBS_ZERO = 37;
  localparam int IMG_LIMBS_ABOVE = 38;
  localparam int IMG_BODY_LIMBS_BELOW = 39;
  localparam int IMG_HEADER_LIMBS_BELOW = 40;
  localparam int IMG_NB_ZERO = 41;
  localparam int IMG_MTILDE_ABOVE = 42;
  localparam int IMG_MTILDE_BELOW = 43;
  localparam int IMG_T_UPPER = 44;
  localparam int IMG_P_BELOW_RANGE = 45;
  localparam int IMG_P_FAR_BELOW = 46;
  localparam int IMG_P_ABOVE_RANGE = 47;

  // One MU off each, moduli just above 2^35 or, for HIGH, just below 2^36
  localparam int IMG_MU_B0_MINUS_1 = 48;
  localparam int IMG_MU_B0_PLUS_2 = 49;
  localparam int IMG_MU_Q0_PLUS_32 = 50;
  localparam int IMG_MU_QLAST_PLUS_2POW20 = 51;
  localparam int IMG_GOOD_HIGH = 52;
  localparam int IMG_HIGH_MU_B0_PLUS_1 = 53;
  localparam int IMG_HIGH_MU_B0_MINUS_1 = 54;
  localparam int IMG_HIGH_MU_P_PLUS_2 = 55;
  localparam int IMG_HIGH_MU_MSK_PLUS_32 = 56;
  localparam int IMG_HIGH_MU_Q0_PLUS_2POW20 = 57;
  localparam int IMG_HIGH_MU_BLAST_PLUS_2POW20 = 58;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  // ==========================================================================
  // DUT signals
  // ==========================================================================
  logic                                  s_awvalid = 1'b0;
  logic                                  s_awready;
  logic [                          15:0] s_awaddr = '0;
  logic                                  s_wvalid = 1'b0;
  logic                                  s_wready;
  logic [                          31:0] s_wdata = '0;
  logic [                           3:0] s_wstrb = '0;
  logic                                  s_bvalid;
  logic                                  s_bready = 1'b1;
  logic [                           1:0] s_bresp;
  logic                                  s_arvalid = 1'b0;
  logic                                  s_arready;
  logic [                          15:0] s_araddr = '0;
  logic                                  s_rvalid;
  logic                                  s_rready = 1'b1;
  logic [                          31:0] s_rdata;
  logic [                           1:0] s_rresp;
  logic [                           3:0] irq;
  logic [                       4*40-1:0] ring_base;
  logic [ 4*`BXM_RING_LOG2_W-1:0]        ring_size_log2;
  logic [  4*`BXM_RING_IDX_W-1:0]        ring_tail;
  logic [                       4*40-1:0] ring_cq_base;
  logic [  4*`BXM_RING_IDX_W-1:0]        ring_head = '0;
  logic                                  enable;
  logic [                          31:0] watchdog_limit;
  logic [                           7:0] slot_loaded;
  logic [                           7:0] slot_block;
  logic [                           7:0] slot_busy = '0;
  logic [                           1:0] job_busy = '0;
  logic                                  cpl_drive = 1'b0;
  logic [                           1:0] cpl_ring = '0;
  logic                                  err_drive = 1'b0;
  logic [                           7:0] err_count_code = '0;
  logic                                  cpl_valid;
  logic                                  err_count_valid;
  logic                                  w1c_race = 1'b0;
  logic                                  count_race = 1'b0;
  logic                                  srst_req;
  logic                                  srst_quiet = 1'b0;
  logic                                  soft_clear;
  logic                                  ntt_active = 1'b0;
  logic                                  ntt_fire = 1'b0;
  logic                                  ecc_corr_drive = 1'b0;
  logic                                  ecc_uncorr_drive = 1'b0;
  logic                                  ecc_corr;
  logic                                  ecc_uncorr;
  logic [                           5:0] ecc_log_bank = '0;
  logic [                          14:0] ecc_log_word = '0;
  logic [                           2:0] ecc_log_req = '0;
  logic                                  ecc_log_job = 1'b0;
  logic                                  ulog_race = 1'b0;
  logic                                  clog_race = 1'b0;
  logic                                  sl_req_valid;
  logic                                  sl_req_ready = 1'b0;
  logic [                          39:0] sl_req_addr;
  logic [                          23:0] sl_req_bytes;
  logic                                  sl_rsp_valid = 1'b0;
  logic [                    AXI_DW-1:0] sl_rsp_data = '0;
  logic                                  sl_rsp_last = 1'b0;
  logic                                  sl_rsp_err = 1'b0;
  logic [                   CLIENTS-1:0] c_req_valid = '0;
  logic [                   CLIENTS-1:0] c_req_ready;
  logic [   CLIENTS*`BXM_CP_ADDR_W-1:0]  c_req_addr = '0;
  logic [                   CLIENTS-1:0] c_rsp_valid;
  logic [                CLIENTS*64-1:0] c_rsp_data;

  // The race terms raise an event in the exact cycle a write is applied
  assign cpl_valid = cpl_drive ||
      (w1c_race && dut.write_fire && (dut.waddr == ring_reg(1, `BXM_RING_INT_STATUS)));
  assign err_count_valid = err_drive ||
      (count_race && dut.write_fire && (dut.waddr == `BXM_REG_ERR_BASE + 16'h14));
  assign ecc_uncorr = ecc_uncorr_drive ||
      (ulog_race && dut.write_fire && (dut.waddr == `BXM_REG_ECC_ULOG));
  assign ecc_corr = ecc_corr_drive ||
      (clog_race && dut.write_fire && (dut.waddr == `BXM_REG_ECC_CLOG));

  bxm_regs #(
      .LANES    (LANES),
      .AXI_DW   (AXI_DW),
      .LOGN_MAX (LOGN_MAX),
      .LMAX     (LMAX),
      .MAC_LANES(MAC_LANES)
  ) dut (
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
      .s_bready       (s_bready),
      .s_bresp        (s_bresp),
      .s_arvalid      (s_arvalid),
      .s_arready      (s_arready),
      .s_araddr       (s_araddr),
      .s_rvalid       (s_rvalid),
      .s_rready       (s_rready),
      .s_rdata        (s_rdata),
      .s_rresp        (s_rresp),
      .irq            (irq),
      .ring_base      (ring_base),
      .ring_size_log2 (ring_size_log2),
      .ring_tail      (ring_tail),
      .ring_cq_base   (ring_cq_base),
      .ring_head      (ring_head),
      .enable         (enable),
      .watchdog_limit (watchdog_limit),
      .slot_loaded    (slot_loaded),
      .slot_block     (slot_block),
      .slot_busy      (slot_busy),
      .job_busy       (job_busy),
      .cpl_valid      (cpl_valid),
      .cpl_ring       (cpl_ring),
      .err_count_valid(err_count_valid),
      .err_count_code (err_count_code),
      .srst_req       (srst_req),
      .srst_quiet     (srst_quiet),
      .soft_clear     (soft_clear),
      .ntt_active     (ntt_active),
      .ntt_fire       (ntt_fire),
      .ecc_corr       (ecc_corr),
      .ecc_uncorr     (ecc_uncorr),
      .ecc_log_bank   (ecc_log_bank),
      .ecc_log_word   (ecc_log_word),
      .ecc_log_req    (ecc_log_req),
      .ecc_log_job    (ecc_log_job),
      .sl_req_valid   (sl_req_valid),
      .sl_req_ready   (sl_req_ready),
      .sl_req_addr    (sl_req_addr),
      .sl_req_bytes   (sl_req_bytes),
      .sl_rsp_valid   (sl_rsp_valid),
      .sl_rsp_data    (sl_rsp_data),
      .sl_rsp_last    (sl_rsp_last),
      .sl_rsp_err     (sl_rsp_err),
      .c_req_valid    (c_req_valid),
      .c_req_ready    (c_req_ready),
      .c_req_addr     (c_req_addr),
      .c_rsp_valid    (c_rsp_valid),
      .c_rsp_data     (c_rsp_data)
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
  // AXI4-Lite master, driven and sampled on the falling edge
  // ==========================================================================
  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    int  order = $urandom_range(0, 2);
    bit  aw_done = 0;
    bit  w_done = 0;
    @(negedge clk);
    if (order != 2) begin
      s_awvalid = 1'b1;
      s_awaddr  = addr;
    end
    if (order != 1) begin
      s_wvalid = 1'b1;
      s_wdata  = data;
      s_wstrb  = strb;
    end
    while (!(aw_done && w_done)) begin
      bit aw_fire;
      bit w_fire;
      aw_fire = s_awvalid && s_awready;
      w_fire  = s_wvalid && s_wready;
      @(negedge clk);
      if (aw_fire) begin
        s_awvalid = 1'b0;
        aw_done   = 1;
      end
      if (w_fire) begin
        s_wvalid = 1'b0;
        w_done   = 1;
      end
      if (aw_done && !w_done && !s_wvalid) begin
        s_wvalid = 1'b1;
        s_wdata  = data;
        s_wstrb  = strb;
      end
      if (w_done && !aw_done && !s_awvalid) begin
        s_awvalid = 1'b1;
        s_awaddr  = addr;
      end
    end
    while (!s_bvalid) @(negedge clk);
    expect_eq("bresp", s_bresp, 2'b00);
    @(negedge clk);
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data);
    @(negedge clk);
    s_arvalid = 1'b1;
    s_araddr  = addr;
    while (!s_arready) @(negedge clk);
    @(negedge clk);
    s_arvalid = 1'b0;
    while (!s_rvalid) @(negedge clk);
    data = s_rdata;
    expect_eq("rresp", s_rresp, 2'b00);
    @(negedge clk);
  endtask

  // Write and read offered together, both accepted in one cycle
  task automatic write_with_read(input logic [15:0] waddr, input logic [31:0] wdata,
                                 input logic [15:0] raddr, output logic [31:0] rdata);
    @(negedge clk);
    s_awvalid = 1'b1;
    s_awaddr  = waddr;
    s_wvalid  = 1'b1;
    s_wdata   = wdata;
    s_wstrb   = 4'hF;
    s_arvalid = 1'b1;
    s_araddr  = raddr;
    @(negedge clk);
    s_awvalid = 1'b0;
    s_wvalid  = 1'b0;
    s_arvalid = 1'b0;
    while (!s_rvalid) @(negedge clk);
    rdata = s_rdata;
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] want);
    logic [31:0] value;
    axi_read(addr, value);
    expect_eq($sformatf("register 0x%04h", addr), value, want);
  endtask

  function automatic logic [15:0] ring_reg(input int ring, input logic [7:0] offset);
    return `BXM_REG_RING_BASE + 16'(ring) * `BXM_REG_RING_STRIDE + 16'(offset);
  endfunction

  // ==========================================================================
  // Parameter image, built here independently of the RTL
  // ==========================================================================
  logic [63:0] image[IMAGE_WORDS];
  int          error_beat = -1;

  function automatic logic [31:0] crc32c_body();
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int i = 8; i < IMAGE_WORDS; i++) begin
      for (int b = 0; b < 8; b++) begin
        crc ^= {24'd0, image[i][b*8+:8]};
        for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'h82F6_3B78 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic logic [63:0] barrett_mu(input logic [63:0] p);
    logic [127:0] two76 = 128'd1 << 76;
    logic [127:0] quotient = two76 / {64'd0, p};
    return quotient[63:0];
  endfunction

  function automatic bit modulus_used(input int mi, input int limbs, input int nb);
    return (mi < limbs) || (mi == 8) || (mi >= 9 && mi < 9 + nb) || (mi == 19);
  endfunction

  // Image index of word 0 of a modulus record
  function automatic int record(input int mi);
    return 8 + 16 + 32 * mi;
  endfunction

  task automatic build_image(input int kind);
    int          limbs = (kind == IMG_NB_OVER || kind == IMG_NB_FEWER ||
                          kind == IMG_UNUSED_UPPER) ? 2 : LMAX;
    int          nb = (kind == IMG_NB_OVER) ? 5 :
                      (kind == IMG_NB_FEWER || kind == IMG_UNUSED_UPPER) ? 3 : limbs + 2;
    int          logn = LOGN_MAX;
    bit          high = kind inside {IMG_GOOD_HIGH, IMG_HIGH_MU_B0_PLUS_1, IMG_HIGH_MU_B0_MINUS_1,
                                     IMG_HIGH_MU_P_PLUS_2, IMG_HIGH_MU_MSK_PLUS_32,
                                     IMG_HIGH_MU_Q0_PLUS_2POW20, IMG_HIGH_MU_BLAST_PLUS_2POW20};
    logic [63:0] info;

    // Layout of the field kinds, moduli built for the LOGN of the body
    case (kind)
      IMG_LOGN_ABOVE: logn = LOGN_MAX + 1;
      IMG_LOGN_BELOW: logn = 11;
      IMG_LIMBS_ZERO: begin
        limbs = 0;
        nb    = 2;
      end
      // With LMAX = 8 the ninth q record is the P record
      IMG_LIMBS_ABOVE: begin
        limbs = LMAX + 1;
        nb    = LMAX + 2;
      end
      // NB fits either L
      IMG_BODY_LIMBS_BELOW, IMG_HEADER_LIMBS_BELOW: nb = 3;
      IMG_NB_ZERO: nb = 0;
      default: ;
    endcase

    foreach (image[i]) image[i] = {$urandom, $urandom};
    for (int mi = 0; mi < 20; mi++) begin
      logic [63:0] p = high ? (64'd1 << 36) + 64'd1 - (64'(mi * 977 + 1) << (logn + 1)) :
                              (64'd1 << 35) + 64'd1 + (64'(mi * 977 + 5) << (logn + 1));
      for (int w = 0; w < 32; w++) image[record(mi)+w] = 64'd0;
      if (modulus_used(mi, limbs, nb)) begin
        image[record(mi)]   = p;
        image[record(mi)+1] = barrett_mu(p);
        image[record(mi)+2] = {$urandom, $urandom} & 64'hF_FFFF_FFFF;
      end else if (kind == IMG_UNUSED_UPPER && (mi == limbs || mi == 9 + nb)) begin
        image[record(mi)]   = p | (64'd1 << 63) | (64'd1 << 36);
        image[record(mi)+1] = barrett_mu(p) | (64'd1 << 63) | (64'd1 << 41);
      end
    end
    if (kind == IMG_EVEN_P) image[record(0)] = image[record(0)] + 64'd1;
    if (kind == IMG_NOT_ROOT) begin
      image[record(2)]   = image[record(2)] + (64'd1 << logn);
      image[record(2)+1] = barrett_mu(image[record(2)]);
    end
    if (kind == IMG_SMALL_P) begin
      image[record(3)]   = (64'd1 << 35) - 64'd1;
      image[record(3)+1] = barrett_mu(image[record(3)]);
    end
    if (kind == IMG_MU_HIGH) image[record(8)+1] = image[record(8)+1] + 64'd1;
    if (kind == IMG_MU_LOW) image[record(19)+1] = image[record(19)+1] - 64'd1;
    if (kind == IMG_BAD_LOGN) logn = LOGN_MAX + 1;
    if (kind == IMG_BAD_NB) nb = LMAX + 3;
    if (kind == IMG_MU_ZERO) image[record(9+nb-1)+1] = 64'd0;

    // Upper bits of MU and P words, low bits right
    if (kind == IMG_MU_UPPER) image[record(limbs-1)+1][41] = 1'b1;
    if (kind == IMG_MU_TOP) image[record(9)+1][63] = 1'b1;
    if (kind == IMG_P_UPPER) image[record(8)][36] = 1'b1;
    if (kind == IMG_P_TOP) image[record(19)][63] = 1'b1;

    // Moduli out of range, still 1 mod 2N. Below 2^35 floor(2^76 / p) takes 42
    // bits, so it is written whole in one kind and cut to 41 bits in the other.
    // Either way the Barrett check fails too, and FIELD is reported ahead of it.
    case (kind)
      IMG_P_BELOW_RANGE: begin
        image[record(1)]   = (64'd1 << 35) - (64'd1 << (logn + 1)) + 64'd1;
        image[record(1)+1] = barrett_mu(image[record(1)]);
      end
      IMG_P_FAR_BELOW: begin
        image[record(9)]   = (64'd1 << 34) + 64'd1;
        image[record(9)+1] = barrett_mu(image[record(9)]) & ((64'd1 << 41) - 64'd1);
      end
      IMG_P_ABOVE_RANGE: begin
        image[record(0)]   = (64'd1 << 36) + 64'd1;
        image[record(0)+1] = barrett_mu(image[record(0)]);
      end
      default: ;
    endcase

    // MU faults
    case (kind)
      IMG_MU_B0_MINUS_1, IMG_HIGH_MU_B0_MINUS_1: image[record(9)+1] -= 64'd1;
      IMG_HIGH_MU_B0_PLUS_1: image[record(9)+1] += 64'd1;
      IMG_MU_B0_PLUS_2: image[record(9)+1] += 64'd2;
      IMG_HIGH_MU_P_PLUS_2: image[record(8)+1] += 64'd2;
      IMG_MU_Q0_PLUS_32: image[record(0)+1] += 64'd32;
      IMG_HIGH_MU_MSK_PLUS_32: image[record(19)+1] += 64'd32;
      IMG_MU_QLAST_PLUS_2POW20: image[record(limbs-1)+1] += 64'd1 << 20;
      IMG_HIGH_MU_Q0_PLUS_2POW20: image[record(0)+1] += 64'd1 << 20;
      IMG_HIGH_MU_BLAST_PLUS_2POW20: image[record(9+nb-1)+1] += 64'd1 << 20;
      default: ;
    endcase

    info = 64'd0;
    info[`BXM_SLOT_PSID] = (kind == IMG_BODY_PSID) ? 8'h22 : 8'h21;
    info[`BXM_SLOT_LOGN] = 8'((kind == IMG_BODY_LOGN_BELOW) ? logn - 1 : logn);
    info[`BXM_SLOT_L] = 8'((kind == IMG_BODY_LIMBS_BELOW) ? limbs - 1 : limbs);
    info[`BXM_SLOT_NB] = 8'(nb);
    info[`BXM_SLOT_LOG_MTILDE] = (kind == IMG_MTILDE_ABOVE) ? 8'd36 :
                                 (kind == IMG_MTILDE_BELOW) ? 8'd7 : 8'd16;
    image[8] = info;
    image[9] = (kind == IMG_BAD_T) ? 64'd1 : (kind == IMG_T_UPPER) ? 64'h1_0001_0001 : 64'd65537;
    for (int w = 0; w < 8; w++) image[w] = 64'd0;
    image[0][`BXM_HDR_MAGIC] = (kind == IMG_BAD_MAGIC) ? 32'h4F4D5843 : `BXM_MAGIC;
    image[0][`BXM_HDR_TYPE] = `BXM_OBJ_PARAM;
    image[0][`BXM_HDR_PSID] = 8'h21;
    image[0][`BXM_HDR_LOGN] = 8'((kind == IMG_HEADER_LOGN_BELOW) ? logn - 1 : logn);
    image[1][`BXM_HDR_LIMBS] = 8'((kind == IMG_HEADER_LIMBS_BELOW) ? limbs - 1 : limbs);
    if (kind == IMG_NOISE_FIELD) image[2][`BXM_HDR_NOISE] = 16'h0040;
    image[3][`BXM_HDR_CRC] = crc32c_body();
    image[4] = 64'(`BXM_SLOT_WORDS * 8);
    if (kind == IMG_BAD_CRC) image[8+100] = image[8+100] ^ 64'h100;

    // Header faults
    case (kind)
      IMG_TYPE_CT: image[0][`BXM_HDR_TYPE] = `BXM_OBJ_CT;
      IMG_WORD0_RESERVED: image[0][56] = 1'b1;
      IMG_WORD1_RESERVED: image[1][16] = 1'b1;
      IMG_GALOIS_SET: image[1][`BXM_HDR_GALOIS] = 32'd5;
      IMG_LEVEL_SET: image[1][`BXM_HDR_LEVEL] = 8'd1;
      IMG_WORD2_RESERVED: image[2][16] = 1'b1;
      IMG_WORD3_RESERVED: image[3][32] = 1'b1;
      IMG_LENGTH_LONG: image[4] = 64'(`BXM_SLOT_WORDS * 8 + 8);
      IMG_WORD5_SET: image[5][0] = 1'b1;
      IMG_WORD6_SET: image[6][32] = 1'b1;
      IMG_WORD7_SET: image[7][63] = 1'b1;
      IMG_MAGIC_AND_CRC: begin
        image[0][`BXM_HDR_MAGIC] = 32'h4F4D5843;
        image[3][0] = ~image[3][0];
      end
      default: ;
    endcase
  endtask

  // ==========================================================================
  // Slot load read responder
  // ==========================================================================
  int requests_seen = 0;
  bit responding = 1'b0;

  initial begin
    forever begin
      @(negedge clk);
      if (sl_req_valid && !sl_req_ready && !rst) begin
        repeat ($urandom_range(0, 3)) @(negedge clk);
        expect_eq("load address", sl_req_addr, LOAD_ADDR);
        expect_eq("load bytes", sl_req_bytes, 24'(IMAGE_WORDS * 8));
        sl_req_ready = 1'b1;
        @(negedge clk);
        sl_req_ready = 1'b0;
        requests_seen++;
        responding = 1'b1;
        repeat (20) @(negedge clk);
        for (int beat = 0; beat < BEATS; beat++) begin
          while ($urandom_range(0, 3) == 0) begin
            sl_rsp_valid = 1'b0;
            @(negedge clk);
          end
          for (int w = 0; w < WPB; w++) sl_rsp_data[w*64+:64] = image[beat*WPB+w];
          sl_rsp_valid = 1'b1;
          sl_rsp_last  = (beat == BEATS - 1);
          sl_rsp_err   = (beat == error_beat);
          @(negedge clk);
        end
        sl_rsp_valid = 1'b0;
        sl_rsp_last  = 1'b0;
        sl_rsp_err   = 1'b0;
        responding   = 1'b0;
      end
    end
  end

  task automatic load_slot(input int slot, input int kind, input logic [3:0] want_result);
    logic [31:0] status;
    int          start_requests = requests_seen;
    build_image(kind);
    axi_write(`BXM_REG_SLOT_INDEX, 32'(slot));
    axi_write(`BXM_REG_SLOT_ADDR_LO, LOAD_ADDR[31:0]);
    axi_write(`BXM_REG_SLOT_ADDR_HI, {24'd0, LOAD_ADDR[39:32]});
    axi_write(`BXM_REG_SLOT_CTRL, 32'd1);
    expect_eq("slot block", slot_block, 8'(1 << slot));
    do begin
      repeat (50) @(negedge clk);
      axi_read(`BXM_REG_SLOT_STATUS, status);
    end while (status[`BXM_SLOTST_BUSY]);
    expect_eq("load requests", requests_seen - start_requests, 1);
    expect_eq($sformatf("load result, image kind %0d", kind), status[`BXM_SLOTST_RESULT],
              want_result);
    expect_eq("loaded bit", status[slot], want_result == `BXM_LOAD_OK);
    expect_eq("block released", slot_block, 8'd0);
  endtask

  // ==========================================================================
  // Constant port client
  // ==========================================================================
  task automatic const_read(input int client, input int slot, input int word,
                            output logic [63:0] data);
    int taken;
    @(negedge clk);
    c_req_valid[client] = 1'b1;
    c_req_addr[client*15+:15] = {3'(slot), 12'(word)};
    #1;
    while (!c_req_ready[client]) begin
      @(negedge clk);
      #1;
    end
    taken = cycle;
    @(negedge clk);
    c_req_valid[client] = 1'b0;
    while (!c_rsp_valid[client]) @(negedge clk);
    expect_eq("constant latency", cycle - taken, `BXM_CP_LATENCY);
    data = c_rsp_data[client*64+:64];
  endtask

  // Several clients at once, each with its own stream of reads
  task automatic const_stream(input int client, input int slot, input int count);
    int          pending[$];
    int          sent = 0;
    logic [63:0] got;
    fork
      begin
        int word = $urandom_range(0, `BXM_SLOT_WORDS - 1);
        int waited = 0;
        while (sent < count) begin
          @(negedge clk);
          c_req_valid[client] = 1'b1;
          c_req_addr[client*15+:15] = {3'(slot), 12'(word)};
          #1;
          if (c_req_ready[client]) begin
            pending.push_back(word);
            sent++;
            waited = 0;
            word   = $urandom_range(0, `BXM_SLOT_WORDS - 1);
          end else begin
            waited++;

            // Round-robin serves every other client at most once first
            if (waited >= CLIENTS) $fatal(1, "client %0d waited %0d cycles", client, waited);
          end
        end
        @(negedge clk);
        c_req_valid[client] = 1'b0;
      end
      begin
        int received = 0;
        while (received < count) begin
          @(negedge clk);
          if (c_rsp_valid[client]) begin
            int word = pending.pop_front();
            expect_eq($sformatf("client %0d word %0d", client, word),
                      c_rsp_data[client*64+:64], image[8+word]);
            received++;
          end
        end
      end
    join
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  logic [31:0] build_value;
  logic [31:0] value;
  logic [63:0] word;

  task automatic check_reset_values();
    read_expect(`BXM_REG_ID, `BXM_ID_VALUE);
    read_expect(`BXM_REG_VERSION, `BXM_VERSION_VALUE);
    read_expect(`BXM_REG_BUILD, build_value);
    read_expect(`BXM_REG_BANK_DEPTH, 32'h0000_6000);
    read_expect(`BXM_REG_CTRL, 32'd0);
    read_expect(`BXM_REG_STATUS, 32'd0);
    read_expect(`BXM_REG_WATCHDOG, `BXM_WATCHDOG_RESET);
    read_expect(`BXM_REG_NTT_CYCLES, 32'd0);
    read_expect(`BXM_REG_NTT_BUSY, 32'd0);
    read_expect(`BXM_REG_ECC_CORR, 32'd0);
    read_expect(`BXM_REG_ECC_UNCORR, 32'd0);
    for (int code = 0; code < 16; code++) read_expect(`BXM_REG_ERR_BASE + 16'(4 * code), 32'd0);
    read_expect(`BXM_REG_SLOT_INDEX, 32'd0);
    read_expect(`BXM_REG_SLOT_ADDR_LO, 32'd0);
    read_expect(`BXM_REG_SLOT_ADDR_HI, 32'd0);
    read_expect(`BXM_REG_SLOT_CTRL, 32'd0);
    read_expect(`BXM_REG_SLOT_STATUS, 32'd0);
    read_expect(`BXM_REG_ECC_ULOG, 32'd0);
    read_expect(`BXM_REG_ECC_CLOG, 32'd0);
    for (int ring = 0; ring < 4; ring++) begin
      for (int offset = 0; offset < 8'h40; offset += 4) begin
        read_expect(ring_reg(ring, 8'(offset)), 32'd0);
      end
    end
    expect_eq("irq", irq, 4'd0);
    expect_eq("enable", enable, 1'b0);
    expect_eq("slot_block", slot_block, 8'd0);
    expect_eq("slot_loaded", slot_loaded, 8'd0);
  endtask

  task automatic test_read_write();
    logic [31:0] data;

    axi_write(`BXM_REG_WATCHDOG, 32'hDEAD_BEEF);
    read_expect(`BXM_REG_WATCHDOG, 32'hDEAD_BEEF);
    expect_eq("watchdog_limit", watchdog_limit, 32'hDEAD_BEEF);
    axi_write(`BXM_REG_WATCHDOG, 32'h1234_5678, 4'b0101);
    read_expect(`BXM_REG_WATCHDOG, 32'hDE34_BE78);
    axi_write(`BXM_REG_ID, 32'h0);
    read_expect(`BXM_REG_ID, `BXM_ID_VALUE);
    axi_write(`BXM_REG_SLOT_ADDR_LO, 32'hFFFF_FFFF);
    read_expect(`BXM_REG_SLOT_ADDR_LO, 32'hFFFF_FFC0);
    axi_write(`BXM_REG_SLOT_ADDR_HI, 32'hFFFF_FFFF);
    read_expect(`BXM_REG_SLOT_ADDR_HI, 32'h0000_00FF);
    axi_write(`BXM_REG_SLOT_INDEX, 32'hFFFF_FFFF);
    read_expect(`BXM_REG_SLOT_INDEX, 32'h7);
    axi_write(`BXM_REG_ERR_BASE, 32'hFFFF_FFFF);
    read_expect(`BXM_REG_ERR_BASE, 32'h0);
    read_expect(16'h0200, 32'h0);

    for (int ring = 0; ring < 4; ring++) begin
      logic [39:0] base = {8'(ring + 1), 32'h8765_4321 + 32'(ring)};
      axi_write(ring_reg(ring, `BXM_RING_BASE_LO), base[31:0]);
      axi_write(ring_reg(ring, `BXM_RING_BASE_HI), {24'd0, base[39:32]});
      axi_write(ring_reg(ring, `BXM_RING_CQ_LO), ~base[31:0]);
      axi_write(ring_reg(ring, `BXM_RING_CQ_HI), {24'd0, ~base[39:32]});
      axi_write(ring_reg(ring, `BXM_RING_SIZE_LOG2), 32'hFFFF_FFF0 | 32'(ring + 2));
      axi_write(ring_reg(ring, `BXM_RING_TAIL), 32'hFFFF_FFFF);
      read_expect(ring_reg(ring, `BXM_RING_BASE_LO), base[31:0] & 32'hFFFF_FFC0);
      read_expect(ring_reg(ring, `BXM_RING_BASE_HI), {24'd0, base[39:32]});
      read_expect(ring_reg(ring, `BXM_RING_CQ_LO), ~base[31:0] & 32'hFFFF_FFF0);
      read_expect(ring_reg(ring, `BXM_RING_CQ_HI), {24'd0, ~base[39:32]});
      read_expect(ring_reg(ring, `BXM_RING_SIZE_LOG2), 32'(ring + 2));
      read_expect(ring_reg(ring, `BXM_RING_TAIL), (32'd1 << (ring + 2)) - 1);
      expect_eq("ring_base", ring_base[ring*40+:40], base & ~40'h3F);
      expect_eq("ring_cq_base", ring_cq_base[ring*40+:40], 40'(~base & ~40'hF));
      expect_eq("ring_size_log2", ring_size_log2[ring*4+:4], 4'(ring + 2));
      expect_eq("ring_tail", ring_tail[ring*16+:16], 16'((1 << (ring + 2)) - 1));
      ring_head[ring*16+:16] = 16'(ring * 3 + 1);
      read_expect(ring_reg(ring, `BXM_RING_HEAD), 32'(ring * 3 + 1));
    end

    // Write then read in one cycle returns the new value
    write_with_read(`BXM_REG_WATCHDOG, 32'h0BAD_F00D, `BXM_REG_WATCHDOG, data);
    expect_eq("read after simultaneous write", data, 32'h0BAD_F00D);
    repeat (3) @(negedge clk);
    axi_write(`BXM_REG_CTRL, 32'd1);
    expect_eq("enable", enable, 1'b1);
    job_busy = 2'b10;
    read_expect(`BXM_REG_STATUS, 32'h2);
    job_busy = 2'b00;
  endtask

  // AW and W wait while a write response is held, and a read accepted with
  // or after a write returns the written value
  task automatic test_held_response();
    s_bready = 1'b0;
    @(negedge clk);
    s_awvalid = 1'b1;
    s_awaddr  = `BXM_REG_WATCHDOG;
    s_wvalid  = 1'b1;
    s_wdata   = 32'h1111_1111;
    s_wstrb   = 4'hF;
    expect_eq("awready before the first write", s_awready, 1'b1);
    expect_eq("wready before the first write", s_wready, 1'b1);
    @(negedge clk);
    s_awvalid = 1'b0;
    s_wvalid  = 1'b0;
    while (!s_bvalid) @(negedge clk);

    // Second write offered while the first response is held
    s_awvalid = 1'b1;
    s_wvalid  = 1'b1;
    s_wdata   = 32'h2222_2222;
    fork
      read_expect(`BXM_REG_WATCHDOG, 32'h1111_1111);
      repeat (20) begin
        expect_eq("awready while a response is held", s_awready, 1'b0);
        expect_eq("wready while a response is held", s_wready, 1'b0);
        expect_eq("response held", s_bvalid, 1'b1);
        @(negedge clk);
      end
    join

    // Response taken, then the write is accepted with a read of its register
    s_bready = 1'b1;
    @(negedge clk);
    s_bready = 1'b0;
    while (!(s_awready && s_wready)) @(negedge clk);
    s_arvalid = 1'b1;
    s_araddr  = `BXM_REG_WATCHDOG;
    expect_eq("arready beside the write", s_arready, 1'b1);
    @(negedge clk);
    s_awvalid = 1'b0;
    s_wvalid  = 1'b0;
    s_arvalid = 1'b0;
    while (!s_rvalid) @(negedge clk);
    expect_eq("read accepted with the write", s_rdata, 32'h2222_2222);
    expect_eq("second response held", s_bvalid, 1'b1);
    @(negedge clk);

    // A later read while the response is still held
    read_expect(`BXM_REG_WATCHDOG, 32'h2222_2222);
    expect_eq("second response still held", s_bvalid, 1'b1);
    s_bready = 1'b1;
    @(negedge clk);
    expect_eq("second response taken", s_bvalid, 1'b0);
    axi_write(`BXM_REG_WATCHDOG, 32'h0BAD_F00D);
  endtask

  // A SIZE_LOG2 write cuts TAIL and the HEAD read to the new size
  task automatic test_ring_resize();
    logic [31:0] data;

    axi_write(ring_reg(1, `BXM_RING_SIZE_LOG2), 32'd3);
    axi_write(ring_reg(1, `BXM_RING_TAIL), 32'd5);
    ring_head[16+:16] = 16'd5;
    read_expect(ring_reg(1, `BXM_RING_TAIL), 32'd5);
    read_expect(ring_reg(1, `BXM_RING_HEAD), 32'd5);

    // HEAD as bxm_cmd shows it in the cycle after the write, read with the write
    write_with_read(ring_reg(1, `BXM_RING_SIZE_LOG2), 32'd2, ring_reg(1, `BXM_RING_HEAD), data);
    expect_eq("HEAD read with the size write", data, 32'd1);
    repeat (2) @(negedge clk);
    read_expect(ring_reg(1, `BXM_RING_TAIL), 32'd1);
    expect_eq("ring_tail after the size write", ring_tail[16+:16], 16'd1);

    // Back to eight entries, the high bits stay cleared
    ring_head[16+:16] = 16'd1;
    axi_write(ring_reg(1, `BXM_RING_SIZE_LOG2), 32'd3);
    read_expect(ring_reg(1, `BXM_RING_TAIL), 32'd1);
    read_expect(ring_reg(1, `BXM_RING_HEAD), 32'd1);
    expect_eq("ring_tail after the increase", ring_tail[16+:16], 16'd1);

    // A write with no strobe on the size byte leaves TAIL alone
    axi_write(ring_reg(1, `BXM_RING_SIZE_LOG2), 32'd0, 4'b1110);
    read_expect(ring_reg(1, `BXM_RING_SIZE_LOG2), 32'd3);
    read_expect(ring_reg(1, `BXM_RING_TAIL), 32'd1);
  endtask

  task automatic test_counters();
    @(negedge clk);
    ntt_active = 1'b1;
    repeat (40) @(negedge clk);
    ntt_fire = 1'b1;
    ecc_corr_drive = 1'b1;
    repeat (30) @(negedge clk);
    ntt_active = 1'b0;
    ntt_fire = 1'b0;
    ecc_corr_drive = 1'b0;
    ecc_uncorr_drive = 1'b1;
    @(negedge clk);
    ecc_uncorr_drive = 1'b0;
    read_expect(`BXM_REG_NTT_CYCLES, 32'd70);
    read_expect(`BXM_REG_NTT_BUSY, 32'd30);
    read_expect(`BXM_REG_ECC_CORR, 32'd30);
    read_expect(`BXM_REG_ECC_UNCORR, 32'd1);
    axi_write(`BXM_REG_NTT_CYCLES, 32'd0, 4'b0000);
    read_expect(`BXM_REG_NTT_CYCLES, 32'd0);
    read_expect(`BXM_REG_NTT_BUSY, 32'd30);

    for (int code = 0; code < 16; code++) begin
      repeat (code + 1) begin
        @(negedge clk);
        err_drive      = 1'b1;
        err_count_code = 8'(code);
      end
      @(negedge clk);
      err_drive = 1'b0;
    end
    for (int code = 0; code < 16; code++) begin
      read_expect(`BXM_REG_ERR_BASE + 16'(4 * code),
                  (code >= 1 && code <= 12) ? 32'(code + 1) : 32'd0);
    end

    // An event in the cycle of the clearing write is kept
    err_count_code = 8'd5;
    count_race = 1'b1;
    axi_write(`BXM_REG_ERR_BASE + 16'h14, 32'd0);
    count_race = 1'b0;
    read_expect(`BXM_REG_ERR_BASE + 16'h14, 32'd1);
  endtask


  // Error log value from the field positions of the register
  function automatic logic [31:0] log_value(input int bank, input int word, input int req,
                                            input bit job);
    return 32'h8000_0000 | (32'(job) << 27) | (32'(req) << 24) | (32'(bank) << 16) | 32'(word);
  endfunction

  // One read event with its fields, for one cycle
  task automatic ecc_event(input bit corr, input bit uncorr, input int bank, input int word,
                           input int req, input bit job);
    @(negedge clk);
    ecc_corr_drive   = corr;
    ecc_uncorr_drive = uncorr;
    ecc_log_bank     = 6'(bank);
    ecc_log_word     = 15'(word);
    ecc_log_req      = 3'(req);
    ecc_log_job      = job;
    @(negedge clk);
    ecc_corr_drive   = 1'b0;
    ecc_uncorr_drive = 1'b0;
    ecc_log_bank     = '1;
    ecc_log_word     = '1;
    ecc_log_req      = '1;
    ecc_log_job      = 1'b1;
  endtask

  task automatic test_error_log();
    logic [31:0] corr_count;
    logic [31:0] uncorr_count;
    axi_read(`BXM_REG_ECC_CORR, corr_count);
    axi_read(`BXM_REG_ECC_UNCORR, uncorr_count);
    axi_write(`BXM_REG_ECC_ULOG, 32'h8000_0000);
    axi_write(`BXM_REG_ECC_CLOG, 32'h8000_0000);
    read_expect(`BXM_REG_ECC_ULOG, 32'd0);
    read_expect(`BXM_REG_ECC_CLOG, 32'd0);

    // A read with both kinds loads only ECC_ULOG, and both counters count it
    ecc_event(1'b1, 1'b1, 63, 24575, 7, 1'b1);
    read_expect(`BXM_REG_ECC_ULOG, log_value(63, 24575, 7, 1'b1));
    read_expect(`BXM_REG_ECC_CLOG, 32'd0);
    ecc_event(1'b1, 1'b0, 5, 4660, 2, 1'b0);
    read_expect(`BXM_REG_ECC_CLOG, log_value(5, 4660, 2, 1'b0));
    read_expect(`BXM_REG_ECC_CORR, corr_count + 2);
    read_expect(`BXM_REG_ECC_UNCORR, uncorr_count + 1);

    // First reads held
    ecc_event(1'b1, 1'b1, 1, 1, 1, 1'b0);
    ecc_event(1'b1, 1'b0, 2, 2, 3, 1'b1);
    read_expect(`BXM_REG_ECC_ULOG, log_value(63, 24575, 7, 1'b1));
    read_expect(`BXM_REG_ECC_CLOG, log_value(5, 4660, 2, 1'b0));

    // Writes without VALID, and a clear of one register only
    axi_write(`BXM_REG_ECC_ULOG, 32'h7FFF_FFFF);
    axi_write(`BXM_REG_ECC_ULOG, 32'hFFFF_FFFF, 4'b0111);
    read_expect(`BXM_REG_ECC_ULOG, log_value(63, 24575, 7, 1'b1));
    axi_write(`BXM_REG_ECC_ULOG, 32'h8000_0000, 4'b1000);
    read_expect(`BXM_REG_ECC_ULOG, 32'd0);
    read_expect(`BXM_REG_ECC_CLOG, log_value(5, 4660, 2, 1'b0));

    // A read in the cycle of the clearing write is logged
    ecc_log_bank = 6'd9;
    ecc_log_word = 15'd300;
    ecc_log_req  = 3'd6;
    ecc_log_job  = 1'b1;
    clog_race    = 1'b1;
    axi_write(`BXM_REG_ECC_CLOG, 32'h8000_0000);
    clog_race = 1'b0;
    read_expect(`BXM_REG_ECC_CLOG, log_value(9, 300, 6, 1'b1));
    ecc_event(1'b0, 1'b1, 40, 12345, 4, 1'b0);
    ecc_log_bank = 6'd10;
    ecc_log_word = 15'd301;
    ecc_log_req  = 3'd3;
    ecc_log_job  = 1'b0;
    ulog_race    = 1'b1;
    axi_write(`BXM_REG_ECC_ULOG, 32'h8000_0000);
    ulog_race = 1'b0;
    read_expect(`BXM_REG_ECC_ULOG, log_value(10, 301, 3, 1'b0));

    // Both left set for the resets that follow
    ecc_event(1'b1, 1'b0, 11, 302, 5, 1'b1);
    read_expect(`BXM_REG_ECC_CLOG, log_value(9, 300, 6, 1'b1));
  endtask

  task automatic test_interrupts();
    for (int ring = 0; ring < 4; ring++) begin
      @(negedge clk);
      cpl_drive = 1'b1;
      cpl_ring  = 2'(ring);
      @(negedge clk);
      cpl_drive = 1'b0;
      expect_eq("irq masked", irq, 4'd0);
      read_expect(ring_reg(ring, `BXM_RING_INT_STATUS), 32'd1);
    end
    axi_write(ring_reg(2, `BXM_RING_INT_ENABLE), 32'hFFFF_FFFF);
    read_expect(ring_reg(2, `BXM_RING_INT_ENABLE), 32'd1);
    expect_eq("irq enabled", irq, 4'b0100);
    axi_write(ring_reg(2, `BXM_RING_INT_STATUS), 32'd0);
    expect_eq("W1C of 0", irq, 4'b0100);
    axi_write(ring_reg(2, `BXM_RING_INT_STATUS), 32'd1, 4'b0010);
    expect_eq("W1C outside strobes", irq, 4'b0100);
    axi_write(ring_reg(2, `BXM_RING_INT_STATUS), 32'd1);
    expect_eq("W1C", irq, 4'b0000);
    read_expect(ring_reg(2, `BXM_RING_INT_STATUS), 32'd0);
    read_expect(ring_reg(3, `BXM_RING_INT_STATUS), 32'd1);

    axi_write(ring_reg(1, `BXM_RING_INT_ENABLE), 32'd1);
    axi_write(ring_reg(1, `BXM_RING_INT_STATUS), 32'd1);
    expect_eq("ring 1 cleared", irq[1], 1'b0);
    cpl_ring = 2'd1;
    w1c_race = 1'b1;
    axi_write(ring_reg(1, `BXM_RING_INT_STATUS), 32'd1);
    w1c_race = 1'b0;
    expect_eq("set wins over W1C", irq[1], 1'b1);
    read_expect(ring_reg(1, `BXM_RING_INT_STATUS), 32'd1);
  endtask

  task automatic test_soft_reset();
    int clear_cycles = 0;
    axi_write(`BXM_REG_CTRL, 32'h3);
    expect_eq("srst_req", srst_req, 1'b1);
    read_expect(`BXM_REG_CTRL, 32'h3);
    read_expect(`BXM_REG_STATUS, 32'h4);

    // Starts are ignored during the reset
    axi_write(`BXM_REG_SLOT_CTRL, 32'd1);
    expect_eq("no load during reset", slot_block, 8'd0);
    repeat (25) @(negedge clk);
    read_expect(`BXM_REG_WATCHDOG, 32'h0BAD_F00D);

    fork
      begin
        @(negedge clk);
        srst_quiet = 1'b1;
        @(negedge clk);
        srst_quiet = 1'b0;
      end
      repeat (6) begin
        @(negedge clk);
        clear_cycles += int'(soft_clear);
      end
    join
    expect_eq("soft_clear pulses", clear_cycles, 1);
    expect_eq("srst_req dropped", srst_req, 1'b0);
    read_expect(`BXM_REG_WATCHDOG, `BXM_WATCHDOG_RESET);
    check_reset_values_after_soft();
  endtask

  task automatic pulse_quiet();
    @(negedge clk);
    srst_quiet = 1'b1;
    @(negedge clk);
    srst_quiet = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  // Soft reset while a load waits for its slot, then while it reads
  task automatic test_soft_reset_during_load();
    int start_requests;
    build_image(IMG_GOOD);
    slot_busy = 8'b0000_0100;
    axi_write(`BXM_REG_SLOT_INDEX, 32'd2);
    axi_write(`BXM_REG_SLOT_ADDR_LO, LOAD_ADDR[31:0]);
    axi_write(`BXM_REG_SLOT_ADDR_HI, {24'd0, LOAD_ADDR[39:32]});
    axi_write(`BXM_REG_SLOT_CTRL, 32'd1);
    expect_eq("waiting load blocks", slot_block, 8'b0000_0100);
    axi_write(`BXM_REG_CTRL, 32'h2);
    expect_eq("waiting load abandoned", slot_block, 8'd0);
    read_expect(`BXM_REG_STATUS, 32'h4);
    expect_eq("no read issued", sl_req_valid, 1'b0);
    pulse_quiet();
    slot_busy = 8'd0;
    read_expect(`BXM_REG_SLOT_STATUS, 32'd0);

    start_requests = requests_seen;
    axi_write(`BXM_REG_SLOT_INDEX, 32'd2);
    axi_write(`BXM_REG_SLOT_ADDR_LO, LOAD_ADDR[31:0]);
    axi_write(`BXM_REG_SLOT_ADDR_HI, {24'd0, LOAD_ADDR[39:32]});
    axi_write(`BXM_REG_SLOT_CTRL, 32'd1);
    while (requests_seen == start_requests) @(negedge clk);
    repeat (100) @(negedge clk);
    axi_write(`BXM_REG_CTRL, 32'h2);

    // The quiet pulse follows the end of the reads, as bxm_cmd waits for dma_idle
    while (responding) @(negedge clk);
    pulse_quiet();
    read_expect(`BXM_REG_SLOT_STATUS, 32'd0);
    read_expect(`BXM_REG_STATUS, 32'd0);
    expect_eq("block released", slot_block, 8'd0);
    load_slot(2, IMG_GOOD, `BXM_LOAD_OK);
  endtask

  task automatic check_reset_values_after_soft();
    ring_head = '0;
    check_reset_values();
  endtask

  task automatic test_slot_loads();
    // Load waits for the jobs using the slot
    build_image(IMG_GOOD);
    slot_busy = 8'b0000_1000;
    axi_write(`BXM_REG_SLOT_INDEX, 32'd3);
    axi_write(`BXM_REG_SLOT_ADDR_LO, LOAD_ADDR[31:0]);
    axi_write(`BXM_REG_SLOT_ADDR_HI, {24'd0, LOAD_ADDR[39:32]});
    axi_write(`BXM_REG_SLOT_CTRL, 32'd1);
    expect_eq("blocked at once", slot_block, 8'b0000_1000);
    read_expect(`BXM_REG_STATUS, 32'h8);
    repeat (100) begin
      @(negedge clk);
      expect_eq("no read while busy", sl_req_valid, 1'b0);
    end
    slot_busy = 8'd0;
    do begin
      repeat (50) @(negedge clk);
      axi_read(`BXM_REG_SLOT_STATUS, value);
    end while (value[`BXM_SLOTST_BUSY]);
    expect_eq("first load", value, 32'h0000_0008);

    // Constant ports, one client then all at once
    for (int i = 0; i < 40; i++) begin
      int w = (i < 20) ? i * 32 : $urandom_range(0, `BXM_SLOT_WORDS - 1);
      const_read(i % CLIENTS, 3, w, word);
      expect_eq($sformatf("slot word %0d", w), word, image[8+w]);
    end
    fork
      const_stream(0, 3, 60);
      const_stream(2, 3, 60);
      const_stream(5, 3, 60);
      const_stream(7, 3, 60);
    join

    load_slot(5, IMG_GOOD, `BXM_LOAD_OK);
    load_slot(5, IMG_BAD_CRC, `BXM_LOAD_CRC);
    load_slot(6, IMG_BAD_LOGN, `BXM_LOAD_FIELD);
    load_slot(6, IMG_EVEN_P, `BXM_LOAD_FIELD);
    load_slot(6, IMG_NOT_ROOT, `BXM_LOAD_FIELD);
    load_slot(6, IMG_SMALL_P, `BXM_LOAD_FIELD);
    load_slot(6, IMG_BAD_NB, `BXM_LOAD_FIELD);
    load_slot(6, IMG_BAD_T, `BXM_LOAD_FIELD);
    load_slot(6, IMG_MU_HIGH, `BXM_LOAD_BARRETT);
    load_slot(6, IMG_MU_LOW, `BXM_LOAD_BARRETT);
    load_slot(6, IMG_MU_ZERO, `BXM_LOAD_BARRETT);
    load_slot(6, IMG_NB_OVER, `BXM_LOAD_FIELD);
    load_slot(6, IMG_NB_FEWER, `BXM_LOAD_OK);
    load_slot(6, IMG_MU_UPPER, `BXM_LOAD_BARRETT);
    load_slot(6, IMG_MU_TOP, `BXM_LOAD_BARRETT);
    load_slot(6, IMG_P_UPPER, `BXM_LOAD_FIELD);
    load_slot(6, IMG_P_TOP, `BXM_LOAD_FIELD);
    load_slot(6, IMG_UNUSED_UPPER, `BXM_LOAD_OK);
    load_slot(6, IMG_BAD_MAGIC, `BXM_LOAD_HEADER);
    load_slot(6, IMG_NOISE_FIELD, `BXM_LOAD_HEADER);

    // Header rules one at a time
    load_slot(6, IMG_TYPE_CT, `BXM_LOAD_HEADER);
    load_slot(6, IMG_WORD0_RESERVED, `BXM_LOAD_HEADER);
    load_slot(6, IMG_WORD1_RESERVED, `BXM_LOAD_HEADER);
    load_slot(6, IMG_GALOIS_SET, `BXM_LOAD_HEADER);
    load_slot(6, IMG_LEVEL_SET, `BXM_LOAD_HEADER);
    load_slot(6, IMG_WORD2_RESERVED, `BXM_LOAD_HEADER);
    load_slot(6, IMG_WORD3_RESERVED, `BXM_LOAD_HEADER);
    load_slot(6, IMG_LENGTH_LONG, `BXM_LOAD_HEADER);
    load_slot(6, IMG_WORD5_SET, `BXM_LOAD_HEADER);
    load_slot(6, IMG_WORD6_SET, `BXM_LOAD_HEADER);
    load_slot(6, IMG_WORD7_SET, `BXM_LOAD_HEADER);
    load_slot(6, IMG_MAGIC_AND_CRC, `BXM_LOAD_HEADER);

    // Field rules one at a time
    load_slot(6, IMG_BODY_PSID, `BXM_LOAD_FIELD);
    load_slot(6, IMG_LOGN_ABOVE, `BXM_LOAD_FIELD);
    load_slot(6, IMG_LOGN_BELOW, `BXM_LOAD_FIELD);
    load_slot(6, IMG_BODY_LOGN_BELOW, `BXM_LOAD_FIELD);
    load_slot(6, IMG_HEADER_LOGN_BELOW, `BXM_LOAD_FIELD);
    load_slot(6, IMG_LIMBS_ZERO, `BXM_LOAD_FIELD);
    load_slot(6, IMG_LIMBS_ABOVE, `BXM_LOAD_FIELD);
    load_slot(6, IMG_BODY_LIMBS_BELOW, `BXM_LOAD_FIELD);
    load_slot(6, IMG_HEADER_LIMBS_BELOW, `BXM_LOAD_FIELD);
    load_slot(6, IMG_NB_ZERO, `BXM_LOAD_FIELD);
    load_slot(6, IMG_MTILDE_ABOVE, `BXM_LOAD_FIELD);
    load_slot(6, IMG_MTILDE_BELOW, `BXM_LOAD_FIELD);
    load_slot(6, IMG_T_UPPER, `BXM_LOAD_FIELD);
    load_slot(6, IMG_P_BELOW_RANGE, `BXM_LOAD_FIELD);
    load_slot(6, IMG_P_FAR_BELOW, `BXM_LOAD_FIELD);
    load_slot(6, IMG_P_ABOVE_RANGE, `BXM_LOAD_FIELD);

    // Barrett rule, moduli near both ends of the range
    load_slot(6, IMG_MU_B0_MINUS_1, `BXM_LOAD_BARRETT);
    load_slot(6, IMG_MU_B0_PLUS_2, `BXM_LOAD_BARRETT);
    load_slot(6, IMG_MU_Q0_PLUS_32, `BXM_LOAD_BARRETT);
    load_slot(6, IMG_MU_QLAST_PLUS_2POW20, `BXM_LOAD_BARRETT);
    load_slot(6, IMG_GOOD_HIGH, `BXM_LOAD_OK);
    load_slot(6, IMG_HIGH_MU_B0_PLUS_1, `BXM_LOAD_BARRETT);
    load_slot(6, IMG_HIGH_MU_B0_MINUS_1, `BXM_LOAD_BARRETT);
    load_slot(6, IMG_HIGH_MU_P_PLUS_2, `BXM_LOAD_BARRETT);
    load_slot(6, IMG_HIGH_MU_MSK_PLUS_32, `BXM_LOAD_BARRETT);
    load_slot(6, IMG_HIGH_MU_Q0_PLUS_2POW20, `BXM_LOAD_BARRETT);
    load_slot(6, IMG_HIGH_MU_BLAST_PLUS_2POW20, `BXM_LOAD_BARRETT);
    error_beat = BEATS - 1;
    load_slot(6, IMG_GOOD, `BXM_LOAD_BUS);
    error_beat = -1;
    load_slot(6, IMG_GOOD, `BXM_LOAD_OK);
    read_expect(`BXM_REG_SLOT_STATUS, 32'h0000_0048);

    // A failed reload clears the slot
    load_slot(3, IMG_MU_HIGH, `BXM_LOAD_BARRETT);
    read_expect(`BXM_REG_SLOT_STATUS, {16'd0, 4'(`BXM_LOAD_BARRETT), 12'h040});
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    logic [31:0] self_test;
    self_test   = 32'hFFFF_FFFF;
    build_value = {8'(AXI_DW / 8), 8'(MAC_LANES), 4'(LMAX), 4'(LOGN_MAX), 8'(LANES)};

    // CRC-32C of "123456789" checks the bench's own CRC
    for (int i = 0; i < 9; i++) begin
      self_test ^= 32'(8'h31 + i);
      for (int k = 0; k < 8; k++)
        self_test = self_test[0] ? (self_test >> 1) ^ 32'h82F6_3B78 : self_test >> 1;
    end
    expect_eq("bench CRC-32C", 32'(~self_test), 32'hE306_9283);

    repeat (4) @(negedge clk);
    expect_eq("awready in reset", s_awready, 1'b0);
    expect_eq("arready in reset", s_arready, 1'b0);
    rst = 1'b0;

    // Access in the first cycle after reset
    s_arvalid = 1'b1;
    s_araddr  = `BXM_REG_ID;
    @(negedge clk);
    s_arvalid = 1'b0;
    while (!s_rvalid) @(negedge clk);
    expect_eq("first read", s_rdata, `BXM_ID_VALUE);
    @(negedge clk);

    check_reset_values();
    test_read_write();
    test_held_response();
    test_ring_resize();
    test_counters();
    test_error_log();
    test_interrupts();
    test_slot_loads();
    test_soft_reset();
    test_soft_reset_during_load();

    // Pin reset in mid-traffic, then a load on the cleared block
    ecc_event(1'b1, 1'b0, 1, 2, 3, 1'b0);
    ecc_event(1'b0, 1'b1, 4, 5, 6, 1'b1);
    read_expect(`BXM_REG_ECC_CLOG, log_value(1, 2, 3, 1'b0));
    read_expect(`BXM_REG_ECC_ULOG, log_value(4, 5, 6, 1'b1));
    fork
      axi_write(`BXM_REG_WATCHDOG, 32'h5555_5555);
      begin
        repeat (2) @(negedge clk);
        rst = 1'b1;
      end
    join_any
    disable fork;
    s_awvalid = 1'b0;
    s_wvalid  = 1'b0;
    repeat (3) @(negedge clk);
    rst = 1'b0;
    check_reset_values_after_soft();
    load_slot(1, IMG_GOOD, `BXM_LOAD_OK);

    $display("tb_regs: %0d checks, %0d cycles", checks, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
