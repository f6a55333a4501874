// ============================================================================
// bxm_cmd_dispatch.v : job index and hazard set-up of accepted commands
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_regs_defs.vh"
`include "bxm_cmd_defs.vh"

module bxm_cmd_dispatch (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       stop,
    // Accepted command, taken into its own registers
    input  wire                       in_valid,
    output wire                       in_ready,
    input  wire [      `BXM_OP_W-1:0] in_op,
    input  wire [    `BXM_SLOT_W-1:0] in_slot,
    input  wire                       in_barrier,
    input  wire [     `BXM_TAG_W-1:0] in_tag,
    input  wire [               31:0] in_galois,
    input  wire [    `BXM_ADDR_W-1:0] in_addr_a,
    input  wire [    `BXM_ADDR_W-1:0] in_addr_b,
    input  wire [    `BXM_ADDR_W-1:0] in_addr_key,
    input  wire [    `BXM_ADDR_W-1:0] in_addr_res,
    input  wire [                3:0] in_uses,
    input  wire [`BXM_CMD_RING_W-1:0] in_ring,
    input  wire                       in_phase,
    input  wire [    `BXM_ADDR_W-1:0] in_cq_addr,
    input  wire [                7:0] in_psid,
    input  wire [                4:0] in_logn,
    input  wire [                7:0] in_limbs,
    input  wire [                3:0] in_nb,
    // Slot user while parked
    output wire                       hold_valid,
    output wire [    `BXM_SLOT_W-1:0] hold_slot,
    // Jobs
    input  wire [                1:0] job_idle,
    input  wire [                1:0] job_active,
    input  wire [  4*`BXM_ADDR_W-1:0] job0_start,
    input  wire [  4*`BXM_ADDR_W-1:0] job0_end,
    input  wire [  4*`BXM_ADDR_W-1:0] job1_start,
    input  wire [  4*`BXM_ADDR_W-1:0] job1_end,
    output wire [                1:0] assign_valid,
    output reg  [      `BXM_OP_W-1:0] assign_op,
    output reg  [    `BXM_SLOT_W-1:0] assign_slot,
    output reg  [     `BXM_TAG_W-1:0] assign_tag,
    output reg  [               31:0] assign_galois,
    output wire [  4*`BXM_ADDR_W-1:0] assign_start,
    output reg  [  4*`BXM_ADDR_W-1:0] assign_end,
    output wire                       assign_uses_b,
    output wire                       assign_uses_key,
    output reg  [`BXM_CMD_RING_W-1:0] assign_ring,
    output reg                        assign_phase,
    output reg  [    `BXM_ADDR_W-1:0] assign_cq_addr,
    output reg                        assign_dep,
    output reg  [                7:0] assign_psid,
    output reg  [                3:0] assign_bsk,
    output wire                       idle
);

  localparam [2:0] ST_IDLE = 3'd0, ST_WAIT = 3'd1, ST_RANGE = 3'd2, ST_DEP = 3'd3, ST_ASSIGN = 3'd4;
  localparam AW = `BXM_ADDR_W;

  reg  [   2:0] state_reg;
  reg           index_reg;
  reg           barrier_reg;
  reg  [   3:0] uses_reg;
  reg  [   4:0] logn_reg;
  reg  [   7:0] limbs_reg;
  reg  [AW-1:0] addr_reg                                                                [0:3];

  wire          free_any = job_idle[0] || job_idle[1];
  wire          free_index = !job_idle[0];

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
  wire          plain_b = (assign_op == `BXM_OP_PTADD) || (assign_op == `BXM_OP_PTMUL);
  wire [AW-1:0] b_len = plain_b ? pt_len : ct_len;

  assign assign_start = {addr_reg[3], addr_reg[2], addr_reg[1], addr_reg[0]};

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
  reg [2:0] state_next;

  always @(*) begin
    state_next = state_reg;
    if (stop && (state_reg != ST_ASSIGN)) begin
      state_next = ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE:  if (in_valid) state_next = ST_WAIT;
        ST_WAIT:  if (free_any) state_next = ST_RANGE;
        ST_RANGE: state_next = ST_DEP;
        ST_DEP:   state_next = ST_ASSIGN;
        default:  state_next = ST_IDLE;
      endcase
    end
  end

  // Output flags of the next state. The index is set in ST_WAIT and holds
  // until the assign.
  reg       idle_reg;
  reg       hold_reg;
  reg [1:0] assign_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg        <= ST_IDLE;
      index_reg        <= 1'b0;
      idle_reg         <= 1'b1;
      hold_reg         <= 1'b0;
      assign_valid_reg <= 2'b00;
    end else begin
      state_reg        <= state_next;
      idle_reg         <= (state_next == ST_IDLE);
      hold_reg         <= (state_next != ST_IDLE);
      assign_valid_reg <= (state_next == ST_ASSIGN) ? {index_reg, !index_reg} : 2'b00;
      if ((state_reg == ST_WAIT) && (state_next == ST_RANGE)) begin
        index_reg <= free_index;
      end
    end
  end

  always @(posedge clk) begin
    if (state_next == ST_DEP) begin
      assign_end[0*AW+:AW] <= uses_reg[0] ? addr_reg[0] + ct_len : addr_reg[0];
      assign_end[1*AW+:AW] <= uses_reg[1] ? addr_reg[1] + b_len : addr_reg[1];
      assign_end[2*AW+:AW] <= uses_reg[2] ? addr_reg[2] + key_len : addr_reg[2];
      assign_end[3*AW+:AW] <= uses_reg[3] ? addr_reg[3] + ct_len : addr_reg[3];
    end
    if (state_next == ST_ASSIGN) begin
      assign_dep <= other_active && (barrier_reg || hazard);
    end
  end

  // Command fields, no reset
  always @(posedge clk) begin
    if (in_valid && in_ready) begin
      assign_op      <= in_op;
      assign_slot    <= in_slot;
      assign_tag     <= in_tag;
      assign_galois  <= in_galois;
      assign_ring    <= in_ring;
      assign_phase   <= in_phase;
      assign_cq_addr <= in_cq_addr;
      assign_psid    <= in_psid;
      assign_bsk     <= in_nb + 4'd1;
      barrier_reg    <= in_barrier;
      uses_reg       <= in_uses;
      logn_reg       <= in_logn;
      limbs_reg      <= in_limbs;
      addr_reg[0]    <= in_addr_a;
      addr_reg[1]    <= in_addr_b;
      addr_reg[2]    <= in_addr_key;
      addr_reg[3]    <= in_addr_res;
    end
  end

  // bxm_cmd_check offers no command while stop is high, so the ready leaves
  // stop out.
  assign in_ready        = idle_reg;
  assign assign_valid    = assign_valid_reg;
  assign assign_uses_b   = uses_reg[1];
  assign assign_uses_key = uses_reg[2];
  assign hold_valid      = hold_reg;
  assign hold_slot       = assign_slot;
  assign idle            = idle_reg;

endmodule
