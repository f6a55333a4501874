// ============================================================================
// bxm_cmd_fetch.v : ring arbiter and command fetch
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_regs_defs.vh"
`include "bxm_cmd_defs.vh"

module bxm_cmd_fetch #(
    parameter AXI_DW = 512
) (
    input  wire                                   clk,
    input  wire                                   rst,
    input  wire                                   enable,
    input  wire                                   stop,
    // Decode register and command check, both empty before a fetch
    input  wire                                   decode_valid,
    input  wire                                   check_idle,
    // Ring registers
    input  wire [     `BXM_RINGS*`BXM_ADDR_W-1:0] ring_base,
    input  wire [`BXM_RINGS*`BXM_RING_LOG2_W-1:0] ring_size_log2,
    input  wire [ `BXM_RINGS*`BXM_RING_IDX_W-1:0] ring_tail,
    input  wire [     `BXM_RINGS*`BXM_ADDR_W-1:0] ring_cq_base,
    output wire [ `BXM_RINGS*`BXM_RING_IDX_W-1:0] ring_head,
    // Fetch client of the DMA
    output wire                                   f_req_valid,
    input  wire                                   f_req_ready,
    output wire [                `BXM_ADDR_W-1:0] f_req_addr,
    output wire [                           23:0] f_req_bytes,
    input  wire                                   f_rsp_valid,
    input  wire [                     AXI_DW-1:0] f_rsp_data,
    input  wire                                   f_rsp_last,
    input  wire                                   f_rsp_err,
    // Fetched command
    output wire                                   out_valid,
    input  wire                                   out_ready,
    output wire [              8*`BXM_WORD_W-1:0] out_cmd,
    output wire [            `BXM_CMD_RING_W-1:0] out_ring,
    output wire                                   out_phase,
    output wire [                `BXM_ADDR_W-1:0] out_cq_addr,
    output wire                                   out_err,
    output wire                                   idle
);

  localparam CMD_W = 8 * `BXM_WORD_W;
  localparam BEATS = CMD_W / AXI_DW;
  localparam BCW = (BEATS <= 2) ? 1 : $clog2(BEATS);
  localparam IW = `BXM_RING_IDX_W;
  localparam [1:0] ST_IDLE = 2'd0, ST_REQ = 2'd1, ST_RSP = 2'd2, ST_OUT = 2'd3;

  reg     [                1:0] state_reg;
  reg     [`BXM_CMD_RING_W-1:0] ring_reg;
  reg     [`BXM_CMD_RING_W-1:0] last_ring_reg;
  reg     [             IW-1:0] head_reg      [0:`BXM_RINGS-1];
  reg     [     `BXM_RINGS-1:0] phase_reg;
  reg     [          CMD_W-1:0] cmd_reg;
  reg     [            BCW-1:0] beat_reg;
  reg                           err_reg;
  reg     [    `BXM_ADDR_W-1:0] addr_reg;
  reg     [    `BXM_ADDR_W-1:0] cq_addr_reg;
  reg                           cmd_phase_reg;

  integer                       r;
  integer                       k;
  integer                       h;

  // ==========================================================================
  // Pending rings and round-robin pick
  // ==========================================================================
  reg     [     `BXM_RINGS-1:0] pending;
  reg     [             IW-1:0] mask          [0:`BXM_RINGS-1];

  always @(*) begin
    for (r = 0; r < `BXM_RINGS; r = r + 1) begin
      mask[r]    = ~({IW{1'b1}} << ring_size_log2[r*`BXM_RING_LOG2_W+:`BXM_RING_LOG2_W]);
      pending[r] = ((ring_tail[r*IW+:IW] & mask[r]) != (head_reg[r] & mask[r]));
    end
  end

  reg [`BXM_CMD_RING_W-1:0] pick;
  reg                       pick_found;
  reg [`BXM_CMD_RING_W-1:0] cand;

  always @(*) begin
    pick       = last_ring_reg;
    pick_found = 1'b0;
    for (k = `BXM_RINGS; k >= 1; k = k - 1) begin
      cand = last_ring_reg + k[`BXM_CMD_RING_W-1:0];
      if (pending[cand]) begin
        pick       = cand;
        pick_found = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Fetch sequence
  // ==========================================================================
  wire [IW-1:0] pick_head = head_reg[pick] & mask[pick];
  wire [IW-1:0] ring_head_now = head_reg[ring_reg];
  wire [IW-1:0] ring_mask = mask[ring_reg];
  wire          wraps = ((ring_head_now & ring_mask) == ring_mask);
  wire          take_beat = (state_reg == ST_RSP) && f_rsp_valid;
  wire          start = enable && !decode_valid && check_idle && !stop && pick_found;
  reg  [   1:0] state_next;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: if (start) state_next = ST_REQ;
      ST_REQ:  if (f_req_ready) state_next = ST_RSP;
      ST_RSP:  if (f_rsp_valid && f_rsp_last) state_next = ST_OUT;
      default: if (out_ready) state_next = ST_IDLE;
    endcase
  end

  // Output flags of the next state
  reg req_valid_reg;
  reg out_valid_reg;
  reg idle_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg     <= ST_IDLE;
      req_valid_reg <= 1'b0;
      out_valid_reg <= 1'b0;
      idle_reg      <= 1'b1;
    end else begin
      state_reg     <= state_next;
      req_valid_reg <= (state_next == ST_REQ);
      out_valid_reg <= (state_next == ST_OUT);
      idle_reg      <= (state_next == ST_IDLE) || (state_next == ST_OUT);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ring_reg      <= {`BXM_CMD_RING_W{1'b0}};
      last_ring_reg <= {`BXM_CMD_RING_W{1'b1}};
      phase_reg     <= {`BXM_RINGS{1'b1}};
      beat_reg      <= {BCW{1'b0}};
      err_reg       <= 1'b0;
      for (h = 0; h < `BXM_RINGS; h = h + 1) begin
        head_reg[h] <= {IW{1'b0}};
      end
    end else begin
      // A SIZE_LOG2 write reduces HEAD to the new size in the next cycle. The
      // phase bit is kept and changes at the next wrap.
      for (h = 0; h < `BXM_RINGS; h = h + 1) begin
        head_reg[h] <= head_reg[h] & mask[h];
      end

      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            ring_reg <= pick;
            last_ring_reg <= pick;
            cmd_phase_reg <= phase_reg[pick];
            addr_reg      <= ring_base[pick*`BXM_ADDR_W+:`BXM_ADDR_W] +
                {{(`BXM_ADDR_W - IW - 6) {1'b0}}, pick_head, 6'd0};
            cq_addr_reg   <= ring_cq_base[pick*`BXM_ADDR_W+:`BXM_ADDR_W] +
                {{(`BXM_ADDR_W - IW - 4) {1'b0}}, pick_head, 4'd0};
            beat_reg <= {BCW{1'b0}};
            err_reg <= 1'b0;
          end
        end

        ST_RSP: begin
          if (f_rsp_valid) begin
            beat_reg <= beat_reg + 1'b1;
            if (f_rsp_err) begin
              err_reg <= 1'b1;
            end
            if (f_rsp_last) begin
              head_reg[ring_reg] <= (ring_head_now + 1'b1) & ring_mask;
              if (wraps) begin
                phase_reg[ring_reg] <= ~phase_reg[ring_reg];
              end
            end
          end
        end

        default: ;
      endcase
    end
  end

  // Beat assembly
  always @(posedge clk) begin
    if (take_beat) begin
      cmd_reg[beat_reg*AXI_DW+:AXI_DW] <= f_rsp_data;
    end
  end

  genvar g;
  generate
    for (g = 0; g < `BXM_RINGS; g = g + 1) begin : g_head
      assign ring_head[g*IW+:IW] = head_reg[g];
    end
  endgenerate

  assign f_req_valid = req_valid_reg;
  assign f_req_addr  = addr_reg;
  assign f_req_bytes = `BXM_CMD_BYTES;
  assign out_valid   = out_valid_reg;
  assign out_cmd     = cmd_reg;
  assign out_ring    = ring_reg;
  assign out_phase   = cmd_phase_reg;
  assign out_cq_addr = cq_addr_reg;
  assign out_err     = err_reg;
  assign idle        = idle_reg;

endmodule
