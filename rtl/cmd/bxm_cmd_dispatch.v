// ============================================================================
// bxm_cmd_dispatch.v : slot check, job index and hazard set-up
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_regs_defs.vh"
`include "bxm_cmd_defs.vh"

module bxm_cmd_dispatch (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      stop,
    // Decoded command
    input  wire                      in_valid,
    output wire                      in_ready,
    input  wire [     `BXM_OP_W-1:0] in_op,
    input  wire [   `BXM_SLOT_W-1:0] in_slot,
    input  wire                      in_barrier,
    input  wire [   `BXM_ADDR_W-1:0] in_addr_a,
    input  wire [   `BXM_ADDR_W-1:0] in_addr_b,
    input  wire [   `BXM_ADDR_W-1:0] in_addr_key,
    input  wire [   `BXM_ADDR_W-1:0] in_addr_res,
    input  wire [               3:0] in_uses,
    input  wire                      in_malformed,
    input  wire                      in_program,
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
    // Jobs
    input  wire [               1:0] job_idle,
    input  wire [               1:0] job_active,
    input  wire [ 4*`BXM_ADDR_W-1:0] job0_start,
    input  wire [ 4*`BXM_ADDR_W-1:0] job0_end,
    input  wire [ 4*`BXM_ADDR_W-1:0] job1_start,
    input  wire [ 4*`BXM_ADDR_W-1:0] job1_end,
    output wire [               1:0] assign_valid,
    output wire [ 4*`BXM_ADDR_W-1:0] assign_start,
    output reg  [ 4*`BXM_ADDR_W-1:0] assign_end,
    output reg                       assign_dep,
    output reg                       assign_now,
    output reg  [ `BXM_STATUS_W-1:0] assign_status,
    output reg  [               7:0] assign_psid,
    output reg  [               3:0] assign_bsk
);

  localparam [2:0] ST_IDLE = 3'd0, ST_SLOT = 3'd1, ST_CREQ = 3'd2, ST_CRSP = 3'd3,
      ST_RANGE = 3'd4, ST_DEP = 3'd5, ST_ASSIGN = 3'd6;
  localparam AW = `BXM_ADDR_W;

  reg  [   2:0] state_reg;
  reg           index_reg;
  reg  [   4:0] logn_reg;
  reg  [   7:0] limbs_reg;

  wire [  23:0] slot_info = c_rsp_data[23:0];
  wire [   7:0] slot_nb = c_rsp_data[`BXM_SLOT_NB];
  wire [  38:0] unused_slot_info = {c_rsp_data[63:32], slot_nb[7:4], slot_info[15:13]};
  wire          free_any = job_idle[0] || job_idle[1];
  wire          free_index = !job_idle[0];
  wire          blocked = slot_block[in_slot];
  wire          loaded = slot_loaded[in_slot];

  // ==========================================================================
  // Conservative object lengths from the slot's N and L
  // ==========================================================================
  // These serve only the waits between jobs. The result-over-key test uses
  // the exact lengths once the header verdict is in.
  wire [   4:0] shift = logn_reg + 5'd4;
  wire [   7:0] key_limbs = (limbs_reg + 8'd1) * limbs_reg;
  wire [AW-1:0] ct_len = `BXM_HDR_BYTES + ({{(AW - 8) {1'b0}}, limbs_reg} << shift);
  wire [AW-1:0] pt_len = `BXM_HDR_BYTES + ({{(AW - 1) {1'b0}}, 1'b1} << (shift - 5'd1));
  wire [AW-1:0] key_len = `BXM_HDR_BYTES + ({{(AW - 8) {1'b0}}, key_limbs} << shift);
  wire          plain_b = (in_op == `BXM_OP_PTADD) || (in_op == `BXM_OP_PTMUL);
  wire [AW-1:0] b_len = plain_b ? pt_len : ct_len;

  assign assign_start = {in_addr_res, in_addr_key, in_addr_b, in_addr_a};

  // ==========================================================================
  // Overlap with the other in-flight job
  // ==========================================================================
  wire [4*AW-1:0] other_start = index_reg ? job0_start : job1_start;
  wire [4*AW-1:0] other_end = index_reg ? job0_end : job1_end;
  wire            other_active = index_reg ? job_active[0] : job_active[1];

  function automatic overlap;
    input [AW-1:0] a_start;
    input [AW-1:0] a_end;
    input [AW-1:0] b_start;
    input [AW-1:0] b_end;
    begin
      overlap = (a_start < b_end) && (b_start < a_end);
    end
  endfunction

  reg     hazard;
  integer k;

  always @(*) begin
    hazard = 1'b0;
    for (k = 0; k < 4; k = k + 1) begin
      if (overlap(
              other_start[3*AW+:AW],
              other_end[3*AW+:AW],
              assign_start[k*AW+:AW],
              assign_end[k*AW+:AW]
          )) begin
        hazard = 1'b1;
      end
      if ((k < 3) && overlap(
              other_start[k*AW+:AW],
              other_end[k*AW+:AW],
              assign_start[3*AW+:AW],
              assign_end[3*AW+:AW]
          )) begin
        hazard = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
      index_reg <= 1'b0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (in_valid && free_any && !stop) begin
            index_reg     <= free_index;
            assign_dep    <= 1'b0;
            assign_now    <= 1'b1;
            assign_psid   <= 8'd0;
            assign_status <= `BXM_ST_BUS;
            state_reg     <= in_err ? ST_ASSIGN : ST_SLOT;
          end
        end

        ST_SLOT: begin
          if (!blocked) begin
            if (!loaded) begin
              assign_status <= `BXM_ST_SLOT;
              state_reg     <= ST_ASSIGN;
            end else if (in_malformed || !in_program) begin
              assign_status <= `BXM_ST_MALFORMED;
              state_reg     <= ST_ASSIGN;
            end else begin
              assign_status <= `BXM_ST_OK;
              assign_now    <= 1'b0;
              state_reg     <= ST_CREQ;
            end
          end
        end

        ST_CREQ: begin
          if (c_req_ready) begin
            state_reg <= ST_CRSP;
          end
        end

        ST_CRSP: begin
          if (c_rsp_valid) begin
            assign_psid <= slot_info[`BXM_SLOT_PSID];
            logn_reg    <= slot_info[12:8];
            limbs_reg   <= slot_info[`BXM_SLOT_L];
            assign_bsk  <= slot_nb[3:0] + 4'd1;
            state_reg   <= ST_RANGE;
          end
        end

        ST_RANGE: begin
          assign_end[0*AW+:AW] <= in_uses[0] ? in_addr_a + ct_len : in_addr_a;
          assign_end[1*AW+:AW] <= in_uses[1] ? in_addr_b + b_len : in_addr_b;
          assign_end[2*AW+:AW] <= in_uses[2] ? in_addr_key + key_len : in_addr_key;
          assign_end[3*AW+:AW] <= in_uses[3] ? in_addr_res + ct_len : in_addr_res;
          state_reg            <= ST_DEP;
        end

        ST_DEP: begin
          assign_dep <= other_active && (in_barrier || hazard);
          state_reg  <= ST_ASSIGN;
        end

        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  assign in_ready = (state_reg == ST_ASSIGN);
  assign assign_valid = (state_reg == ST_ASSIGN) ? (index_reg ? 2'b10 : 2'b01) : 2'b00;
  assign c_req_valid = (state_reg == ST_CREQ);
  assign c_req_addr = {in_slot, `BXM_SLOT_W_INFO};
  assign hold_valid = (state_reg == ST_CREQ) || (state_reg == ST_CRSP) ||
      (state_reg == ST_RANGE) || (state_reg == ST_DEP) ||
      ((state_reg == ST_ASSIGN) && !assign_now) ||
      ((state_reg == ST_SLOT) && !blocked && loaded && !in_malformed && in_program);
  assign hold_slot = in_slot;

endmodule
