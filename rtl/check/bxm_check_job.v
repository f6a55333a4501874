// ============================================================================
// bxm_check_job.v : header, noise and CRC state of one job
// ============================================================================
`include "bxm_defs.vh"

module bxm_check_job #(
    parameter AXI_DW = 512,
    parameter LMAX   = 8,
    parameter JOB    = 0
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        start,
    input  wire [       `BXM_OP_W-1:0] start_op,
    input  wire [                31:0] start_galois,
    input  wire                        kill,
    output reg                         active,
    // Constants in loader order
    input  wire                        const_valid,
    input  wire [                 5:0] const_index,
    input  wire [     `BXM_WORD_W-1:0] const_data,
    input  wire                        const_done,
    output wire [(LMAX+1)*`BXM_MW-1:0] moduli,
    output wire [                31:0] plain_modulus,
    // Ingest and CRC reports
    input  wire                        ing_valid,
    input  wire [          AXI_DW-1:0] ing_data,
    input  wire                        ing_hdr,
    input  wire [      `BXM_JOB_W-1:0] ing_job,
    input  wire [                 1:0] ing_body,
    input  wire                        ing_first,
    input  wire                        crc_valid,
    input  wire [      `BXM_JOB_W-1:0] crc_job,
    input  wire [                 1:0] crc_body,
    input  wire [                31:0] crc_value,
    input  wire                        beat_valid,
    input  wire [      `BXM_JOB_W-1:0] beat_job,
    input  wire [                 1:0] beat_body,
    input  wire                        beat_last,
    input  wire                        beat_fail,
    // Verdicts
    output reg                         hdr_pending,
    input  wire                        hdr_grant,
    output reg  [   `BXM_STATUS_W-1:0] hdr_status,
    output wire [                 3:0] hdr_limbs,
    output wire [`BXM_LOGN_CODE_W-1:0] hdr_logn,
    output wire [                 7:0] hdr_level,
    output reg  [    `BXM_NOISE_W-1:0] hdr_noise,
    output reg                         err_pending,
    input  wire                        err_grant,
    output reg  [   `BXM_STATUS_W-1:0] err_status,
    output reg                         pass_pending,
    input  wire                        pass_grant,
    output wire [                31:0] res_crc
);

  localparam integer WPB = AXI_DW / `BXM_WORD_W;
  localparam integer HDR_BEATS = 8 / WPB;
  localparam integer BEAT_BYTES = AXI_DW / 8;
  localparam [25:0] BEAT_BYTES_V = BEAT_BYTES[25:0];
  localparam [`BXM_JOB_W-1:0] JOB_V = JOB[`BXM_JOB_W-1:0];
  localparam integer BODIES = 3;
  localparam [7:0] OBJ_CT = `BXM_OBJ_CT;
  localparam [7:0] OBJ_PT = `BXM_OBJ_PT;
  localparam [7:0] OBJ_RLK = `BXM_OBJ_RLK;
  localparam [7:0] OBJ_GLK = `BXM_OBJ_GLK;
  localparam integer IDX_LEVEL_I = LMAX + 3;
  localparam [5:0] IDX_LEVEL = IDX_LEVEL_I[5:0];
  localparam integer HDR_LAST_I = HDR_BEATS - 1;
  localparam [3:0] HDR_LAST = HDR_LAST_I[3:0];
  localparam integer LW = (LMAX <= 2) ? 1 : $clog2(LMAX);
  localparam [7:0] LMAX_V = LMAX[7:0];

  integer b;
  integer body_index;
  integer k;
  genvar g;

  // ==========================================================================
  // Job and constants
  // ==========================================================================
  reg [`BXM_OP_W-1:0] op_reg;
  reg [31:0] galois_reg;
  reg const_ready_reg;
  reg [7:0] psid_reg;
  reg [7:0] logn_reg;
  reg [7:0] slot_limbs_reg;
  reg [31:0] t_reg;
  reg [`BXM_MW-1:0] mod_reg[0:LMAX];
  reg [15:0] limit_reg[0:LMAX-1];
  reg [31:0] kpair_reg[0:LMAX-1];

  wire op_b_ct = (op_reg == `BXM_OP_ADD) || (op_reg == `BXM_OP_SUB) || (op_reg == `BXM_OP_CTMUL);
  wire op_b_pt = (op_reg == `BXM_OP_PTADD) || (op_reg == `BXM_OP_PTMUL);
  wire op_key = (op_reg == `BXM_OP_CTMUL) || (op_reg == `BXM_OP_ROTATE);
  wire op_rotate = (op_reg == `BXM_OP_ROTATE);
  wire op_drop = (op_reg == `BXM_OP_MODDROP);

  // Upper half of the level record's noise word holds the second operation
  wire                  k_high = (op_reg == `BXM_OP_PTADD) || (op_reg == `BXM_OP_CTMUL) ||
                                 (op_reg == `BXM_OP_MODDROP);

  always @(posedge clk) begin
    if (start) begin
      op_reg     <= start_op;
      galois_reg <= start_galois;
    end

    if (const_valid) begin
      if (const_index == 6'd0) begin
        psid_reg       <= const_data[`BXM_SLOT_PSID];
        logn_reg       <= const_data[`BXM_SLOT_LOGN];
        slot_limbs_reg <= const_data[`BXM_SLOT_L];
      end
      if (const_index == 6'd1) begin
        t_reg <= const_data[31:0];
      end
      for (k = 0; k <= LMAX; k = k + 1) begin
        if (const_index == k[5:0] + 6'd2) begin
          mod_reg[k] <= const_data[`BXM_MW-1:0];
        end
      end
      for (k = 0; k < LMAX; k = k + 1) begin
        if (const_index == IDX_LEVEL + {k[4:0], 1'b0}) begin
          limit_reg[k] <= const_data[15:0];
        end
        if (const_index == IDX_LEVEL + {k[4:0], 1'b1}) begin
          kpair_reg[k] <= k_high ? const_data[63:32] : const_data[31:0];
        end
      end
    end
  end

  generate
    for (g = 0; g <= LMAX; g = g + 1) begin : g_mod
      assign moduli[g*`BXM_MW+:`BXM_MW] = mod_reg[g];
    end
  endgenerate
  assign plain_modulus = t_reg;

  // ==========================================================================
  // Header capture
  // ==========================================================================
  reg  [BODIES-1:0] hv_reg;
  reg  [BODIES-1:0] bad_word_reg;
  reg  [       7:0] type_reg                                                  [0:BODIES-1];
  reg  [       7:0] psid_h_reg                                                [0:BODIES-1];
  reg  [       7:0] logn_h_reg                                                [0:BODIES-1];
  reg  [       7:0] limbs_h_reg                                               [0:BODIES-1];
  reg  [       7:0] level_h_reg                                               [0:BODIES-1];
  reg  [      31:0] galois_h_reg                                              [0:BODIES-1];
  reg  [      15:0] noise_h_reg                                               [0:BODIES-1];
  reg  [      31:0] crc_h_reg                                                 [0:BODIES-1];
  reg  [      25:0] len_h_reg                                                 [0:BODIES-1];
  reg  [       3:0] hdr_beat_reg;

  wire              mine = ing_valid && (ing_job == JOB_V) && active;
  wire              hdr_beat = mine && ing_hdr && (ing_body != `BXM_BODY_RES);
  wire [       3:0] beat_index = ing_first ? 4'd0 : hdr_beat_reg;

  // Header word k sits in beat k / WPB at lane k mod WPB
  wire [      63:0] hword                                                     [       0:7];
  wire [       7:0] hhit;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_hword
      localparam integer BEAT_I = g / WPB;
      assign hword[g] = ing_data[(g%WPB)*64+:64];
      assign hhit[g]  = hdr_beat && (beat_index == BEAT_I[3:0]);
    end
  endgenerate

  wire [7:0] word_bad;
  assign word_bad[0] = (hword[0][`BXM_HDR_MAGIC] != `BXM_MAGIC) ||
                       (hword[0][`BXM_HDR_W0_RSVD] != 8'd0);
  assign word_bad[1] = hword[1][`BXM_HDR_W1_RSVD] != 16'd0;
  assign word_bad[2] = hword[2][`BXM_HDR_W2_RSVD] != 48'd0;
  assign word_bad[3] = hword[3][`BXM_HDR_W3_RSVD] != 32'd0;
  assign word_bad[4] = hword[4][63:26] != 38'd0;
  assign word_bad[5] = hword[5] != 64'd0;
  assign word_bad[6] = hword[6] != 64'd0;
  assign word_bad[7] = hword[7] != 64'd0;

  always @(posedge clk) begin
    if (rst || start) begin
      hv_reg       <= {BODIES{1'b0}};
      bad_word_reg <= {BODIES{1'b0}};
      hdr_beat_reg <= 4'd0;
    end else if (hdr_beat) begin
      hdr_beat_reg <= beat_index + 4'd1;
      if (|(hhit & word_bad)) begin
        bad_word_reg[ing_body] <= 1'b1;
      end
      if (beat_index == HDR_LAST) begin
        hv_reg[ing_body] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (hhit[0]) begin
      type_reg[ing_body]   <= hword[0][`BXM_HDR_TYPE];
      psid_h_reg[ing_body] <= hword[0][`BXM_HDR_PSID];
      logn_h_reg[ing_body] <= hword[0][`BXM_HDR_LOGN];
    end
    if (hhit[1]) begin
      limbs_h_reg[ing_body]  <= hword[1][`BXM_HDR_LIMBS];
      level_h_reg[ing_body]  <= hword[1][`BXM_HDR_LEVEL];
      galois_h_reg[ing_body] <= hword[1][`BXM_HDR_GALOIS];
    end
    if (hhit[2]) begin
      noise_h_reg[ing_body] <= hword[2][`BXM_HDR_NOISE];
    end
    if (hhit[3]) begin
      crc_h_reg[ing_body] <= hword[3][`BXM_HDR_CRC];
    end
    if (hhit[4]) begin
      len_h_reg[ing_body] <= hword[4][25:0];
    end
  end

  // ==========================================================================
  // Header verdict
  // ==========================================================================
  localparam [1:0] A = `BXM_BODY_A;
  localparam [1:0] B = `BXM_BODY_B;
  localparam [1:0] KEY = `BXM_BODY_KEY;

  reg verdict_started_reg;
  reg [2:0] stage_reg;

  wire all_in = const_ready_reg && hv_reg[A] && (!(op_b_ct || op_b_pt) || hv_reg[B]) &&
                (!op_key || hv_reg[KEY]);
  wire verdict_go = active && all_in && !verdict_started_reg;

  // log2 N is 12 to 14, so its low two bits are the code
  wire [1:0] logn_code = logn_reg[1:0];
  wire [4:0] ct_shift = {3'd0, logn_code} + 5'd16;
  wire [4:0] galois_shift = {3'd0, logn_code} + 5'd13;

  // Per-object findings
  function basic_bad;
    input [1:0] body;
    input [7:0] expected_type;
    begin
      basic_bad = bad_word_reg[body] || (type_reg[body] != expected_type) ||
                  (psid_h_reg[body] != psid_reg) || (logn_h_reg[body] != logn_reg);
    end
  endfunction

  function limbs_ok;
    input [7:0] limbs;
    input [7:0] minimum;
    begin
      limbs_ok = (limbs >= minimum) && (limbs <= slot_limbs_reg) && (limbs <= LMAX_V);
    end
  endfunction

  wire [7:0] la = limbs_h_reg[A];
  wire [7:0] lb = limbs_h_reg[B];
  wire [7:0] lk = limbs_h_reg[KEY];
  wire a_ok = limbs_ok(la, op_drop ? 8'd2 : 8'd1);
  wire b_ok = limbs_ok(lb, 8'd1);
  wire k_ok = limbs_ok(lk, 8'd1);
  wire [25:0] a_len = {22'd0, la[3:0]} << ct_shift;
  wire [25:0] b_len = {22'd0, lb[3:0]} << ct_shift;
  wire [7:0] k_rows = {4'd0, lk[3:0]} * ({4'd0, lk[3:0]} + 8'd1);
  wire [25:0] k_len = {18'd0, k_rows} << ct_shift;
  wire [25:0] pt_len = 26'd1 << (ct_shift - 5'd1);

  // Limb and level comparisons are made only for limb counts in range
  wire a_param = basic_bad(
      A, OBJ_CT
  ) || (galois_h_reg[A] != 32'd0) ||
      (a_ok && ((level_h_reg[A] != slot_limbs_reg - la) || (len_h_reg[A] != a_len)));
  wire b_param = op_b_ct ? (basic_bad(
      B, OBJ_CT
  ) || (galois_h_reg[B] != 32'd0) ||
      (b_ok && ((level_h_reg[B] != slot_limbs_reg - lb) || (len_h_reg[B] != b_len))) ||
      (a_ok && b_ok && (lb != la))) : op_b_pt ? (basic_bad(
      B, OBJ_PT
  ) || (galois_h_reg[B] != 32'd0) || (level_h_reg[B] != 8'd0) || (len_h_reg[B] != pt_len)) : 1'b0;
  wire k_param = op_key && (basic_bad(
      KEY, op_rotate ? OBJ_GLK : OBJ_RLK
  ) || (!op_rotate && (galois_h_reg[KEY] != 32'd0)) ||
      (a_ok && ((lk != la) || (level_h_reg[KEY] != level_h_reg[A]))) ||
      (k_ok && (len_h_reg[KEY] != k_len)));
  wire limbs_bad = !a_ok || (op_b_ct && !b_ok) || (op_b_pt && (lb != 8'd1));
  wire galois_bad = op_rotate && (!galois_reg[0] || ((galois_reg >> galois_shift) != 32'd0) ||
                                  (galois_h_reg[KEY] != galois_reg));

  // Noise inputs, records indexed by limb count minus one
  wire [LW-1:0] a_index = a_ok ? la[LW-1:0] - 1'b1 : {LW{1'b0}};
  wire [LW-1:0] res_index = (a_ok && op_drop) ? a_index - 1'b1 : a_index;
  wire [15:0] est_a = noise_h_reg[A];
  wire [15:0] est_b = op_b_ct ? noise_h_reg[B] : 16'd0;

  reg param_bad_reg;
  reg limbs_bad_reg;
  reg galois_bad_reg;
  reg [15:0] est_max_reg;
  reg [15:0] k1_reg;
  reg [15:0] k2_reg;
  reg [15:0] limit_sel_reg;
  reg [17:0] sum_reg;
  reg [15:0] est_reg;

  always @(posedge clk) begin
    if (rst || start) begin
      verdict_started_reg <= 1'b0;
      stage_reg           <= 3'd0;
    end else begin
      stage_reg <= {stage_reg[1:0], verdict_go};
      if (verdict_go) begin
        verdict_started_reg <= 1'b1;
      end
    end
  end

  // Stage 1, findings and table reads
  always @(posedge clk) begin
    if (verdict_go) begin
      param_bad_reg  <= a_param || b_param || k_param;
      limbs_bad_reg  <= limbs_bad;
      galois_bad_reg <= galois_bad;
      est_max_reg    <= (est_a > est_b) ? est_a : est_b;
      k1_reg         <= kpair_reg[a_index][15:0];
      k2_reg         <= kpair_reg[a_index][31:16];
      limit_sel_reg  <= limit_reg[res_index];
    end
  end

  // Stage 2, add the signed step
  always @(posedge clk) begin
    if (stage_reg[0]) begin
      sum_reg <= {2'b00, est_max_reg} + {{2{k1_reg[15]}}, k1_reg};
    end
  end

  // Stage 3, floor at K2 and clamp
  reg [15:0] floored;
  always @(*) begin
    if (sum_reg[17]) begin
      floored = k2_reg;
    end else if (sum_reg[16]) begin
      floored = 16'hFFFF;
    end else if (sum_reg[15:0] < k2_reg) begin
      floored = k2_reg;
    end else begin
      floored = sum_reg[15:0];
    end
  end

  always @(posedge clk) begin
    if (stage_reg[1]) begin
      est_reg <= floored;
    end
  end

  // Stage 4, budget test and priority
  always @(posedge clk) begin
    if (rst || start || kill) begin
      hdr_pending <= 1'b0;
    end else if (stage_reg[2] && active) begin
      hdr_pending <= 1'b1;
      hdr_noise <= est_reg;
      hdr_status  <= param_bad_reg ? `BXM_ST_PARAM :
                     limbs_bad_reg ? `BXM_ST_LIMBS :
                     galois_bad_reg ? `BXM_ST_GALOIS :
                     (est_reg >= limit_sel_reg) ? `BXM_ST_NOISE : `BXM_ST_OK;
    end else if (hdr_grant) begin
      hdr_pending <= 1'b0;
    end
  end

  assign hdr_limbs = la[3:0];
  assign hdr_logn  = logn_code;
  assign hdr_level = level_h_reg[A];

  // ==========================================================================
  // Body bytes, CRC reports and the pass
  // ==========================================================================
  reg [25:0] bytes_reg[0:BODIES-1];
  reg [7:0] xfer_reg[0:BODIES-1];
  reg [31:0] acc_reg[0:BODIES-1];
  reg [BODIES-1:0] matched_reg;
  reg [31:0] res_acc_reg;
  reg open_reg;
  reg range_hit_reg;
  reg range_wait_reg;
  reg [BODIES-1:0] wait_mask_reg;
  reg failed_reg;
  reg passed_reg;

  // Body beats are counted after their range check, so a body never
  // completes ahead of the range verdict of its last beat.
  wire body_beat = beat_valid && (beat_job == JOB_V) && active && (beat_body != `BXM_BODY_RES);
  wire my_crc = crc_valid && (crc_job == JOB_V) && active;
  wire [BODIES-1:0] expected = {op_key, op_b_ct || op_b_pt, 1'b1};

  // A body with no bytes has no transfer to carry the seed, so its CRC is zero
  reg [31:0] body_crc;
  reg [BODIES-1:0] ended;
  reg [BODIES-1:0] complete;
  reg [BODIES-1:0] mismatch;
  always @(*) begin
    for (body_index = 0; body_index < BODIES; body_index = body_index + 1) begin
      body_crc = (len_h_reg[body_index] == 26'd0) ? 32'd0 : ~acc_reg[body_index];
      ended[body_index]    = expected[body_index] && hv_reg[body_index] && (bytes_reg[body_index] == len_h_reg[body_index]);
      complete[body_index] = open_reg && ended[body_index] && !matched_reg[body_index] && (xfer_reg[body_index] == 8'd0);
      mismatch[body_index] = complete[body_index] && (body_crc != crc_h_reg[body_index]);
    end
  end

  wire [BODIES-1:0] cleared = matched_reg | (complete & ~mismatch);
  wire [BODIES-1:0] range_mask = ended & ~cleared;

  always @(posedge clk) begin
    if (rst || start) begin
      for (b = 0; b < BODIES; b = b + 1) begin
        bytes_reg[b] <= 26'd0;
        xfer_reg[b]  <= 8'd0;
        acc_reg[b]   <= 32'd0;
      end
      matched_reg <= {BODIES{1'b0}};
      res_acc_reg <= 32'd0;
    end else begin
      for (b = 0; b < BODIES; b = b + 1) begin
        if (body_beat && (beat_body == b[1:0])) begin
          bytes_reg[b] <= bytes_reg[b] + BEAT_BYTES_V;
        end
        if (my_crc && (crc_body == b[1:0])) begin
          acc_reg[b] <= acc_reg[b] ^ crc_value;
        end
        xfer_reg[b] <= xfer_reg[b] + {7'd0, body_beat && beat_last && (beat_body == b[1:0])} -
                       {7'd0, my_crc && (crc_body == b[1:0])};
        if (complete[b] && !mismatch[b]) begin
          matched_reg[b] <= 1'b1;
        end
      end
      if (my_crc && (crc_body == `BXM_BODY_RES)) begin
        res_acc_reg <= res_acc_reg ^ crc_value;
      end
    end
  end

  assign res_crc = ~res_acc_reg;

  // Bodies open once an OK header verdict has been handed out
  always @(posedge clk) begin
    if (rst || start) begin
      open_reg      <= 1'b0;
      range_hit_reg <= 1'b0;
    end else begin
      if (hdr_grant && (hdr_status == `BXM_ST_OK)) begin
        open_reg <= 1'b1;
      end
      range_hit_reg <= body_beat && beat_fail;
    end
  end

  // A CRC mismatch counts as found on the last beat of its body. A range
  // error therefore waits for the CRC of every body that had ended by its
  // beat, and reports RANGE only if all of them match.
  wire deciding = active && !failed_reg && !passed_reg;
  wire crc_first = range_wait_reg ? |(mismatch & wait_mask_reg) : |mismatch;
  wire range_first = open_reg && (range_wait_reg ? ((wait_mask_reg & ~cleared) == {BODIES{1'b0}}) :
                                  (range_hit_reg && (range_mask == {BODIES{1'b0}})));

  always @(posedge clk) begin
    if (range_hit_reg && !range_wait_reg) begin
      wait_mask_reg <= range_mask;
    end
  end

  always @(posedge clk) begin
    if (rst || start || kill) begin
      failed_reg     <= 1'b0;
      passed_reg     <= 1'b0;
      range_wait_reg <= 1'b0;
      err_pending    <= 1'b0;
      pass_pending   <= 1'b0;
    end else begin
      if (deciding && crc_first) begin
        failed_reg  <= 1'b1;
        err_pending <= 1'b1;
        err_status  <= `BXM_ST_CRC;
      end else if (deciding && range_first) begin
        failed_reg  <= 1'b1;
        err_pending <= 1'b1;
        err_status  <= `BXM_ST_RANGE;
      end else if (deciding && range_hit_reg) begin
        range_wait_reg <= 1'b1;
      end else if (err_grant) begin
        err_pending <= 1'b0;
      end

      if (deciding && !crc_first && !range_hit_reg && !range_wait_reg &&
          (matched_reg == expected)) begin
        passed_reg   <= 1'b1;
        pass_pending <= 1'b1;
      end else if (pass_grant) begin
        pass_pending <= 1'b0;
      end
    end
  end

  // Activity and constants ready
  always @(posedge clk) begin
    if (rst) begin
      active          <= 1'b0;
      const_ready_reg <= 1'b0;
    end else if (start) begin
      active          <= 1'b1;
      const_ready_reg <= 1'b0;
    end else begin
      if (kill) begin
        active <= 1'b0;
      end
      if (const_done) begin
        const_ready_reg <= 1'b1;
      end
    end
  end

endmodule
