// ============================================================================
// bxm_cmd_reject.v : completions of commands rejected at fetch
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_cmd_defs.vh"

module bxm_cmd_reject #(
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst,
    // Rejected command
    input  wire                       push_valid,
    output wire                       push_ready,
    input  wire [`BXM_CMD_RING_W-1:0] push_ring,
    input  wire                       push_phase,
    input  wire [    `BXM_ADDR_W-1:0] push_cq_addr,
    input  wire [     `BXM_TAG_W-1:0] push_tag,
    input  wire [  `BXM_STATUS_W-1:0] push_status,
    // Control write queue
    output wire                       ctl_push_valid,
    input  wire                       ctl_push_ready,
    output reg  [    `BXM_DOUT_W-1:0] ctl_push_uop,
    input  wire                       ctl_issued,
    input  wire                       ctl_done,
    input  wire [               31:0] t_done,
    output wire [               31:0] t_now,
    output wire [              127:0] cpl_image,
    // Entry whose write response is in
    output wire [`BXM_CMD_RING_W-1:0] done_ring,
    output wire [  `BXM_STATUS_W-1:0] done_status,
    output wire                       idle
);

  localparam PW = $clog2(DEPTH);

  // ==========================================================================
  // Entries, from verdict to write response
  // ==========================================================================
  // Four pointers walk the same ring of entries: written, pushed to the
  // control queue, issued to bxm_dma, and answered.
  reg [`BXM_CMD_RING_W-1:0] ring_reg[0:DEPTH-1];
  reg phase_reg[0:DEPTH-1];
  reg [`BXM_ADDR_W-1:0] cq_addr_reg[0:DEPTH-1];
  reg [`BXM_TAG_W-1:0] tag_reg[0:DEPTH-1];
  reg [`BXM_STATUS_W-1:0] status_reg[0:DEPTH-1];
  reg [31:0] stamp_reg[0:DEPTH-1];

  reg [PW:0] wr_ptr_reg;
  reg [PW:0] sent_ptr_reg;
  reg [PW:0] issue_ptr_reg;
  reg [PW:0] rd_ptr_reg;
  reg [31:0] now_reg;
  reg [31:0] age_reg;

  wire [PW-1:0] wr_index = wr_ptr_reg[PW-1:0];
  wire [PW-1:0] sent_index = sent_ptr_reg[PW-1:0];
  wire [PW-1:0] issue_index = issue_ptr_reg[PW-1:0];
  wire [PW-1:0] issue_next = issue_index + {{(PW - 1) {1'b0}}, ctl_issued};
  wire [PW-1:0] rd_index = rd_ptr_reg[PW-1:0];
  wire full = (wr_ptr_reg == {~rd_ptr_reg[PW], rd_ptr_reg[PW-1:0]});
  wire push = push_valid && push_ready;
  wire sent = ctl_push_valid && ctl_push_ready;

  assign push_ready = !full;

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg    <= {(PW + 1) {1'b0}};
      sent_ptr_reg  <= {(PW + 1) {1'b0}};
      issue_ptr_reg <= {(PW + 1) {1'b0}};
      rd_ptr_reg    <= {(PW + 1) {1'b0}};
      now_reg       <= 32'd0;
    end else begin
      now_reg <= now_reg + 32'd1;
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (sent) begin
        sent_ptr_reg <= sent_ptr_reg + 1'b1;
      end
      if (ctl_issued) begin
        issue_ptr_reg <= issue_ptr_reg + 1'b1;
      end
      if (ctl_done) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      ring_reg[wr_index]    <= push_ring;
      phase_reg[wr_index]   <= push_phase;
      cq_addr_reg[wr_index] <= push_cq_addr;
      tag_reg[wr_index]     <= push_tag;
      status_reg[wr_index]  <= push_status;
      stamp_reg[wr_index]   <= now_reg;
    end
  end

  // ==========================================================================
  // Completion write, no job and no result
  // ==========================================================================
  always @(*) begin
    ctl_push_uop                  = {`BXM_DOUT_W{1'b0}};
    ctl_push_uop[`BXM_DOUT_KIND]  = `BXM_DOUT_CPL;
    ctl_push_uop[`BXM_DOUT_ADDR]  = cq_addr_reg[sent_index];
    ctl_push_uop[`BXM_DOUT_BYTES] = `BXM_CPL_BYTES;
    ctl_push_uop[`BXM_DOUT_FREE]  = 1'b1;
  end

  assign ctl_push_valid = (sent_ptr_reg != wr_ptr_reg);

  // Both cycle counts start at the verdict, so T_DETECT is zero. The age of
  // the next entry to issue is registered to keep the subtract off the
  // inline data path. An entry is pushed at least two cycles before it can
  // be issued, so its stamp is in place when its age is taken.
  always @(posedge clk) begin
    age_reg <= now_reg + 32'd1 - stamp_reg[issue_next];
  end

  assign t_now = age_reg;
  assign cpl_image = {
    t_done,
    32'd0,
    16'd0,
    16'd0,
    7'd0,
    phase_reg[issue_index],
    status_reg[issue_index],
    tag_reg[issue_index]
  };

  assign done_ring = ring_reg[rd_index];
  assign done_status = status_reg[rd_index];
  assign idle = (rd_ptr_reg == wr_ptr_reg);

endmodule
