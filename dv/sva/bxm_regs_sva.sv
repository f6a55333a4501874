// ============================================================================
// bxm_regs_sva.sv : AXI4-Lite, ring and slot load assertions
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_regs_defs.vh"

module bxm_regs_sva (
    input logic                                   clk,
    input logic                                   rst,
    input logic                                   s_awvalid,
    input logic                                   s_awready,
    input logic                                   s_wvalid,
    input logic                                   s_wready,
    input logic                                   s_bvalid,
    input logic                                   s_bready,
    input logic                                   s_arvalid,
    input logic                                   s_arready,
    input logic                                   s_rvalid,
    input logic                                   s_rready,
    input logic [                           31:0] s_rdata,
    input logic                                   aw_held_reg,
    input logic                                   w_held_reg,
    input logic                                   write_fire,
    input logic                                   read_fire,
    input logic [`BXM_RINGS*`BXM_RING_LOG2_W-1:0] ring_size_log2,
    input logic [ `BXM_RINGS*`BXM_RING_IDX_W-1:0] ring_tail,
    input logic                                   soft_clear,
    input logic                                   srst_req,
    input logic                                   srst_quiet,
    input logic [                `BXM_NSLOTS-1:0] slot_block,
    input logic [                `BXM_NSLOTS-1:0] slot_busy,
    input logic [                `BXM_NSLOTS-1:0] slot_loaded,
    input logic                                   sl_req_valid,
    input logic                                   sl_req_ready,
    input logic                                   ecc_corr,
    input logic                                   ecc_uncorr,
    input logic [           `BXM_SPAD_BANK_W-1:0] ecc_log_bank,
    input logic [           `BXM_SPAD_WORD_W-1:0] ecc_log_word,
    input logic [            `BXM_SPAD_REQ_W-1:0] ecc_log_req,
    input logic [                 `BXM_JOB_W-1:0] ecc_log_job,
    input logic                                   ulog_clear,
    input logic                                   clog_clear,
    input logic [                           31:0] ecc_ulog_reg,
    input logic [                           31:0] ecc_clog_reg
);

  // Request and response counts
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + 32'(s_awvalid && s_awready);
      w_count  <= w_count + 32'(s_wvalid && s_wready);
      b_count  <= b_count + 32'(s_bvalid && s_bready);
      ar_count <= ar_count + 32'(s_arvalid && s_arready);
      r_count  <= r_count + 32'(s_rvalid && s_rready);
    end
  end

  // Ready and valid low in reset
  a_ready_in_reset :
  assert property (@(posedge clk) rst |-> !s_awready && !s_wready && !s_arready);
  a_valid_after_reset :
  assert property (@(posedge clk) $fell(rst) |-> !s_bvalid && !s_rvalid);

  // Responses held until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (rst) s_bvalid && !s_bready |=> s_bvalid);
  a_r_hold :
  assert property (@(posedge clk) disable iff (rst) s_rvalid && !s_rready |=> s_rvalid && $stable(
      s_rdata
  ));

  // One response per request
  a_b_needs_request :
  assert property (@(posedge clk) disable iff (rst)
                   s_bvalid |-> (aw_count > b_count) && (w_count > b_count));
  a_r_needs_request :
  assert property (@(posedge clk) disable iff (rst) s_rvalid |-> ar_count > r_count);
  a_write_one_ahead :
  assert property (@(posedge clk) disable iff (rst)
                   (aw_count <= b_count + 1) && (w_count <= b_count + 1));
  a_read_one_ahead :
  assert property (@(posedge clk) disable iff (rst) ar_count <= r_count + 1);

  // Write before any later read
  int unsigned write_count;
  int unsigned read_needs;

  function automatic int unsigned min_count(input int unsigned a, input int unsigned b);
    return (a < b) ? a : b;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      write_count <= 0;
      read_needs  <= 0;
    end else begin
      write_count <= write_count + 32'(write_fire);
      if (s_arvalid && s_arready) begin
        read_needs <=
            min_count(aw_count + 32'(s_awvalid && s_awready), w_count + 32'(s_wvalid && s_wready));
      end
    end
  end

  a_no_write_while_b :
  assert property (@(posedge clk) disable iff (rst) s_bvalid |-> !s_awready && !s_wready);
  a_write_at_once :
  assert property (@(posedge clk) disable iff (rst) aw_held_reg && w_held_reg |=> s_bvalid);
  a_read_sees_writes :
  assert property (@(posedge clk) disable iff (rst) read_fire |-> write_count >= read_needs);

  // TAIL below the ring size
  logic tail_in_size;

  always_comb begin
    tail_in_size = 1'b1;
    for (int r = 0; r < `BXM_RINGS; r++) begin
      if ((ring_tail[r*`BXM_RING_IDX_W+:`BXM_RING_IDX_W] &
           ({`BXM_RING_IDX_W{1'b1}} << ring_size_log2[r*`BXM_RING_LOG2_W+:`BXM_RING_LOG2_W])) != '0)
        tail_in_size = 1'b0;
    end
  end

  a_tail_in_size :
  assert property (@(posedge clk) disable iff (rst) tail_in_size);

  // Soft reset handshake
  a_clear_pulse :
  assert property (@(posedge clk) disable iff (rst) soft_clear |=> !soft_clear);
  a_clear_after_quiet :
  assert property (@(posedge clk) disable iff (rst) soft_clear |-> $past(srst_req && srst_quiet));

  // Slot ownership
  a_load_waits_for_jobs :
  assert property (@(posedge clk) disable iff (rst) $rose(
      sl_req_valid
  ) |-> $past(
      (slot_block & slot_busy) == '0
  ));
  a_block_one_slot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(slot_block));
  a_loading_slot_not_loaded :
  assert property (@(posedge clk) disable iff (rst)
                   sl_req_valid |-> (slot_block & slot_loaded) == '0);
  a_req_hold :
  assert property (@(posedge clk) disable iff (rst) sl_req_valid && !sl_req_ready |=> sl_req_valid);


  // Scratchpad error log
  logic [31:0] log_fields;
  logic [31:0] log_entry;
  logic        ulog_valid;
  logic        clog_valid;
  logic        corr_only;

  always_comb begin
    log_fields                    = '0;
    log_fields[`BXM_ECCLOG_WORD]  = '1;
    log_fields[`BXM_ECCLOG_BANK]  = '1;
    log_fields[`BXM_ECCLOG_REQ]   = '1;
    log_fields[`BXM_ECCLOG_JOB]   = '1;
    log_fields[`BXM_ECCLOG_VALID] = 1'b1;
    log_entry                     = '0;
    log_entry[`BXM_ECCLOG_WORD]   = ecc_log_word;
    log_entry[`BXM_ECCLOG_BANK]   = ecc_log_bank;
    log_entry[`BXM_ECCLOG_REQ]    = ecc_log_req;
    log_entry[`BXM_ECCLOG_JOB]    = ecc_log_job;
    log_entry[`BXM_ECCLOG_VALID]  = 1'b1;
    ulog_valid                    = ecc_ulog_reg[`BXM_ECCLOG_VALID];
    clog_valid                    = ecc_clog_reg[`BXM_ECCLOG_VALID];
    corr_only                     = ecc_corr && !ecc_uncorr;
  end

  a_log_reserved :
  assert property (@(posedge clk) disable iff (rst) ((ecc_ulog_reg | ecc_clog_reg) & ~log_fields) == '0);
  a_log_empty :
  assert property (@(posedge clk) disable iff (rst)
                   (ulog_valid || ecc_ulog_reg == '0) && (clog_valid || ecc_clog_reg == '0));

  a_ulog_hold :
  assert property (@(posedge clk) disable iff (rst)
                   ulog_valid && !ulog_clear && !soft_clear |=> $stable(
      ecc_ulog_reg
  ));
  a_ulog_load :
  assert property (@(posedge clk) disable iff (rst)
                   ecc_uncorr && (!ulog_valid || ulog_clear) && !soft_clear
                   |=> ecc_ulog_reg == $past(
      log_entry
  ));
  a_ulog_clear :
  assert property (@(posedge clk) disable iff (rst)
                   ulog_clear && !ecc_uncorr |=> ecc_ulog_reg == '0);
  a_ulog_cause :
  assert property (@(posedge clk) disable iff (rst) $rose(ulog_valid) |-> $past(ecc_uncorr));

  a_clog_hold :
  assert property (@(posedge clk) disable iff (rst)
                   clog_valid && !clog_clear && !soft_clear |=> $stable(
      ecc_clog_reg
  ));
  a_clog_load :
  assert property (@(posedge clk) disable iff (rst)
                   corr_only && (!clog_valid || clog_clear) && !soft_clear
                   |=> ecc_clog_reg == $past(
      log_entry
  ));
  a_clog_clear :
  assert property (@(posedge clk) disable iff (rst)
                   clog_clear && !corr_only |=> ecc_clog_reg == '0);
  a_clog_cause :
  assert property (@(posedge clk) disable iff (rst) $rose(clog_valid) |-> $past(corr_only));

endmodule

bind bxm_regs bxm_regs_sva u_bxm_regs_sva (
    .clk           (clk),
    .rst           (rst),
    .s_awvalid     (s_awvalid),
    .s_awready     (s_awready),
    .s_wvalid      (s_wvalid),
    .s_wready      (s_wready),
    .s_bvalid      (s_bvalid),
    .s_bready      (s_bready),
    .s_arvalid     (s_arvalid),
    .s_arready     (s_arready),
    .s_rvalid      (s_rvalid),
    .s_rready      (s_rready),
    .s_rdata       (s_rdata),
    .aw_held_reg   (aw_held_reg),
    .w_held_reg    (w_held_reg),
    .write_fire    (write_fire),
    .read_fire     (read_fire),
    .ring_size_log2(ring_size_log2),
    .ring_tail     (ring_tail),
    .soft_clear    (soft_clear),
    .srst_req      (srst_req),
    .srst_quiet    (srst_quiet),
    .slot_block    (slot_block),
    .slot_busy     (slot_busy),
    .slot_loaded   (slot_loaded),
    .sl_req_valid  (sl_req_valid),
    .sl_req_ready  (sl_req_ready),
    .ecc_corr      (ecc_corr),
    .ecc_uncorr    (ecc_uncorr),
    .ecc_log_bank  (ecc_log_bank),
    .ecc_log_word  (ecc_log_word),
    .ecc_log_req   (ecc_log_req),
    .ecc_log_job   (ecc_log_job),
    .ulog_clear    (ulog_clear),
    .clog_clear    (clog_clear),
    .ecc_ulog_reg  (ecc_ulog_reg),
    .ecc_clog_reg  (ecc_clog_reg)
);
