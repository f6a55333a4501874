// ============================================================================
// bxm_spad_sva.sv : scratchpad arbitration, layout and latency checks
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_spad_defs.vh"

module bxm_spad_sva #(
    parameter LANES      = 64,
    parameter SPAD_DEPTH = `BXM_SPAD_DEPTH,
    parameter NREQ       = `BXM_SPAD_NREQ
) (
    input logic                                     clk,
    input logic                                     rst,
    input logic [                         NREQ-1:0] req_valid,
    input logic [                         NREQ-1:0] req_ready,
    input logic [                         NREQ-1:0] req_write,
    input logic [                         NREQ-1:0] req_mode,
    input logic [                         NREQ-1:0] req_job,
    input logic [               NREQ*`BXM_LP_W-1:0] req_lp,
    input logic [         NREQ*`BXM_SPAD_ROW_W-1:0] req_row,
    input logic [        NREQ*`BXM_LOGN_CODE_W-1:0] req_logn,
    input logic [           NREQ*LANES*`BXM_MW-1:0] req_wdata,
    input logic [                         NREQ-1:0] rd_valid,
    input logic                                     scrub_valid,
    input logic                                     scrub_ready,
    input logic                                     ecc_corr,
    input logic                                     ecc_uncorr,
    input logic                                     ecc_err_valid,
    input logic [                   `BXM_JOB_W-1:0] ecc_err_job,
    input logic [             `BXM_SPAD_BANK_W-1:0] ecc_log_bank,
    input logic [             `BXM_SPAD_WORD_W-1:0] ecc_log_word,
    input logic [              `BXM_SPAD_REQ_W-1:0] ecc_log_req,
    input logic [                   `BXM_JOB_W-1:0] ecc_log_job,
    input logic                                     scrub_grant,
    input logic                                     scrub_row_valid,
    input logic [                    `BXM_LP_W-1:0] scrub_row_lp,
    input logic [              `BXM_SPAD_ROW_W-1:0] scrub_row_index,
    input logic [             `BXM_LOGN_CODE_W-1:0] scrub_row_logn,
    input logic [                        LANES-1:0] bank_en_reg,
    input logic [                        LANES-1:0] bank_we_reg,
    input logic [     LANES*$clog2(SPAD_DEPTH)-1:0] bank_addr_reg,
    input logic [       LANES*`BXM_SPAD_CODE_W-1:0] bank_wdata_reg,
    input logic                                     rdata_read,
    input logic [       LANES*`BXM_SPAD_CODE_W-1:0] ram_rdata
);

  localparam int BANKS = LANES;
  localparam int AW = $clog2(SPAD_DEPTH);
  localparam int MW = `BXM_MW;
  localparam int CW = `BXM_SPAD_CODE_W;
  localparam int LPW = `BXM_LP_W;
  localparam int ROWW = `BXM_SPAD_ROW_W;
  localparam int NW = `BXM_LOGN_CODE_W;
  localparam int LAT = `BXM_SPAD_RD_LAT;
  localparam int BANK_STAGE = 4;
  localparam int RDATA_STAGE = 5;
  localparam int EW = `BXM_ECC_W;
  localparam int LOG_LAT = `BXM_SPAD_LOG_LAT;

  // Bank read data, out of the bank's own register, to the error log event
  localparam int LOG_STAGES = LAT - RDATA_STAGE - 1 + LOG_LAT;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  // --------------------------------------------------------------------------
  // Layout from its definition
  // --------------------------------------------------------------------------
  function automatic int group_size(int logn);
    return (logn == 0) ? 64 : 128;
  endfunction

  function automatic int coefficient(bit stride, int logn, int row, int lane);
    int n, groups_per_row, b, a0;
    n = 1 << (12 + logn);
    if (!stride) return row * LANES + lane;
    groups_per_row = n / group_size(logn) / LANES;
    b = row / groups_per_row;
    a0 = (row % groups_per_row) * LANES;
    return (a0 + lane) * group_size(logn) + b;
  endfunction

  function automatic int bank_of(int logn, int i);
    return (i / group_size(logn) + i % group_size(logn)) % BANKS;
  endfunction

  function automatic int word_of(int logn, int lp, int i);
    return lp * ((1 << (12 + logn)) / BANKS) + i / BANKS;
  endfunction

  // --------------------------------------------------------------------------
  // Granted request, as seen at the ports
  // --------------------------------------------------------------------------
  logic          any_grant;
  logic          sel_write;
  logic          sel_stride;
  int            sel_lp;
  int            sel_row;
  int            sel_logn;
  logic [MW-1:0] sel_lane_data[LANES];

  always_comb begin
    any_grant  = (req_ready != '0) || scrub_grant;
    sel_write  = scrub_grant;
    sel_stride = 1'b0;
    sel_lp     = int'(scrub_row_lp);
    sel_row    = int'(scrub_row_index);
    sel_logn   = int'(scrub_row_logn);
    for (int j = 0; j < LANES; j++) sel_lane_data[j] = '0;
    for (int c = 0; c < NREQ; c++) begin
      if (req_ready[c]) begin
        sel_write  = req_write[c];
        sel_stride = req_mode[c] == `BXM_SPAD_STRIDE;
        sel_lp     = int'(req_lp[c*LPW+:LPW]);
        sel_row    = int'(req_row[c*ROWW+:ROWW]);
        sel_logn   = int'(req_logn[c*NW+:NW]);
        for (int j = 0; j < LANES; j++) begin
          sel_lane_data[j] = req_wdata[(c*LANES+j)*MW+:MW];
        end
      end
    end
  end

  // Lanes per bank and the word each bank must use
  int lanes_on_bank[BANKS];
  int expected_word[BANKS];
  logic [MW-1:0] expected_data[BANKS];
  logic bank_conflict;
  logic lp_out_of_range;
  logic row_out_of_range;

  always_comb begin
    int i;
    logic [$clog2(BANKS)-1:0] bank;
    for (int k = 0; k < BANKS; k++) begin
      lanes_on_bank[k] = 0;
      expected_word[k] = 0;
      expected_data[k] = '0;
    end
    for (int j = 0; j < LANES; j++) begin
      i = coefficient(sel_stride, sel_logn, sel_row, j);
      bank = $clog2(BANKS)'(bank_of(sel_logn, i));
      lanes_on_bank[bank]++;
      expected_word[bank] = word_of(sel_logn, sel_lp, i);
      expected_data[bank] = sel_lane_data[j];
    end
    bank_conflict = 1'b0;
    for (int k = 0; k < BANKS; k++) begin
      if (lanes_on_bank[k] != 1) bank_conflict = 1'b1;
    end
    lp_out_of_range  = (sel_lp + 1) * ((1 << (12 + sel_logn)) / BANKS) > SPAD_DEPTH;
    row_out_of_range = sel_row >= (1 << (12 + sel_logn)) / LANES;
  end

  // Expected bank inputs, four cycles after the grant
  logic          pipe_valid[BANK_STAGE];
  logic          pipe_write[BANK_STAGE];
  int            pipe_word [BANK_STAGE] [BANKS];
  logic [MW-1:0] pipe_data [BANK_STAGE] [BANKS];

  always_ff @(posedge clk) begin
    for (int s = BANK_STAGE - 1; s > 0; s--) begin
      pipe_valid[s] <= pipe_valid[s-1];
      pipe_write[s] <= pipe_write[s-1];
      pipe_word[s]  <= pipe_word[s-1];
      pipe_data[s]  <= pipe_data[s-1];
    end
    pipe_valid[0] <= !rst && any_grant;
    pipe_write[0] <= sel_write;
    pipe_word[0]  <= expected_word;
    pipe_data[0]  <= expected_data;
    if (rst) begin
      for (int s = 0; s < BANK_STAGE; s++) pipe_valid[s] <= 1'b0;
    end
  end

  logic bank_mismatch;

  always_comb begin
    bank_mismatch = 1'b0;
    for (int k = 0; k < BANKS; k++) begin
      if (bank_addr_reg[k*AW+:AW] != AW'(pipe_word[BANK_STAGE-1][k])) bank_mismatch = 1'b1;
      if (pipe_write[BANK_STAGE-1] && bank_wdata_reg[k*CW+:MW] != pipe_data[BANK_STAGE-1][k])
        bank_mismatch = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Arbitration
  // --------------------------------------------------------------------------
  a_one_grant :
  assert property ($onehot0({req_ready, scrub_grant}));

  a_grant_valid :
  assert property ((req_ready & ~req_valid) == '0);

  a_ntt_first :
  assert property (req_valid[`BXM_SPAD_NTT] |-> req_ready[`BXM_SPAD_NTT]);

  a_work_conserving :
  assert property ((req_valid != '0) |-> (req_ready != '0));

  a_scrub_last :
  assert property (scrub_grant |-> scrub_row_valid && (req_valid == '0));

  a_no_grant_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst |-> (req_ready == '0) && !scrub_ready);

  // --------------------------------------------------------------------------
  // Layout, one access per bank
  // --------------------------------------------------------------------------
  a_bank_conflict_free :
  assert property (any_grant |-> !bank_conflict);

  a_lp_in_range :
  assert property (any_grant |-> !lp_out_of_range && !row_out_of_range && sel_logn <= 2);

  a_banks_together :
  assert property ((bank_en_reg == '0) || (bank_en_reg == '1));

  a_bank_in_order :
  assert property ((bank_en_reg != '0) == pipe_valid[BANK_STAGE-1]);

  a_bank_write :
  assert property ((bank_en_reg != '0) |-> (bank_we_reg == {BANKS{pipe_write[BANK_STAGE-1]}}));

  a_bank_address :
  assert property ((bank_en_reg != '0) |-> !bank_mismatch);

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  a_one_read :
  assert property ($onehot0(rd_valid));

  a_ecc_err_with_read :
  assert property (ecc_err_valid |-> (rd_valid != '0));

  // --------------------------------------------------------------------------
  // Error log events
  // --------------------------------------------------------------------------
  // Each bank word at the RAM output is classified here from the check
  // matrix, and the lowest failing bank and its address are carried to the
  // cycle of the event.
  logic [MW-1:0] secded_row[EW];
  assign secded_row = '{
          `BXM_SECDED_ROW0,
          `BXM_SECDED_ROW1,
          `BXM_SECDED_ROW2,
          `BXM_SECDED_ROW3,
          `BXM_SECDED_ROW4,
          `BXM_SECDED_ROW5,
          `BXM_SECDED_ROW6
      };

  logic [BANKS-1:0] ram_corrected;
  logic [BANKS-1:0] ram_uncorrectable;

  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      logic [CW-1:0] word;
      logic [EW-1:0] syndrome;
      logic          single;
      word = ram_rdata[k*CW+:CW];
      for (int e = 0; e < EW; e++) syndrome[e] = word[MW+e] ^ (^(word[MW-1:0] & secded_row[e]));
      single = $onehot(syndrome);
      for (int d = 0; d < MW; d++) begin
        logic [EW-1:0] column;
        for (int e = 0; e < EW; e++) column[e] = secded_row[e][d];
        if (syndrome == column) single = 1'b1;
      end
      ram_corrected[k]     = single;
      ram_uncorrectable[k] = (syndrome != '0) && !single;
    end
  end

  logic [   AW-1:0] read_addr_reg[     BANKS];
  logic [   AW-1:0] rdata_addr_reg[    BANKS];
  logic             log_valid    [LOG_STAGES];
  logic [BANKS-1:0] log_corr     [LOG_STAGES];
  logic [BANKS-1:0] log_uncorr   [LOG_STAGES];
  logic [   AW-1:0] log_addr     [LOG_STAGES] [BANKS];

  always_ff @(posedge clk) begin
    for (int k = 0; k < BANKS; k++) read_addr_reg[k] <= bank_addr_reg[k*AW+:AW];
    rdata_addr_reg <= read_addr_reg;
    for (int s = LOG_STAGES - 1; s > 0; s--) begin
      log_valid[s]  <= log_valid[s-1];
      log_corr[s]   <= log_corr[s-1];
      log_uncorr[s] <= log_uncorr[s-1];
      log_addr[s]   <= log_addr[s-1];
    end
    log_valid[0]  <= !rst && rdata_read;
    log_corr[0]   <= ram_corrected;
    log_uncorr[0] <= ram_uncorrectable;
    log_addr[0]   <= rdata_addr_reg;
    if (rst) begin
      for (int s = 0; s < LOG_STAGES; s++) log_valid[s] <= 1'b0;
    end
  end

  logic             log_due;
  logic             due_corr;
  logic             due_uncorr;
  logic [BANKS-1:0] due_failing;
  int               due_bank;

  always_comb begin
    log_due     = log_valid[LOG_STAGES-1];
    due_corr    = log_due && (log_corr[LOG_STAGES-1] != '0);
    due_uncorr  = log_due && (log_uncorr[LOG_STAGES-1] != '0);
    due_failing = due_uncorr ? log_uncorr[LOG_STAGES-1] : log_corr[LOG_STAGES-1];
    due_bank    = 0;
    for (int k = BANKS - 1; k >= 0; k--) if (due_failing[k]) due_bank = k;
  end

  a_ecc_log_kind :
  assert property ((ecc_corr == due_corr) && (ecc_uncorr == due_uncorr));

  a_ecc_log_bank :
  assert property ((ecc_corr || ecc_uncorr) |->
                   (int'(ecc_log_bank) == due_bank) &&
                   (ecc_log_word == log_addr[LOG_STAGES-1][due_bank]));

  a_ecc_log_after_read :
  assert property ((ecc_corr || ecc_uncorr) |-> $past(
      rd_valid, LOG_LAT
  ) == (NREQ'(1) << ecc_log_req));

  a_ecc_log_charged :
  assert property (ecc_err_valid |-> ##LOG_LAT ecc_uncorr && (ecc_log_job == $past(
      ecc_err_job, LOG_LAT
  )));

  a_ecc_log_after_err :
  assert property (ecc_uncorr |-> $past(ecc_err_valid, LOG_LAT));

  genvar c;
  generate
    for (c = 0; c < NREQ; c++) begin : g_client
      wire [LANES*MW+LPW+ROWW+NW+2:0] fields = {
        req_write[c],
        req_mode[c],
        req_job[c],
        req_lp[c*LPW+:LPW],
        req_row[c*ROWW+:ROWW],
        req_logn[c*NW+:NW],
        req_wdata[c*LANES*MW+:LANES*MW]
      };

      a_read_latency :
      assert property (req_valid[c] && req_ready[c] && !req_write[c] |-> ##LAT rd_valid[c]);

      a_read_requested :
      assert property (rd_valid[c] |-> $past(req_valid[c] && req_ready[c] && !req_write[c], LAT));

      a_request_held :
      assert property (req_valid[c] && !req_ready[c] |=> req_valid[c]);

      // Held payload, compared against a copy to keep the wide vector out of
      // sampled-value functions.
      logic                            waiting_reg;
      logic [LANES*MW+LPW+ROWW+NW+2:0] fields_reg;

      always_ff @(posedge clk) begin
        waiting_reg <= !rst && req_valid[c] && !req_ready[c];
        fields_reg  <= fields;
      end

      a_request_stable :
      assert property (waiting_reg |-> fields == fields_reg);
    end
  endgenerate

  a_scrub_held :
  assert property (scrub_valid && !scrub_ready |=> scrub_valid);

endmodule

bind bxm_spad bxm_spad_sva #(
    .LANES     (LANES),
    .SPAD_DEPTH(SPAD_DEPTH),
    .NREQ      (NREQ)
) u_sva (
    .clk            (clk),
    .rst            (rst),
    .req_valid      (req_valid),
    .req_ready      (req_ready),
    .req_write      (req_write),
    .req_mode       (req_mode),
    .req_job        (req_job),
    .req_lp         (req_lp),
    .req_row        (req_row),
    .req_logn       (req_logn),
    .req_wdata      (req_wdata),
    .rd_valid       (rd_valid),
    .scrub_valid    (scrub_valid),
    .scrub_ready    (scrub_ready),
    .ecc_corr       (ecc_corr),
    .ecc_uncorr     (ecc_uncorr),
    .ecc_err_valid  (ecc_err_valid),
    .ecc_err_job    (ecc_err_job),
    .ecc_log_bank   (ecc_log_bank),
    .ecc_log_word   (ecc_log_word),
    .ecc_log_req    (ecc_log_req),
    .ecc_log_job    (ecc_log_job),
    .scrub_grant    (scrub_grant),
    .scrub_row_valid(scrub_row_valid),
    .scrub_row_lp   (scrub_row_lp),
    .scrub_row_index(scrub_row_index),
    .scrub_row_logn (scrub_row_logn),
    .bank_en_reg    (bank_en_reg),
    .bank_we_reg    (bank_we_reg),
    .bank_addr_reg  (bank_addr_reg),
    .bank_wdata_reg (bank_wdata_reg),
    .rdata_read     (return_read_reg),
    .ram_rdata      (ram_rdata)
);
