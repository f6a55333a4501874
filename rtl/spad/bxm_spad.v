// ============================================================================
// bxm_spad.v : banked SECDED scratchpad with skewed layout
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_spad_defs.vh"

module bxm_spad #(
    parameter LANES      = 64,
    parameter SPAD_DEPTH = `BXM_SPAD_DEPTH,
    parameter NREQ       = `BXM_SPAD_NREQ
) (
    input  wire                             clk,
    input  wire                             rst,
    // Requesters
    input  wire [                 NREQ-1:0] req_valid,
    output wire [                 NREQ-1:0] req_ready,
    input  wire [                 NREQ-1:0] req_write,
    input  wire [                 NREQ-1:0] req_mode,
    input  wire [      NREQ*`BXM_JOB_W-1:0] req_job,
    input  wire [       NREQ*`BXM_LP_W-1:0] req_lp,
    input  wire [ NREQ*`BXM_SPAD_ROW_W-1:0] req_row,
    input  wire [NREQ*`BXM_LOGN_CODE_W-1:0] req_logn,
    input  wire [   NREQ*LANES*`BXM_MW-1:0] req_wdata,
    output wire [                 NREQ-1:0] rd_valid,
    output wire [        LANES*`BXM_MW-1:0] rd_data,
    // Scrub
    input  wire                             scrub_valid,
    output wire                             scrub_ready,
    input  wire [    `BXM_SPAD_SCRUB_W-1:0] scrub_lp,
    input  wire [    `BXM_SPAD_SCRUB_W-1:0] scrub_count,
    input  wire [     `BXM_LOGN_CODE_W-1:0] scrub_logn,
    output wire                             scrub_done,
    // ECC events
    output wire                             ecc_corr,
    output wire                             ecc_uncorr,
    output wire                             ecc_err_valid,
    output wire [           `BXM_JOB_W-1:0] ecc_err_job,
    output wire [     `BXM_SPAD_BANK_W-1:0] ecc_log_bank,
    output wire [     `BXM_SPAD_WORD_W-1:0] ecc_log_word,
    output wire [      `BXM_SPAD_REQ_W-1:0] ecc_log_req,
    output wire [           `BXM_JOB_W-1:0] ecc_log_job
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam integer BANKS = LANES;
  localparam integer LB = $clog2(LANES);
  localparam integer DEPTH = SPAD_DEPTH;
  localparam integer AW = $clog2(DEPTH);
  localparam integer MW = `BXM_MW;
  localparam integer CW = `BXM_SPAD_CODE_W;
  localparam integer JW = `BXM_JOB_W;
  localparam integer LPW = `BXM_LP_W;
  localparam integer ROWW = `BXM_SPAD_ROW_W;
  localparam integer NW = `BXM_LOGN_CODE_W;
  localparam integer CLW = $clog2(NREQ + 1);
  localparam integer DW = LANES * MW;
  localparam integer CDW = LANES * CW;
  localparam integer BANK_W = `BXM_SPAD_BANK_W;
  localparam integer REQ_W = `BXM_SPAD_REQ_W;
  localparam integer GROUP = 8;
  localparam integer GROUPS = BANKS / GROUP;
  localparam integer GB = $clog2(GROUP);

  // Word placement of a request, {stride, lane shift, rotation, address},
  // kept with a read for the error log
  localparam integer PLACE_W = 1 + 4 + LB + AW;

  // Word of one bank
  // A row request uses one word address in every bank. A stride request also
  // places the lane served by the bank, (bank - rotate) mod BANKS, at the
  // lane shift, just above the b / BANKS field.
  // The function is automatic, because Yosys keeps a static function's
  // arguments as one copy, which two callers in different blocks would both
  // drive.
  function automatic [AW-1:0] bank_word;
    input [PLACE_W-1:0] place;
    input [LB-1:0] bank;
    begin
      bank_word = place[AW+LB+4] ?
          (place[AW-1:0] | ({{(AW - LB) {1'b0}}, bank - place[AW+:LB]} << place[AW+LB+:4])) :
          place[AW-1:0];
    end
  endfunction

  // Pipeline, grant in cycle 0
  // The banks span several square millimetres, so stages 1, 2 and 6 are
  // placed along the wires between the requesters and the banks. The read
  // data of stage 5 leaves a flop inside each bank block, so the bank pins
  // carry no logic.
  //   stage  register                  logic in front of it
  //   0      bxm_spad_arb requests     arbitration on the valid bits only
  //   1      sel_*                     request select by the registered grant
  //   2      enc_*                     SECDED encode, address fields
  //   3      bank_*                    lane to bank rotation, bank address
  //   4      RAM output, ram_*         bank access
  //   5      bank rdata, return_*      macro row select inside bxm_ram_sp
  //   6      lane_*                    bank to lane rotation
  //   7      check_*                   SECDED decode and correct
  //   8      rd_valid, rd_data,        flag reduction, client select,
  //          ecc_err_*, flag_*         failing lanes to bank order
  //   9      first_*                   lowest failing bank
  //   10     ecc_corr, ecc_uncorr,     word address of that bank
  //          ecc_log_*

  // --------------------------------------------------------------------------
  // Arbitration and stages 0 and 1
  // --------------------------------------------------------------------------
  wire [NREQ-1:0] grant;
  wire            scrub_grant;
  wire            scrub_row_valid;
  wire [ LPW-1:0] scrub_row_lp;
  wire [ROWW-1:0] scrub_row_index;
  wire [  NW-1:0] scrub_row_logn;

  wire            sel_valid;
  wire [ CLW-1:0] sel_client;
  wire            sel_write;
  wire            sel_mode;
  wire [  JW-1:0] sel_job;
  wire [ LPW-1:0] sel_lp;
  wire [ROWW-1:0] sel_row;
  wire [  NW-1:0] sel_logn;
  wire [  DW-1:0] sel_wdata;

  bxm_spad_arb #(
      .LANES(LANES),
      .NREQ (NREQ)
  ) u_arb (
      .clk           (clk),
      .rst           (rst),
      .req_valid     (req_valid),
      .req_write     (req_write),
      .req_mode      (req_mode),
      .req_job       (req_job),
      .req_lp        (req_lp),
      .req_row       (req_row),
      .req_logn      (req_logn),
      .req_wdata     (req_wdata),
      .grant         (grant),
      .scrub_valid   (scrub_row_valid),
      .scrub_lp      (scrub_row_lp),
      .scrub_row     (scrub_row_index),
      .scrub_logn    (scrub_row_logn),
      .sel_valid_reg (sel_valid),
      .sel_client_reg(sel_client),
      .sel_write_reg (sel_write),
      .sel_mode_reg  (sel_mode),
      .sel_job_reg   (sel_job),
      .sel_lp_reg    (sel_lp),
      .sel_row_reg   (sel_row),
      .sel_logn_reg  (sel_logn),
      .sel_wdata_reg (sel_wdata)
  );

  bxm_spad_scrub #(
      .LANES(LANES)
  ) u_scrub (
      .clk        (clk),
      .rst        (rst),
      .scrub_valid(scrub_valid),
      .scrub_ready(scrub_ready),
      .scrub_lp   (scrub_lp),
      .scrub_count(scrub_count),
      .scrub_logn (scrub_logn),
      .scrub_done (scrub_done),
      .row_valid  (scrub_row_valid),
      .row_grant  (scrub_grant),
      .row_lp     (scrub_row_lp),
      .row_index  (scrub_row_index),
      .row_logn   (scrub_row_logn)
  );

  assign req_ready   = grant;

  // The arbiter makes the same scrub decision for its own select, and the
  // copy here keeps the grant pin of the block out of the scrub logic
  assign scrub_grant = !rst && scrub_row_valid && (req_valid == {NREQ{1'b0}});

  // --------------------------------------------------------------------------
  // Stage 2, encode and address fields
  // --------------------------------------------------------------------------
  // Coefficient i = a G + b sits in bank (a + b) mod BANKS at word
  // lp N / BANKS + i / BANKS. The address fields are whole powers of two and
  // never overlap, so they are joined with OR rather than added.
  wire [CDW-1:0] code;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_encode
      wire [MW-1:0] residue = sel_wdata[lane*MW+:MW];
      wire [CW-MW-1:0] check;

      bxm_secded_enc u_enc (
          .data (residue),
          .check(check)
      );

      assign code[lane*CW+:CW] = {check, residue};
    end
  endgenerate

  reg [3:0] words_log;
  reg [3:0] group_log;
  wire [3:0] lane_shift = group_log - LB[3:0];
  wire [3:0] groups_log = words_log - group_log;
  wire [AW-1:0] lp_base = {{(AW - LPW) {1'b0}}, sel_lp} << words_log;
  wire [LB-1:0] row_rotate = sel_row[lane_shift+:LB];
  wire [LB-1:0] stride_rotate = sel_row[groups_log+:LB];
  wire [ROWW-1:0] stride_k_low = sel_row & ~({ROWW{1'b1}} << groups_log);
  wire [ROWW-1:0] stride_b_high = sel_row >> (groups_log + LB[3:0]);
  wire [  AW-1:0] stride_offset = ({{(AW - ROWW) {1'b0}}, stride_k_low} << group_log) |
                                  {{(AW - ROWW) {1'b0}}, stride_b_high};

  always @(*) begin
    case (sel_logn)
      `BXM_LOGN_4K: begin
        words_log = 4'd12 - LB[3:0];
        group_log = 4'd6;
      end
      `BXM_LOGN_8K: begin
        words_log = 4'd13 - LB[3:0];
        group_log = 4'd7;
      end
      default: begin
        words_log = 4'd14 - LB[3:0];
        group_log = 4'd7;
      end
    endcase
  end

  reg           enc_valid_reg;
  reg [CLW-1:0] enc_client_reg;
  reg           enc_write_reg;
  reg           enc_stride_reg;
  reg [ JW-1:0] enc_job_reg;
  reg [ LB-1:0] enc_rotate_reg;
  reg [ AW-1:0] enc_addr_reg;
  reg [    3:0] enc_lane_shift_reg;
  reg [CDW-1:0] enc_code_reg;

  always @(posedge clk) begin
    if (rst) begin
      enc_valid_reg <= 1'b0;
    end else begin
      enc_valid_reg <= sel_valid;
    end
  end

  always @(posedge clk) begin
    if (sel_valid) begin
      enc_client_reg     <= sel_client;
      enc_write_reg      <= sel_write;
      enc_stride_reg     <= (sel_mode == `BXM_SPAD_STRIDE);
      enc_job_reg        <= sel_job;
      enc_lane_shift_reg <= lane_shift;
      enc_code_reg       <= code;
      if (sel_mode == `BXM_SPAD_STRIDE) begin
        enc_rotate_reg <= stride_rotate;
        enc_addr_reg   <= lp_base | stride_offset;
      end else begin
        enc_rotate_reg <= row_rotate;
        enc_addr_reg   <= lp_base | {{(AW - ROWW) {1'b0}}, sel_row};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3, bank inputs
  // --------------------------------------------------------------------------
  wire [CDW-1:0] bank_code;
  wire [PLACE_W-1:0] enc_place = {enc_stride_reg, enc_lane_shift_reg, enc_rotate_reg, enc_addr_reg};

  bxm_spad_rotate #(
      .LANES(LANES),
      .WIDTH(CW)
  ) u_rotate_write (
      .data_in (enc_code_reg),
      .amount  (enc_rotate_reg),
      .data_out(bank_code)
  );

  // Enables are registered per bank to keep each one next to its macro.
  reg     [   BANKS-1:0] bank_en_reg;
  reg     [   BANKS-1:0] bank_we_reg;
  reg     [BANKS*AW-1:0] bank_addr_reg;
  reg     [     CDW-1:0] bank_wdata_reg;
  reg                    bank_read_reg;
  reg     [     CLW-1:0] bank_client_reg;
  reg     [      JW-1:0] bank_job_reg;
  reg     [      LB-1:0] bank_unrotate_reg;
  reg     [ PLACE_W-1:0] bank_place_reg;

  reg     [BANKS*AW-1:0] bank_addr;

  integer                b;

  always @(*) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      bank_addr[b*AW+:AW] = bank_word(enc_place, b[LB-1:0]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      bank_en_reg   <= {BANKS{1'b0}};
      bank_read_reg <= 1'b0;
    end else begin
      bank_en_reg   <= {BANKS{enc_valid_reg}};
      bank_read_reg <= enc_valid_reg && !enc_write_reg;
    end
  end

  always @(posedge clk) begin
    if (enc_valid_reg) begin
      bank_we_reg       <= {BANKS{enc_write_reg}};
      bank_wdata_reg    <= bank_code;
      bank_client_reg   <= enc_client_reg;
      bank_job_reg      <= enc_job_reg;
      bank_unrotate_reg <= {LB{1'b0}} - enc_rotate_reg;
      bank_addr_reg     <= bank_addr;
      bank_place_reg    <= enc_place;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4, banks
  // --------------------------------------------------------------------------
  wire [CDW-1:0] ram_rdata;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      bxm_ram_sp #(
          .WIDTH  (CW),
          .DEPTH  (DEPTH),
          .OUT_REG(1)
      ) u_ram (
          .clk  (clk),
          .en   (bank_en_reg[bank]),
          .we   (bank_we_reg[bank]),
          .addr (bank_addr_reg[bank*AW+:AW]),
          .wdata(bank_wdata_reg[bank*CW+:CW]),
          .rdata(ram_rdata[bank*CW+:CW])
      );
    end
  endgenerate

  reg               ram_read_reg;
  reg [    CLW-1:0] ram_client_reg;
  reg [     JW-1:0] ram_job_reg;
  reg [     LB-1:0] ram_unrotate_reg;
  reg [PLACE_W-1:0] ram_place_reg;

  always @(posedge clk) begin
    if (rst) begin
      ram_read_reg <= 1'b0;
    end else begin
      ram_read_reg <= bank_read_reg;
    end
  end

  always @(posedge clk) begin
    if (bank_read_reg) begin
      ram_client_reg   <= bank_client_reg;
      ram_job_reg      <= bank_job_reg;
      ram_unrotate_reg <= bank_unrotate_reg;
      ram_place_reg    <= bank_place_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 5, read data toward the requesters
  // --------------------------------------------------------------------------
  reg               return_read_reg;
  reg [    CLW-1:0] return_client_reg;
  reg [     JW-1:0] return_job_reg;
  reg [     LB-1:0] return_unrotate_reg;
  reg [PLACE_W-1:0] return_place_reg;

  always @(posedge clk) begin
    if (rst) begin
      return_read_reg <= 1'b0;
    end else begin
      return_read_reg <= ram_read_reg;
    end
  end

  always @(posedge clk) begin
    if (ram_read_reg) begin
      return_client_reg   <= ram_client_reg;
      return_job_reg      <= ram_job_reg;
      return_unrotate_reg <= ram_unrotate_reg;
      return_place_reg    <= ram_place_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 6, lane order
  // --------------------------------------------------------------------------
  wire [CDW-1:0] lane_code;

  bxm_spad_rotate #(
      .LANES(LANES),
      .WIDTH(CW)
  ) u_rotate_read (
      .data_in (ram_rdata),
      .amount  (return_unrotate_reg),
      .data_out(lane_code)
  );

  reg               lane_read_reg;
  reg [    CLW-1:0] lane_client_reg;
  reg [     JW-1:0] lane_job_reg;
  reg [    CDW-1:0] lane_code_reg;
  reg [PLACE_W-1:0] lane_place_reg;

  always @(posedge clk) begin
    if (rst) begin
      lane_read_reg <= 1'b0;
    end else begin
      lane_read_reg <= return_read_reg;
    end
  end

  always @(posedge clk) begin
    if (return_read_reg) begin
      lane_client_reg <= return_client_reg;
      lane_job_reg    <= return_job_reg;
      lane_code_reg   <= lane_code;
      lane_place_reg  <= return_place_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 7, decode
  // --------------------------------------------------------------------------
  wire [   DW-1:0] decoded;
  wire [LANES-1:0] lane_corrected;
  wire [LANES-1:0] lane_uncorrectable;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_decode
      bxm_secded_dec u_dec (
          .code         (lane_code_reg[lane*CW+:CW]),
          .data         (decoded[lane*MW+:MW]),
          .corrected    (lane_corrected[lane]),
          .uncorrectable(lane_uncorrectable[lane])
      );
    end
  endgenerate

  reg               check_read_reg;
  reg [    CLW-1:0] check_client_reg;
  reg [     JW-1:0] check_job_reg;
  reg [     DW-1:0] check_data_reg;
  reg [  LANES-1:0] check_corrected_reg;
  reg [  LANES-1:0] check_uncorrectable_reg;
  reg [PLACE_W-1:0] check_place_reg;

  always @(posedge clk) begin
    if (rst) begin
      check_read_reg <= 1'b0;
    end else begin
      check_read_reg <= lane_read_reg;
    end
  end

  always @(posedge clk) begin
    if (lane_read_reg) begin
      check_client_reg        <= lane_client_reg;
      check_job_reg           <= lane_job_reg;
      check_data_reg          <= decoded;
      check_corrected_reg     <= lane_corrected;
      check_uncorrectable_reg <= lane_uncorrectable;
      check_place_reg         <= lane_place_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 8, read data and failing lanes
  // --------------------------------------------------------------------------
  // The log reports uncorrectable lanes when a read has any, else corrected
  // ones, so one flag vector goes on to the bank search.
  wire any_corrected = |check_corrected_reg;
  wire any_uncorrectable = |check_uncorrectable_reg;
  wire [LB-1:0] check_rotate = check_place_reg[AW+:LB];
  wire [LANES-1:0] failing_lanes = any_uncorrectable ? check_uncorrectable_reg : check_corrected_reg;
  wire [BANKS-1:0] failing_banks;

  bxm_spad_rotate #(
      .LANES(LANES),
      .WIDTH(1)
  ) u_rotate_flags (
      .data_in (failing_lanes),
      .amount  (check_rotate),
      .data_out(failing_banks)
  );

  reg     [   NREQ-1:0] rd_valid_reg;
  reg     [     DW-1:0] rd_data_reg;
  reg                   ecc_err_valid_reg;
  reg     [     JW-1:0] ecc_err_job_reg;
  reg                   flag_corr_reg;
  reg                   flag_uncorr_reg;
  reg     [  BANKS-1:0] flag_bank_reg;
  reg     [  REQ_W-1:0] flag_client_reg;
  reg     [     JW-1:0] flag_job_reg;
  reg     [PLACE_W-1:0] flag_place_reg;

  integer               r;

  always @(posedge clk) begin
    if (rst) begin
      rd_valid_reg      <= {NREQ{1'b0}};
      ecc_err_valid_reg <= 1'b0;
      flag_corr_reg     <= 1'b0;
      flag_uncorr_reg   <= 1'b0;
    end else begin
      for (r = 0; r < NREQ; r = r + 1) begin
        rd_valid_reg[r] <= check_read_reg && (check_client_reg == r[CLW-1:0]);
      end
      ecc_err_valid_reg <= check_read_reg && any_uncorrectable;
      flag_corr_reg     <= check_read_reg && any_corrected;
      flag_uncorr_reg   <= check_read_reg && any_uncorrectable;
    end
  end

  always @(posedge clk) begin
    if (check_read_reg) begin
      rd_data_reg     <= check_data_reg;
      ecc_err_job_reg <= check_job_reg;
      flag_bank_reg   <= failing_banks;
      flag_client_reg <= check_client_reg[REQ_W-1:0];
      flag_job_reg    <= check_job_reg;
      flag_place_reg  <= check_place_reg;
    end
  end

  assign rd_valid      = rd_valid_reg;
  assign rd_data       = rd_data_reg;
  assign ecc_err_valid = ecc_err_valid_reg;
  assign ecc_err_job   = ecc_err_job_reg;

  // --------------------------------------------------------------------------
  // Stage 9, lowest failing bank
  // --------------------------------------------------------------------------
  // Groups of eight banks are searched side by side and then the groups, so
  // the search is two short priority chains rather than one of BANKS.
  wire                    flag_any = flag_corr_reg || flag_uncorr_reg;

  reg     [   GROUPS-1:0] group_found;
  reg     [GROUPS*GB-1:0] group_first;
  reg     [   BANK_W-1:0] first_bank;

  integer                 g;
  integer                 k;

  always @(*) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_found[g] = |flag_bank_reg[g*GROUP+:GROUP];
      group_first[g*GB+:GB] = {GB{1'b0}};
      for (k = GROUP - 1; k >= 0; k = k - 1) begin
        if (flag_bank_reg[g*GROUP+k]) begin
          group_first[g*GB+:GB] = k[GB-1:0];
        end
      end
    end

    first_bank = {BANK_W{1'b0}};
    for (g = GROUPS - 1; g >= 0; g = g - 1) begin
      if (group_found[g]) begin
        first_bank = (g[BANK_W-1:0] << GB) | {{(BANK_W - GB) {1'b0}}, group_first[g*GB+:GB]};
      end
    end
  end

  reg               first_corr_reg;
  reg               first_uncorr_reg;
  reg [ BANK_W-1:0] first_bank_reg;
  reg [  REQ_W-1:0] first_client_reg;
  reg [     JW-1:0] first_job_reg;
  reg [PLACE_W-1:0] first_place_reg;

  always @(posedge clk) begin
    if (rst) begin
      first_corr_reg   <= 1'b0;
      first_uncorr_reg <= 1'b0;
    end else begin
      first_corr_reg   <= flag_corr_reg;
      first_uncorr_reg <= flag_uncorr_reg;
    end
  end

  always @(posedge clk) begin
    if (flag_any) begin
      first_bank_reg   <= first_bank;
      first_client_reg <= flag_client_reg;
      first_job_reg    <= flag_job_reg;
      first_place_reg  <= flag_place_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 10, error log event
  // --------------------------------------------------------------------------
  wire              first_any = first_corr_reg || first_uncorr_reg;

  reg               ecc_corr_reg;
  reg               ecc_uncorr_reg;
  reg  [BANK_W-1:0] ecc_bank_reg;
  reg  [    AW-1:0] ecc_word_reg;
  reg  [ REQ_W-1:0] ecc_req_reg;
  reg  [    JW-1:0] ecc_job_reg;

  always @(posedge clk) begin
    if (rst) begin
      ecc_corr_reg   <= 1'b0;
      ecc_uncorr_reg <= 1'b0;
    end else begin
      ecc_corr_reg   <= first_corr_reg;
      ecc_uncorr_reg <= first_uncorr_reg;
    end
  end

  always @(posedge clk) begin
    if (first_any) begin
      ecc_bank_reg <= first_bank_reg;
      ecc_word_reg <= bank_word(first_place_reg, first_bank_reg[LB-1:0]);
      ecc_req_reg  <= first_client_reg;
      ecc_job_reg  <= first_job_reg;
    end
  end

  assign ecc_corr     = ecc_corr_reg;
  assign ecc_uncorr   = ecc_uncorr_reg;
  assign ecc_log_bank = ecc_bank_reg;
  assign ecc_log_word = {{(`BXM_SPAD_WORD_W - AW) {1'b0}}, ecc_word_reg};
  assign ecc_log_req  = ecc_req_reg;
  assign ecc_log_job  = ecc_job_reg;

endmodule
