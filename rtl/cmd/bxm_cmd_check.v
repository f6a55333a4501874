// ============================================================================
// bxm_cmd_check.v : command verdict at fetch, slot and field rules
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_regs_defs.vh"
`include "bxm_cmd_defs.vh"

module bxm_cmd_check (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      stop,
    // Decoded command, held until released
    input  wire                      in_valid,
    output wire                      in_release,
    input  wire [     `BXM_OP_W-1:0] in_op,
    input  wire [   `BXM_SLOT_W-1:0] in_slot,
    input  wire [              31:0] in_galois,
    input  wire [   `BXM_ADDR_W-1:0] in_addr_key,
    input  wire [   `BXM_ADDR_W-1:0] in_addr_res,
    input  wire                      in_uses_key,
    input  wire                      in_malformed,
    input  wire                      in_err,
    // Slot state
    input  wire [   `BXM_NSLOTS-1:0] slot_block,
    input  wire [   `BXM_NSLOTS-1:0] slot_loaded,
    output wire                      hold_valid,
    output wire [   `BXM_SLOT_W-1:0] hold_slot,
    // Constant port, slot info word
    output wire                      c_req_valid,
    input  wire                      c_req_ready,
    output wire [`BXM_CP_ADDR_W-1:0] c_req_addr,
    input  wire                      c_rsp_valid,
    input  wire [              63:0] c_rsp_data,
    // Rejected command
    output wire                      reject_valid,
    input  wire                      reject_ready,
    output reg  [ `BXM_STATUS_W-1:0] reject_status,
    // Accepted command and its slot
    output wire                      pass_valid,
    input  wire                      pass_ready,
    output reg  [               7:0] pass_psid,
    output reg  [               4:0] pass_logn,
    output reg  [               7:0] pass_limbs,
    output reg  [               3:0] pass_nb,
    output wire                      idle
);

  localparam [2:0] ST_IDLE = 3'd0, ST_SLOT = 3'd1, ST_CREQ = 3'd2, ST_CRSP = 3'd3,
      ST_EVAL = 3'd4, ST_REJECT = 3'd5, ST_PASS = 3'd6;
  localparam AW = `BXM_ADDR_W;
  localparam LINE_W = AW - 6;
  localparam SPAN_W = 20;

  reg  [       2:0] state_reg;
  reg  [LINE_W-1:0] gap_reg;
  reg               res_below_reg;

  wire              blocked = slot_block[in_slot];
  wire              loaded = slot_loaded[in_slot];
  // The slot load keeps LOGN below 32 and NB below 16, and the low bits of
  // g only matter for its parity
  wire [      38:0] unused_info = {c_rsp_data[63:28], c_rsp_data[15:13]};
  wire [      23:0] unused_fields = {in_galois[12:1], in_addr_key[5:0], in_addr_res[5:0]};

  // ==========================================================================
  // Result against key at one limb, in 64-byte lines
  // ==========================================================================
  // Ranges only grow with l, so an overlap at l = 1 and the slot's N is an
  // overlap for every header that can pass. The distance is registered while
  // the slot word is read.
  wire [LINE_W-1:0] key_line = in_addr_key[AW-1:6];
  wire [LINE_W-1:0] res_line = in_addr_res[AW-1:6];
  wire [  LINE_W:0] res_minus_key = {1'b0, res_line} - {1'b0, key_line};
  wire [LINE_W-1:0] key_minus_res = key_line - res_line;

  always @(posedge clk) begin
    res_below_reg <= res_minus_key[LINE_W];
    gap_reg       <= res_minus_key[LINE_W] ? key_minus_res : res_minus_key[LINE_W-1:0];
  end

  // Key body of N/2 lines above the result, result body of N/4 lines below
  wire [4:0] logn = pass_logn;
  wire [4:0] span_shift = logn - (res_below_reg ? 5'd2 : 5'd1);
  wire [SPAN_W-1:0] span = {{(SPAN_W - 1) {1'b0}}, 1'b1} << span_shift;
  wire              key_over = in_uses_key && (gap_reg[LINE_W-1:SPAN_W] == {(LINE_W - SPAN_W) {1'b0}}) &&
      (gap_reg[SPAN_W-1:0] <= span);

  // ==========================================================================
  // Galois element and limb rules of the slot
  // ==========================================================================
  reg galois_wide;

  always @(*) begin
    case (logn)
      5'd12:   galois_wide = (in_galois[31:13] != 19'd0);
      5'd13:   galois_wide = (in_galois[31:14] != 18'd0);
      default: galois_wide = (in_galois[31:15] != 17'd0);
    endcase
  end

  wire galois_bad = (in_op == `BXM_OP_ROTATE) && (!in_galois[0] || galois_wide);
  wire drop_short = (in_op == `BXM_OP_MODDROP) && (pass_limbs < 8'd2);

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // A software reset drops a command that has no verdict yet or was
  // accepted, but a rejected one still gets its completion
  wire drop = stop && ((state_reg == ST_IDLE) || (state_reg == ST_SLOT) || (state_reg == ST_PASS));
  wire rule_reject = key_over || drop_short || galois_bad;
  reg [2:0] state_next;

  always @(*) begin
    state_next = state_reg;
    if (drop) begin
      state_next = ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE:   if (in_valid) state_next = in_err ? ST_REJECT : ST_SLOT;
        ST_SLOT:   if (!blocked) state_next = (!loaded || in_malformed) ? ST_REJECT : ST_CREQ;
        ST_CREQ:   if (c_req_ready) state_next = ST_CRSP;
        ST_CRSP:   if (c_rsp_valid) state_next = ST_EVAL;
        ST_EVAL:   state_next = rule_reject ? ST_REJECT : ST_PASS;
        ST_REJECT: if (reject_ready) state_next = ST_IDLE;
        default:   if (pass_ready) state_next = ST_IDLE;
      endcase
    end
  end

  // The verdict flags are registered copies of the next state. The pass
  // flag leaves stop out, because stop drops the command in ST_PASS and
  // bxm_cmd_dispatch ignores an offer while stop is high.
  reg reject_valid_reg;
  reg pass_valid_reg;
  reg idle_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg        <= ST_IDLE;
      reject_valid_reg <= 1'b0;
      pass_valid_reg   <= 1'b0;
      idle_reg         <= 1'b1;
    end else begin
      state_reg        <= state_next;
      reject_valid_reg <= (state_next == ST_REJECT);
      pass_valid_reg   <= (state_next == ST_PASS);
      idle_reg         <= (state_next == ST_IDLE);
    end
  end

  // SLOT outranks every rule, MALFORMED needs no slot word. The rules take
  // the lowest code first: MALFORMED, LIMBS, GALOIS.
  always @(posedge clk) begin
    if (!drop) begin
      case (state_reg)
        ST_IDLE: begin
          if (in_valid) begin
            reject_status <= `BXM_ST_BUS;
          end
        end

        ST_SLOT: begin
          if (!blocked && !loaded) begin
            reject_status <= `BXM_ST_SLOT;
          end else if (!blocked && in_malformed) begin
            reject_status <= `BXM_ST_MALFORMED;
          end
        end

        ST_CRSP: begin
          if (c_rsp_valid) begin
            pass_psid  <= c_rsp_data[`BXM_SLOT_PSID];
            pass_logn  <= c_rsp_data[12:8];
            pass_limbs <= c_rsp_data[`BXM_SLOT_L];
            pass_nb    <= c_rsp_data[27:24];
          end
        end

        ST_EVAL: begin
          if (key_over) begin
            reject_status <= `BXM_ST_MALFORMED;
          end else if (drop_short) begin
            reject_status <= `BXM_ST_LIMBS;
          end else if (galois_bad) begin
            reject_status <= `BXM_ST_GALOIS;
          end
        end

        default: ;
      endcase
    end
  end

  assign reject_valid = reject_valid_reg;
  assign pass_valid = pass_valid_reg;
  assign in_release   = (reject_valid && reject_ready) || (pass_valid && pass_ready) ||
      (drop && in_valid);
  assign c_req_valid = (state_reg == ST_CREQ);
  assign c_req_addr = {in_slot, `BXM_SLOT_W_INFO};
  // A command that passed the slot test is a user of its slot from then on
  assign hold_valid   = (state_reg == ST_CREQ) || (state_reg == ST_CRSP) ||
      (state_reg == ST_EVAL) || (state_reg == ST_PASS);
  assign hold_slot = in_slot;
  // Idle leaves out a command waiting at the input, which the decode
  // register's own valid shows
  assign idle = idle_reg;

endmodule
