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
    input  wire [       `BXM_LP_W-1:0] lp_base,
    input  wire [  `BXM_CMD_LLP_W-1:0] res_c0,
    input  wire [  `BXM_CMD_LLP_W-1:0] res_c1,
    input  wire                        res_step2,
    // Body writes
    output wire                        body_push_valid,
    input  wire                        body_push_ready,
    output wire [     `BXM_DOUT_W-1:0] body_push_uop,
    input  wire                        body_done,
    // Header and completion writes
    output wire                        ctl_push_valid,
    input  wire                        ctl_push_ready,
    output wire [     `BXM_DOUT_W-1:0] ctl_push_uop,
    output reg  [                 1:0] ctl_push_cls,
    input  wire                        ctl_done_valid,
    input  wire [                 1:0] ctl_done_cls,
    // Images for the inline data port
    output wire [               511:0] hdr_image,
    output wire [                95:0] cpl_image,
    // Progress
    output wire                        released,
    output wire                        finished
);

  localparam [3:0] ST_IDLE = 4'd0, ST_ZHDR = 4'd1, ST_ZWAIT = 4'd2, ST_BODY = 4'd3,
      ST_BWAIT = 4'd4, ST_HDR = 4'd5, ST_HWAIT = 4'd6, ST_HSETTLE = 4'd7, ST_CPL = 4'd8,
      ST_CWAIT = 4'd9;
  localparam [0:0] JOB_V = JOB;

  // bxm_dma reports a write error up to two cycles after the response
  localparam [1:0] SETTLE_CYCLES = 2'd2;

  reg  [            3:0] state_reg;
  reg  [            4:0] issued_reg;
  reg  [            4:0] answered_reg;
  reg  [           23:0] after_reg;
  reg  [`BXM_ADDR_W-1:0] addr_reg;
  reg  [            1:0] settle_reg;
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
  wire                   body_push = body_push_valid && body_push_ready;
  wire                   ctl_push = ctl_push_valid && ctl_push_ready;

  // ==========================================================================
  // Body micro-ops
  // ==========================================================================
  reg  [`BXM_DOUT_W-1:0] body_uop;

  always @(*) begin
    body_uop                  = {`BXM_DOUT_W{1'b0}};
    body_uop[`BXM_DOUT_JOB]   = JOB_V;
    body_uop[`BXM_DOUT_KIND]  = `BXM_DOUT_BODYLP;
    body_uop[`BXM_DOUT_LP]    = lp_now;
    body_uop[`BXM_DOUT_LOGN]  = logn;
    body_uop[`BXM_DOUT_ADDR]  = addr_reg;
    body_uop[`BXM_DOUT_BYTES] = lp_bytes;
    body_uop[`BXM_DOUT_AFTER] = {8'd0, after_reg};
    body_uop[`BXM_DOUT_FIRST] = (issued_reg == 5'd0);
  end

  assign body_push_uop   = body_uop;
  assign body_push_valid = (state_reg == ST_BODY);

  // ==========================================================================
  // Header and completion micro-ops
  // ==========================================================================
  reg [`BXM_DOUT_W-1:0] ctl_uop;

  always @(*) begin
    ctl_uop                 = {`BXM_DOUT_W{1'b0}};
    ctl_uop[`BXM_DOUT_JOB]  = JOB_V;
    ctl_uop[`BXM_DOUT_LOGN] = logn;
    if (state_reg == ST_CPL) begin
      ctl_uop[`BXM_DOUT_KIND]  = `BXM_DOUT_CPL;
      ctl_uop[`BXM_DOUT_ADDR]  = cq_addr;
      ctl_uop[`BXM_DOUT_BYTES] = `BXM_CPL_BYTES;
      ctl_push_cls             = `BXM_WCLS_CPL;
    end else begin
      ctl_uop[`BXM_DOUT_KIND]  = `BXM_DOUT_HEADER;
      ctl_uop[`BXM_DOUT_ADDR]  = res_addr;
      ctl_uop[`BXM_DOUT_BYTES] = `BXM_HDR_BYTES;
      ctl_push_cls             = (state_reg == ST_HDR) ? `BXM_WCLS_HDR : `BXM_WCLS_ZHDR;
    end
  end

  assign ctl_push_uop   = ctl_uop;
  assign ctl_push_valid = (state_reg == ST_ZHDR) || (state_reg == ST_HDR) || (state_reg == ST_CPL);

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
            state_reg    <= ST_CPL;
          end
        end

        ST_ZHDR: begin
          if (ctl_push) begin
            state_reg <= ST_ZWAIT;
          end
        end

        ST_ZWAIT: begin
          issued_reg   <= 5'd0;
          answered_reg <= 5'd0;
          addr_reg     <= res_addr + `BXM_HDR_BYTES;
          after_reg    <= body_len - lp_bytes;
          if (ctl_done_valid && (ctl_done_cls == `BXM_WCLS_ZHDR)) begin
            state_reg <= ST_BODY;
          end
        end

        ST_BODY, ST_BWAIT: begin
          if (body_push) begin
            issued_reg <= issued_reg + 5'd1;
            addr_reg   <= addr_reg + {{(`BXM_ADDR_W - 24) {1'b0}}, lp_bytes};
            after_reg  <= after_reg - lp_bytes;
            if (issued_reg + 5'd1 == lp_total) begin
              state_reg <= ST_BWAIT;
            end
          end
          if (body_done) begin
            answered_reg <= answered_reg + 5'd1;
          end
          if ((state_reg == ST_BWAIT) && (answered_reg == lp_total)) begin
            state_reg <= ST_HDR;
          end
        end

        ST_HDR: begin
          if (ctl_push) begin
            state_reg <= ST_HWAIT;
          end
        end

        ST_HWAIT: begin
          settle_reg <= SETTLE_CYCLES;
          if (ctl_done_valid && (ctl_done_cls == `BXM_WCLS_HDR)) begin
            state_reg <= ST_HSETTLE;
          end
        end

        // Hold the release until a late error report on the header can no
        // longer arrive, since it must turn the job into a BUS abort
        ST_HSETTLE: begin
          settle_reg <= settle_reg - 2'd1;
          if (settle_reg == 2'd1) begin
            released_reg <= 1'b1;
            state_reg    <= ST_CPL;
          end
        end

        ST_CPL: begin
          if (ctl_push) begin
            state_reg <= ST_CWAIT;
          end
        end

        ST_CWAIT: begin
          if (ctl_done_valid && (ctl_done_cls == `BXM_WCLS_CPL)) begin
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

  assign cpl_image = {t_detect, 16'd0, with_noise ? noise : 16'd0, 7'd0, phase, status, tag};

  assign released = released_reg;
  assign finished = finished_reg;

endmodule
