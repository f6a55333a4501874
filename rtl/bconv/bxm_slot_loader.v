// ============================================================================
// bxm_slot_loader.v : segment walk over the slot constant port
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_slot_defs.vh"

module bxm_slot_loader #(
    parameter SEGMENTS = 8
) (
    input  wire        clk,
    input  wire        rst,
    input  wire        start,
    input  wire        abort,
    input  wire [ 2:0] slot,
    input  wire [ 3:0] limbs,
    output wire        loaded,
    output wire        aborted,
    output wire        quiet,
    // Segment table of the unit
    output wire [ 3:0] req_segment,
    output wire [ 6:0] req_offset,
    output wire [11:0] req_level_word,
    input  wire [ 6:0] req_length,
    input  wire [11:0] req_word,
    output wire [ 3:0] rsp_segment,
    output wire [ 6:0] rsp_offset,
    input  wire [ 6:0] rsp_length,
    // Slot constants
    output wire        c_req_valid,
    input  wire        c_req_ready,
    output wire [14:0] c_req_addr,
    input  wire        c_rsp_valid
);

  localparam [3:0] SEG_FIRST = 4'd0;
  localparam [3:0] SEG_END = SEGMENTS[3:0];
  localparam [11:0] LVL_BASE = `BXM_SLOT_LVL_BASE;

  reg  [ 2:0] slot_reg;
  reg  [11:0] lvl_base_reg;
  reg  [ 3:0] cq_seg_reg;
  reg  [ 6:0] cq_off_reg;
  reg  [ 3:0] cr_seg_reg;
  reg  [ 6:0] cr_off_reg;
  reg  [ 8:0] pending_reg;
  reg         hold_reg;
  reg         abort_reg;

  wire [11:0] level = {8'd0, limbs - 4'd1};

  // Level record of the job's limb count
  always @(posedge clk) begin
    if (start) begin
      slot_reg     <= slot;
      lvl_base_reg <= LVL_BASE + (level << 8) + (level << 7);
    end
  end

  assign req_segment    = cq_seg_reg;
  assign req_offset     = cq_off_reg;
  assign req_level_word = lvl_base_reg + {5'd0, cq_off_reg};
  assign rsp_segment    = cr_seg_reg;
  assign rsp_offset     = cr_off_reg;

  // A request still waiting for its grant at an abort stays up until taken
  assign c_req_valid    = abort_reg ? hold_reg : (cq_seg_reg != SEG_END);
  assign c_req_addr     = {slot_reg, req_word};

  wire c_take = c_req_valid && c_req_ready;

  // --------------------------------------------------------------------------
  // Request and response walks
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      cq_seg_reg  <= SEG_END;
      cq_off_reg  <= 7'd0;
      cr_seg_reg  <= SEG_END;
      cr_off_reg  <= 7'd0;
      pending_reg <= 9'd0;
      hold_reg    <= 1'b0;
      abort_reg   <= 1'b0;
    end else begin
      pending_reg <= pending_reg + {8'd0, c_take} - {8'd0, c_rsp_valid};
      hold_reg    <= c_req_valid && !c_req_ready;
      if (start) begin
        cq_seg_reg <= SEG_FIRST;
        cq_off_reg <= 7'd0;
        cr_seg_reg <= SEG_FIRST;
        cr_off_reg <= 7'd0;
        abort_reg  <= abort;
      end else begin
        if (abort) abort_reg <= 1'b1;
        if (c_take) begin
          if (cq_off_reg == req_length - 7'd1) begin
            cq_seg_reg <= cq_seg_reg + 4'd1;
            cq_off_reg <= 7'd0;
          end else begin
            cq_off_reg <= cq_off_reg + 7'd1;
          end
        end
        if (c_rsp_valid && !loaded) begin
          if (cr_off_reg == rsp_length - 7'd1) begin
            cr_seg_reg <= cr_seg_reg + 4'd1;
            cr_off_reg <= 7'd0;
          end else begin
            cr_off_reg <= cr_off_reg + 7'd1;
          end
        end
      end
    end
  end

  assign loaded  = (cr_seg_reg == SEG_END);
  assign aborted = abort_reg;
  assign quiet   = (pending_reg == 9'd0) && !hold_reg;

endmodule
