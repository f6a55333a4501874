// ============================================================================
// bxm_regs_load.v : parameter slot load and verify
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_regs_defs.vh"

module bxm_regs_load #(
    parameter AXI_DW   = 512,
    parameter LOGN_MAX = 14,
    parameter LMAX     = 8
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      start,
    input  wire [   `BXM_SLOT_W-1:0] start_slot,
    input  wire [   `BXM_ADDR_W-1:0] start_addr,
    input  wire                      abort,
    input  wire [   `BXM_NSLOTS-1:0] slot_busy,
    output reg  [   `BXM_NSLOTS-1:0] slot_block,
    output reg  [   `BXM_NSLOTS-1:0] slot_loaded,
    output wire                      busy,
    output reg  [               3:0] result,
    output reg                       sl_req_valid,
    input  wire                      sl_req_ready,
    output wire [   `BXM_ADDR_W-1:0] sl_req_addr,
    output wire [              23:0] sl_req_bytes,
    input  wire                      sl_rsp_valid,
    input  wire [        AXI_DW-1:0] sl_rsp_data,
    input  wire                      sl_rsp_last,
    input  wire                      sl_rsp_err,
    output reg                       ld_en,
    output reg                       ld_we,
    output reg  [`BXM_CP_ADDR_W-1:0] ld_addr,
    output reg  [        AXI_DW-1:0] ld_wdata,
    input  wire                      ld_rsp_valid,
    input  wire [   `BXM_WORD_W-1:0] ld_rsp_data
);

  localparam integer WPB = AXI_DW / `BXM_WORD_W;
  localparam integer HDR_BITS = `BXM_HDR_BYTES * 8;
  localparam integer HDR_BEATS = HDR_BITS / AXI_DW;
  localparam integer BODY_BEATS = `BXM_SLOT_WORDS / WPB;
  localparam integer BODY_BYTES = `BXM_SLOT_WORDS * 8;
  localparam integer BEAT_W = $clog2(HDR_BEATS + BODY_BEATS + 1);
  localparam integer END_BEAT = HDR_BEATS + BODY_BEATS;
  localparam integer LOAD_TOTAL = `BXM_HDR_BYTES + BODY_BYTES;
  localparam [BEAT_W-1:0] HDR_BEATS_V = HDR_BEATS[BEAT_W-1:0];
  localparam [BEAT_W-1:0] END_BEAT_V = END_BEAT[BEAT_W-1:0];
  localparam [23:0] LOAD_BYTES = LOAD_TOTAL[23:0];
  localparam integer MU_W = `BXM_MU_W;
  localparam [7:0] LOGN_MIN_V = `BXM_LOGN_MIN;
  localparam [7:0] LOGN_MAX_V = LOGN_MAX[7:0];
  localparam [7:0] LMAX_V = LMAX[7:0];
  localparam integer MUL_LAST_I = MU_W - 1;
  localparam [5:0] MUL_LAST = MUL_LAST_I[5:0];
  localparam [5:0] ITEM_END = 2 + 2 * `BXM_MI_COUNT;
  localparam [63:0] BODY_BYTES_V = {32'd0, BODY_BYTES[31:0]};

  // States
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_WAIT = 3'd1;
  localparam [2:0] S_REQ = 3'd2;
  localparam [2:0] S_RECV = 3'd3;
  localparam [2:0] S_HDR = 3'd4;
  localparam [2:0] S_VERIFY = 3'd5;
  localparam [2:0] S_DONE = 3'd6;

  // Verify steps
  localparam [2:0] V_READ = 3'd0;
  localparam [2:0] V_WAIT = 3'd1;
  localparam [2:0] V_CHECK = 3'd2;
  localparam [2:0] V_MUL = 3'd3;
  localparam [2:0] V_COMPARE = 3'd4;
  localparam [2:0] V_NEXT = 3'd5;

  reg  [            2:0] state_reg;
  reg  [            2:0] vstep_reg;
  reg  [`BXM_SLOT_W-1:0] slot_reg;
  reg  [`BXM_ADDR_W-1:0] addr_reg;

  // Received beat, registered once
  reg                    beat_valid_reg;
  reg                    beat_last_reg;
  reg  [     AXI_DW-1:0] beat_data_reg;
  reg  [     BEAT_W-1:0] beat_count_reg;

  reg  [   HDR_BITS-1:0] header_reg;
  reg  [           31:0] crc_reg;
  wire [           31:0] crc_next;
  reg                    bus_error_reg;
  reg                    field_error_reg;
  reg                    barrett_error_reg;

  // Slot fields held during verify
  reg  [            7:0] limbs_reg;
  reg  [            7:0] nb_reg;
  reg  [           15:0] root_mask_reg;
  reg  [            5:0] item_reg;
  reg  [           35:0] p_reg;
  reg  [       MU_W-1:0] mu_reg;
  reg  [           36:0] mul_acc_reg;
  reg  [       MU_W-1:0] mul_low_reg;
  reg  [            5:0] mul_count_reg;

  // Body word address of the beat
  localparam integer SEL_W = (WPB <= 2) ? 1 : $clog2(WPB);
  // The top bit only counts the end of the body and never addresses a word
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BEAT_W-1:0] body_beat = beat_count_reg - HDR_BEATS_V;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`BXM_SLOT_AW-1:0] body_word = {body_beat[`BXM_SLOT_AW-SEL_W-1:0], {SEL_W{1'b0}}};

  wire in_body = (beat_count_reg >= HDR_BEATS_V) && (beat_count_reg < END_BEAT_V);
  wire take_beat = beat_valid_reg && (state_reg == S_RECV);

  bxm_crc32c_step #(
      .DW(AXI_DW)
  ) u_crc (
      .crc_in (crc_reg),
      .data   (beat_data_reg),
      .crc_out(crc_next)
  );

  // Header fields
  wire [63:0] hdr_w0 = header_reg[0+:64];
  wire [63:0] hdr_w1 = header_reg[64+:64];
  wire [63:0] hdr_w2 = header_reg[128+:64];
  wire [63:0] hdr_w3 = header_reg[192+:64];
  wire [63:0] hdr_w4 = header_reg[256+:64];
  wire [191:0] hdr_tail = header_reg[320+:192];

  wire header_bad = (hdr_w0[`BXM_HDR_MAGIC] != `BXM_MAGIC) ||
                    (hdr_w0[`BXM_HDR_TYPE] != `BXM_OBJ_PARAM) ||
                    (hdr_w0[`BXM_HDR_W0_RSVD] != 8'd0) ||
                    (hdr_w1[`BXM_HDR_W1_RSVD] != 16'd0) ||
                    (hdr_w1[`BXM_HDR_GALOIS] != 32'd0) ||
                    (hdr_w1[`BXM_HDR_LEVEL] != 8'd0) ||
                    (hdr_w2 != 64'd0) ||
                    (hdr_w3[`BXM_HDR_W3_RSVD] != 32'd0) ||
                    (hdr_w4 != BODY_BYTES_V) ||
                    (hdr_tail != 192'd0);
  wire crc_bad = ~crc_reg != hdr_w3[`BXM_HDR_CRC];

  // Verify word address
  // Items 0 and 1 are the info word and t, item 2 + 2 mi + h is word h of
  // modulus record mi.
  wire [4:0] item_mi = item_reg[5:1] - 5'd1;
  wire [`BXM_SLOT_AW-1:0] item_word = (item_reg < 6'd2) ? {6'd0, item_reg} :
      {2'b00, item_mi, 1'b1, 3'b000, item_reg[0]};
  wire item_is_p = (item_reg >= 6'd2) && !item_reg[0];
  wire item_used = ({3'd0, item_mi} < limbs_reg) || (item_mi == `BXM_MI_P) ||
                   ((item_mi >= `BXM_MI_B0) && ({3'd0, item_mi} < nb_reg + 8'd9)) ||
                   (item_mi == `BXM_MI_MSK);

  // Info word checks
  wire [63:0] word = ld_rsp_data;
  wire [7:0] info_psid = word[`BXM_SLOT_PSID];
  wire [7:0] info_logn = word[`BXM_SLOT_LOGN];
  wire [7:0] info_limbs = word[`BXM_SLOT_L];
  wire [7:0] info_nb = word[`BXM_SLOT_NB];
  wire [7:0] info_mtilde = word[`BXM_SLOT_LOG_MTILDE];
  wire info_bad = (info_psid != hdr_w0[`BXM_HDR_PSID]) ||
                  (info_logn < LOGN_MIN_V) || (info_logn > LOGN_MAX_V) ||
                  (info_logn != hdr_w0[`BXM_HDR_LOGN]) ||
                  (info_limbs == 8'd0) || (info_limbs > LMAX_V) ||
                  (info_limbs != hdr_w1[`BXM_HDR_LIMBS]) ||
                  (info_nb == 8'd0) || (info_nb > info_limbs + 8'd2) || (info_nb > `BXM_NB_MAX) ||
                  (info_mtilde < `BXM_LOG_MTILDE_MIN) || (info_mtilde > `BXM_LOG_MTILDE_MAX);
  wire t_bad = (word[63:32] != 32'd0) || (word[31:1] == 31'd0);

  // Modulus in (2^35, 2^36) and 1 mod 2N, bits 63:36 checked on arrival
  wire [15:0] root_mask = (16'd2 << info_logn[3:0]) - 16'd1;
  wire p_bad = !p_reg[35] || ((p_reg[15:0] & root_mask_reg) != 16'd1);

  // Barrett, (mu + 1) p formed one bit of mu per cycle
  wire [37:0] mul_sum = {1'b0, mul_acc_reg} + (mu_reg[0] ? {2'b00, p_reg} : 38'd0);
  wire mul_bad = (mul_acc_reg[36:35] != 2'b01) || (mul_acc_reg[34:0] != 35'd0) ||
                 (mul_low_reg[MU_W-1:36] != 5'd0) || (mul_low_reg[35:0] == 36'd0) ||
                 (mul_low_reg[35:0] > p_reg);

  // Control
  always @(posedge clk) begin
    if (rst) begin
      state_reg         <= S_IDLE;
      vstep_reg         <= V_READ;
      slot_block        <= {`BXM_NSLOTS{1'b0}};
      slot_loaded       <= {`BXM_NSLOTS{1'b0}};
      result            <= `BXM_LOAD_OK;
      sl_req_valid      <= 1'b0;
      beat_valid_reg    <= 1'b0;
      beat_last_reg     <= 1'b0;
      beat_count_reg    <= {BEAT_W{1'b0}};
      crc_reg           <= 32'hFFFF_FFFF;
      bus_error_reg     <= 1'b0;
      field_error_reg   <= 1'b0;
      barrett_error_reg <= 1'b0;
      item_reg          <= 6'd0;
      mul_count_reg     <= 6'd0;
      ld_en             <= 1'b0;
      ld_we             <= 1'b0;
    end else begin
      beat_valid_reg <= sl_rsp_valid;
      beat_last_reg  <= sl_rsp_last;
      ld_en          <= 1'b0;
      ld_we          <= 1'b0;

      case (state_reg)
        S_IDLE: begin
          if (start && !abort) begin
            state_reg  <= S_WAIT;
            slot_block <= {{(`BXM_NSLOTS - 1) {1'b0}}, 1'b1} << start_slot;
          end
        end

        S_WAIT: begin
          if (abort) begin
            state_reg  <= S_IDLE;
            slot_block <= {`BXM_NSLOTS{1'b0}};
          end else if (!slot_busy[slot_reg]) begin
            state_reg             <= S_REQ;
            sl_req_valid          <= 1'b1;
            slot_loaded[slot_reg] <= 1'b0;
          end
          beat_count_reg    <= {BEAT_W{1'b0}};
          crc_reg           <= 32'hFFFF_FFFF;
          bus_error_reg     <= 1'b0;
          field_error_reg   <= 1'b0;
          barrett_error_reg <= 1'b0;
        end

        S_REQ: begin
          if (sl_req_ready) begin
            sl_req_valid <= 1'b0;
            state_reg    <= S_RECV;
          end
        end

        S_RECV: begin
          if (take_beat) begin
            beat_count_reg <= beat_count_reg + 1'b1;
            if (in_body) begin
              crc_reg <= crc_next;
              ld_en   <= 1'b1;
              ld_we   <= 1'b1;
            end
            if (beat_last_reg) begin
              state_reg <= S_HDR;
            end
          end
          if (sl_rsp_valid && sl_rsp_err) begin
            bus_error_reg <= 1'b1;
          end
        end

        S_HDR: begin
          if (bus_error_reg) begin
            state_reg <= S_DONE;
            result    <= `BXM_LOAD_BUS;
          end else if (header_bad || (beat_count_reg != END_BEAT_V)) begin
            state_reg <= S_DONE;
            result    <= `BXM_LOAD_HEADER;
          end else if (crc_bad) begin
            state_reg <= S_DONE;
            result    <= `BXM_LOAD_CRC;
          end else begin
            state_reg <= S_VERIFY;
            vstep_reg <= V_READ;
            item_reg  <= 6'd0;
          end
        end

        S_VERIFY: begin
          case (vstep_reg)
            V_READ: begin
              if (item_reg >= 6'd2 && !item_used) begin
                item_reg  <= item_reg + 6'd2;
                vstep_reg <= V_NEXT;
              end else begin
                ld_en     <= 1'b1;
                vstep_reg <= V_WAIT;
              end
            end

            V_WAIT: begin
              if (ld_rsp_valid) begin
                vstep_reg <= V_CHECK;
                if (item_reg == 6'd0) begin
                  if (info_bad) begin
                    field_error_reg <= 1'b1;
                  end
                end else if (item_reg == 6'd1) begin
                  if (t_bad) begin
                    field_error_reg <= 1'b1;
                  end
                end else if (item_is_p) begin
                  if (word[63:36] != 28'd0) begin
                    field_error_reg <= 1'b1;
                  end
                end else if (word[63:MU_W] != {(64 - MU_W) {1'b0}}) begin
                  barrett_error_reg <= 1'b1;
                end
              end
            end

            V_CHECK: begin
              item_reg <= item_reg + 6'd1;
              if (item_is_p) begin
                vstep_reg <= V_READ;
                if (p_bad) begin
                  field_error_reg <= 1'b1;
                end
              end else if (item_reg >= 6'd2) begin
                vstep_reg     <= V_MUL;
                mul_count_reg <= 6'd0;
              end else begin
                vstep_reg <= V_NEXT;
              end
            end

            V_MUL: begin
              mul_count_reg <= mul_count_reg + 6'd1;
              if (mul_count_reg == MUL_LAST) begin
                vstep_reg <= V_COMPARE;
              end
            end

            V_COMPARE: begin
              vstep_reg <= V_NEXT;
              if (mul_bad) begin
                barrett_error_reg <= 1'b1;
              end
            end

            default: begin
              if (item_reg >= ITEM_END) begin
                state_reg <= S_DONE;
                result    <= field_error_reg ? `BXM_LOAD_FIELD :
                             barrett_error_reg ? `BXM_LOAD_BARRETT : `BXM_LOAD_OK;
              end else begin
                vstep_reg <= V_READ;
              end
            end
          endcase
        end

        default: begin
          state_reg  <= S_IDLE;
          slot_block <= {`BXM_NSLOTS{1'b0}};
          if (result == `BXM_LOAD_OK) begin
            slot_loaded[slot_reg] <= 1'b1;
          end
        end
      endcase
    end
  end

  // Data path registers
  always @(posedge clk) begin
    beat_data_reg <= sl_rsp_data;

    if (state_reg == S_IDLE) begin
      slot_reg <= start_slot;
      addr_reg <= start_addr;
    end

    if (take_beat && (beat_count_reg < HDR_BEATS_V)) begin
      header_reg[beat_count_reg*AXI_DW+:AXI_DW] <= beat_data_reg;
    end

    ld_addr  <= {slot_reg, item_word};
    ld_wdata <= beat_data_reg;
    if (state_reg == S_RECV) begin
      ld_addr <= {slot_reg, body_word};
    end

    if (state_reg == S_VERIFY && vstep_reg == V_WAIT && ld_rsp_valid) begin
      if (item_reg == 6'd0) begin
        limbs_reg     <= info_limbs;
        nb_reg        <= info_nb;
        root_mask_reg <= root_mask;
      end else if (item_is_p) begin
        p_reg <= word[35:0];
      end else begin
        mu_reg <= word[MU_W-1:0];
      end
    end

    if (state_reg == S_VERIFY && vstep_reg == V_CHECK) begin
      mul_acc_reg <= {1'b0, p_reg};
    end else if (state_reg == S_VERIFY && vstep_reg == V_MUL) begin
      mul_acc_reg <= mul_sum[37:1];
      mul_low_reg <= {mul_sum[0], mul_low_reg[MU_W-1:1]};
      mu_reg      <= mu_reg >> 1;
    end
  end

  assign busy         = (state_reg != S_IDLE);
  assign sl_req_addr  = addr_reg;
  assign sl_req_bytes = LOAD_BYTES;

endmodule
