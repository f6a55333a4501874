// ============================================================================
// bxm_cmd_decode.v : command field checks and decode register
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_regs_defs.vh"
`include "bxm_cmd_defs.vh"

module bxm_cmd_decode (
    input  wire                       clk,
    input  wire                       rst,
    // Fetched command
    input  wire                       in_valid,
    output wire                       in_ready,
    input  wire [  8*`BXM_WORD_W-1:0] in_cmd,
    input  wire [`BXM_CMD_RING_W-1:0] in_ring,
    input  wire                       in_phase,
    input  wire [    `BXM_ADDR_W-1:0] in_cq_addr,
    input  wire                       in_err,
    // Decoded command
    output reg                        out_valid,
    input  wire                       out_ready,
    output reg  [      `BXM_OP_W-1:0] out_op,
    output reg  [    `BXM_SLOT_W-1:0] out_slot,
    output reg                        out_barrier,
    output reg  [     `BXM_TAG_W-1:0] out_tag,
    output reg  [               31:0] out_galois,
    output reg  [    `BXM_ADDR_W-1:0] out_addr_a,
    output reg  [    `BXM_ADDR_W-1:0] out_addr_b,
    output reg  [    `BXM_ADDR_W-1:0] out_addr_key,
    output reg  [    `BXM_ADDR_W-1:0] out_addr_res,
    output reg  [                3:0] out_uses,
    output reg                        out_malformed,
    output reg  [`BXM_CMD_RING_W-1:0] out_ring,
    output reg                        out_phase,
    output reg  [    `BXM_ADDR_W-1:0] out_cq_addr,
    output reg                        out_err
);

  wire [`BXM_WORD_W-1:0] word0 = in_cmd[0+:`BXM_WORD_W];
  wire [  `BXM_OP_W-1:0] op = word0[`BXM_CMD_OPCODE];

  // ==========================================================================
  // Field use per opcode
  // ==========================================================================
  reg  [            3:0] uses;
  reg                    known;
  reg                    uses_galois;

  always @(*) begin
    known       = 1'b1;
    uses_galois = 1'b0;
    uses        = 4'b0000;
    case (op)
      `BXM_OP_ADD, `BXM_OP_SUB, `BXM_OP_PTADD, `BXM_OP_PTMUL: begin
        uses = 4'b1011;
      end
      `BXM_OP_CTMUL: begin
        uses = 4'b1111;
      end
      `BXM_OP_ROTATE: begin
        uses        = 4'b1101;
        uses_galois = 1'b1;
      end
      `BXM_OP_MODDROP: begin
        uses = 4'b1001;
      end
      default: known = 1'b0;
    endcase
  end

  // ==========================================================================
  // Malformed forms
  // ==========================================================================
  reg                       bad_field;
  reg     [`BXM_WORD_W-1:0] word;
  integer                   w;

  always @(*) begin
    bad_field = !known || (word0[`BXM_CMD_W0_RSVD] != 4'd0) ||
        (!uses_galois && (word0[`BXM_CMD_GALOIS] != 32'd0));
    for (w = 5; w < 8; w = w + 1) begin
      if (in_cmd[w*`BXM_WORD_W+:`BXM_WORD_W] != {`BXM_WORD_W{1'b0}}) begin
        bad_field = 1'b1;
      end
    end
    for (w = 1; w < 5; w = w + 1) begin
      word = in_cmd[w*`BXM_WORD_W+:`BXM_WORD_W];
      if (uses[w-1]) begin
        if ((word[5:0] != 6'd0) || (word[63:`BXM_ADDR_W] != {(64 - `BXM_ADDR_W) {1'b0}})) begin
          bad_field = 1'b1;
        end
      end else if (word != {`BXM_WORD_W{1'b0}}) begin
        bad_field = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Decode register
  // ==========================================================================
  assign in_ready = !out_valid || out_ready;

  always @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else if (in_ready) begin
      out_valid <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid && in_ready) begin
      out_op        <= op;
      out_slot      <= word0[`BXM_CMD_SLOT];
      out_barrier   <= word0[`BXM_CMD_BARRIER];
      out_tag       <= in_err ? {`BXM_TAG_W{1'b0}} : word0[`BXM_CMD_TAG];
      out_galois    <= word0[`BXM_CMD_GALOIS];
      out_addr_a    <= in_cmd[`BXM_CMD_WORD_A*`BXM_WORD_W+:`BXM_ADDR_W];
      out_addr_b    <= in_cmd[`BXM_CMD_WORD_B*`BXM_WORD_W+:`BXM_ADDR_W];
      out_addr_key  <= in_cmd[`BXM_CMD_WORD_KEY*`BXM_WORD_W+:`BXM_ADDR_W];
      out_addr_res  <= in_cmd[`BXM_CMD_WORD_RES*`BXM_WORD_W+:`BXM_ADDR_W];
      out_uses      <= uses;
      out_malformed <= bad_field;
      out_ring      <= in_ring;
      out_phase     <= in_phase;
      out_cq_addr   <= in_cq_addr;
      out_err       <= in_err;
    end
  end

endmodule
