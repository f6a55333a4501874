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
    output wire [               31:0] t_now,
    output wire [               95:0] cpl_image,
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

  // Flags of the next pointers, so that every output leaves a register
  reg ready_reg;
  reg offer_reg;
  reg idle_reg;

  wire push = push_valid && ready_reg;
  wire sent = offer_reg && ctl_push_ready;
  wire [PW:0] wr_next = wr_ptr_reg + {{PW{1'b0}}, push};
  wire [PW:0] sent_next = sent_ptr_reg + {{PW{1'b0}}, sent};
  wire [PW:0] issue_next = issue_ptr_reg + {{PW{1'b0}}, ctl_issued};
  wire [PW:0] rd_next = rd_ptr_reg + {{PW{1'b0}}, ctl_done};
  wire [PW-1:0] wr_index = wr_ptr_reg[PW-1:0];

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg    <= {(PW + 1) {1'b0}};
      sent_ptr_reg  <= {(PW + 1) {1'b0}};
      issue_ptr_reg <= {(PW + 1) {1'b0}};
      rd_ptr_reg    <= {(PW + 1) {1'b0}};
      now_reg       <= 32'd0;
      ready_reg     <= 1'b1;
      offer_reg     <= 1'b0;
      idle_reg      <= 1'b1;
    end else begin
      now_reg       <= now_reg + 32'd1;
      wr_ptr_reg    <= wr_next;
      sent_ptr_reg  <= sent_next;
      issue_ptr_reg <= issue_next;
      rd_ptr_reg    <= rd_next;
      ready_reg     <= (wr_next != {~rd_next[PW], rd_next[PW-1:0]});
      offer_reg     <= (sent_next != wr_next);
      idle_reg      <= (rd_next == wr_next);
    end
  end

  assign push_ready = ready_reg;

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
  // The address of the next entry to send bypasses the entry written in the
  // same cycle, because an entry is offered in the cycle after its push.
  reg [`BXM_ADDR_W-1:0] send_addr_reg;

  always @(posedge clk) begin
    if (push && (wr_index == sent_next[PW-1:0])) begin
      send_addr_reg <= push_cq_addr;
    end else begin
      send_addr_reg <= cq_addr_reg[sent_next[PW-1:0]];
    end
  end

  always @(*) begin
    ctl_push_uop                  = {`BXM_DOUT_W{1'b0}};
    ctl_push_uop[`BXM_DOUT_KIND]  = `BXM_DOUT_CPL;
    ctl_push_uop[`BXM_DOUT_ADDR]  = send_addr_reg;
    ctl_push_uop[`BXM_DOUT_BYTES] = `BXM_CPL_BYTES;
    ctl_push_uop[`BXM_DOUT_FREE]  = 1'b1;
  end

  assign ctl_push_valid = offer_reg;

  // Both cycle counts start at the verdict, so T_DETECT is zero. The age and
  // the fields of the next entry to issue and of the next entry to answer
  // are read from the entry registers one cycle ahead, each cycle anew. An
  // entry is pushed at least two cycles before it can be issued, so its
  // fields are in place when they are taken. T_DONE is added by
  // bxm_cmd_ctl.
  reg image_phase_reg;
  reg [`BXM_STATUS_W-1:0] image_status_reg;
  reg [`BXM_TAG_W-1:0] image_tag_reg;
  reg [`BXM_CMD_RING_W-1:0] done_ring_reg;
  reg [`BXM_STATUS_W-1:0] done_status_reg;

  always @(posedge clk) begin
    age_reg          <= now_reg + 32'd1 - stamp_reg[issue_next[PW-1:0]];
    image_phase_reg  <= phase_reg[issue_next[PW-1:0]];
    image_status_reg <= status_reg[issue_next[PW-1:0]];
    image_tag_reg    <= tag_reg[issue_next[PW-1:0]];
    done_ring_reg    <= ring_reg[rd_next[PW-1:0]];
    done_status_reg  <= status_reg[rd_next[PW-1:0]];
  end

  assign t_now = age_reg;
  assign cpl_image = {32'd0, 16'd0, 16'd0, 7'd0, image_phase_reg, image_status_reg, image_tag_reg};

  assign done_ring = done_ring_reg;
  assign done_status = done_status_reg;
  assign idle = idle_reg;

endmodule
