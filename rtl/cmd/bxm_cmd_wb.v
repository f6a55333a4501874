// ============================================================================
// bxm_cmd_wb.v : result write-back and completion of one job
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_cmd_defs.vh"

module bxm_cmd_wb #(
    parameter JOB = 0
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        start_full,
    input  wire                        start_cpl,
    input  wire                        cancel,
    // Job record
    input  wire [     `BXM_ADDR_W-1:0] res_addr,
    input  wire [     `BXM_ADDR_W-1:0] cq_addr,
    input  wire [      `BXM_TAG_W-1:0] tag,
    input  wire                        phase,
    input  wire [   `BXM_STATUS_W-1:0] status,
    input  wire [                 7:0] psid,
    input  wire [`BXM_LOGN_CODE_W-1:0] logn,
    input  wire [                 3:0] limbs,
    input  wire [                 7:0] level,
    input  wire [    `BXM_NOISE_W-1:0] noise,
    input  wire [                31:0] crc,
    input  wire [                31:0] t_detect,
    input  wire [                31:0] t_now,
    input  wire [       `BXM_LP_W-1:0] lp_base,
    input  wire [  `BXM_CMD_LLP_W-1:0] res_c0,
    input  wire [  `BXM_CMD_LLP_W-1:0] res_c1,
    input  wire                        res_step2,
    // DMA-out queue
    output wire                        push_valid,
    input  wire                        push_ready,
    output reg  [     `BXM_DOUT_W-1:0] push_uop,
    output reg  [                 1:0] push_cls,
    input  wire                        done_valid,
    input  wire [                 1:0] done_cls,
    // Images for the inline data port
    output wire [               511:0] hdr_image,
    output wire [               127:0] cpl_image,
    // Progress
    output wire                        released,
    output wire                        finished
);

  localparam [3:0] ST_IDLE = 4'd0, ST_ZHDR = 4'd1, ST_ZWAIT = 4'd2, ST_BODY = 4'd3,
      ST_BWAIT = 4'd4, ST_HDR = 4'd5, ST_HWAIT = 4'd6, ST_CPL = 4'd7, ST_CWAIT = 4'd8;
  localparam [0:0] JOB_V = JOB;

  reg  [            3:0] state_reg;
  reg  [            4:0] issued_reg;
  reg  [            4:0] answered_reg;
  reg  [           23:0] after_reg;
  reg  [`BXM_ADDR_W-1:0] addr_reg;
  reg  [           31:0] t_done_reg;
  reg                    released_reg;
  reg                    finished_reg;

  wire [            4:0] lp_total = {limbs, 1'b0};
  wire [            4:0] shift = {3'd0, logn} + 5'd15;
  wire [           23:0] lp_bytes = 24'd1 << shift;
  wire [           23:0] body_len = {20'd0, limbs} << (shift + 5'd1);
  // Limb k of c0 and of c1 sit at their own first LPs, c1 possibly every other LP
  wire                   in_c1 = (issued_reg >= {1'b0, limbs});
  wire [            4:0] limb_now = in_c1 ? issued_reg - {1'b0, limbs} : issued_reg;
  wire [            5:0] limb_off = res_step2 && in_c1 ? {limb_now, 1'b0} : {1'b0, limb_now};
  wire [  `BXM_LP_W-1:0] lp_now = lp_base + {2'd0, in_c1 ? res_c1 : res_c0} + {3'd0, limb_off};
  wire                   push = push_valid && push_ready;
  wire                   body_answer = done_valid && (done_cls == `BXM_WCLS_BODY);

  // ==========================================================================
  // DMA-out micro-ops
  // ==========================================================================
  always @(*) begin
    push_uop                 = {`BXM_DOUT_W{1'b0}};
    push_uop[`BXM_DOUT_JOB]  = JOB_V;
    push_uop[`BXM_DOUT_LOGN] = logn;
    push_cls                 = `BXM_WCLS_BODY;
    case (state_reg)
      ST_BODY: begin
        push_uop[`BXM_DOUT_KIND]  = `BXM_DOUT_BODYLP;
        push_uop[`BXM_DOUT_LP]    = lp_now;
        push_uop[`BXM_DOUT_ADDR]  = addr_reg;
        push_uop[`BXM_DOUT_BYTES] = lp_bytes;
        push_uop[`BXM_DOUT_AFTER] = {8'd0, after_reg};
        push_uop[`BXM_DOUT_FIRST] = (issued_reg == 5'd0);
      end
      ST_CPL: begin
        push_uop[`BXM_DOUT_KIND]  = `BXM_DOUT_CPL;
        push_uop[`BXM_DOUT_ADDR]  = cq_addr;
        push_uop[`BXM_DOUT_BYTES] = `BXM_CPL_BYTES;
        push_cls                  = `BXM_WCLS_CPL;
      end
      default: begin
        push_uop[`BXM_DOUT_KIND]  = `BXM_DOUT_HEADER;
        push_uop[`BXM_DOUT_ADDR]  = res_addr;
        push_uop[`BXM_DOUT_BYTES] = `BXM_HDR_BYTES;
        push_cls                  = (state_reg == ST_HDR) ? `BXM_WCLS_HDR : `BXM_WCLS_ZHDR;
      end
    endcase
  end

  assign push_valid = (state_reg == ST_ZHDR) || (state_reg == ST_BODY) ||
      (state_reg == ST_HDR) || (state_reg == ST_CPL);

  // ==========================================================================
  // Sequence
  // ==========================================================================
  always @(posedge clk) begin
    if (rst || cancel) begin
      state_reg    <= ST_IDLE;
      released_reg <= 1'b0;
      finished_reg <= 1'b0;
    end else begin
      finished_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start_full) begin
            released_reg <= 1'b0;
            state_reg    <= ST_ZHDR;
          end else if (start_cpl) begin
            released_reg <= 1'b0;
            t_done_reg   <= t_now;
            state_reg    <= ST_CPL;
          end
        end

        ST_ZHDR: begin
          if (push) begin
            state_reg <= ST_ZWAIT;
          end
        end

        ST_ZWAIT: begin
          issued_reg   <= 5'd0;
          answered_reg <= 5'd0;
          addr_reg     <= res_addr + `BXM_HDR_BYTES;
          after_reg    <= body_len - lp_bytes;
          if (done_valid && (done_cls == `BXM_WCLS_ZHDR)) begin
            state_reg <= ST_BODY;
          end
        end

        ST_BODY, ST_BWAIT: begin
          if (push) begin
            issued_reg <= issued_reg + 5'd1;
            addr_reg   <= addr_reg + {{(`BXM_ADDR_W - 24) {1'b0}}, lp_bytes};
            after_reg  <= after_reg - lp_bytes;
            if (issued_reg + 5'd1 == lp_total) begin
              state_reg <= ST_BWAIT;
            end
          end
          if (body_answer) begin
            answered_reg <= answered_reg + 5'd1;
          end
          if ((state_reg == ST_BWAIT) && (answered_reg == lp_total)) begin
            state_reg <= ST_HDR;
          end
        end

        ST_HDR: begin
          if (push) begin
            state_reg <= ST_HWAIT;
          end
        end

        ST_HWAIT: begin
          if (done_valid && (done_cls == `BXM_WCLS_HDR)) begin
            released_reg <= 1'b1;
            t_done_reg   <= t_now;
            state_reg    <= ST_CPL;
          end
        end

        ST_CPL: begin
          if (push) begin
            state_reg <= ST_CWAIT;
          end
        end

        ST_CWAIT: begin
          if (done_valid && (done_cls == `BXM_WCLS_CPL)) begin
            finished_reg <= 1'b1;
            state_reg    <= ST_IDLE;
          end
        end

        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Header and completion images
  // ==========================================================================
  wire [7:0] logn_value = {6'd0, logn} + 8'd12;
  wire       with_noise = (status == `BXM_ST_OK) || (status == `BXM_ST_NOISE);

  assign hdr_image = {
    192'd0,
    {40'd0, body_len},
    {32'd0, crc},
    {48'd0, noise},
    {32'd0, 16'd0, level, 4'd0, limbs},
    {8'd0, logn_value, psid, `BXM_OBJ_CT, `BXM_MAGIC}
  };

  assign cpl_image = {
    t_done_reg, t_detect, 16'd0, with_noise ? noise : 16'd0, 7'd0, phase, status, tag
  };

  assign released = released_reg;
  assign finished = finished_reg;

endmodule
