// ============================================================================
// bxm_dma_split.v : transfer to INCR bursts at 4 KiB boundaries
// ============================================================================
module bxm_dma_split #(
    parameter AXI_DW = 512
) (
    input  wire        clk,
    input  wire        rst,
    input  wire        req_valid,
    output wire        req_ready,
    input  wire [39:0] req_addr,
    input  wire [23:0] req_bytes,
    input  wire        abort,
    output wire        burst_valid,
    input  wire        burst_take,
    output wire [39:0] burst_addr,
    output wire [ 3:0] burst_len,
    output wire        burst_first,
    output wire        burst_last
);

  localparam integer BEAT_BYTES = AXI_DW / 8;
  localparam integer BEAT_LOG = $clog2(BEAT_BYTES);
  localparam integer BEATS_W = 24 - BEAT_LOG + 1;
  localparam integer PAGE_W = 12 - BEAT_LOG + 1;
  localparam [BEATS_W-1:0] MAX_BEATS = 16;

  // Lengths are whole beats
  /* verilator lint_off UNUSEDSIGNAL */
  wire               unused_ok = ^req_bytes[BEAT_LOG-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  reg                busy_reg;
  reg                first_reg;
  reg  [       39:0] addr_reg;
  reg  [BEATS_W-1:0] beats_reg;

  wire [ PAGE_W-1:0] page_beats;
  wire [BEATS_W-1:0] page_beats_wide;
  wire [BEATS_W-1:0] limit;
  wire [BEATS_W-1:0] length;
  wire [       39:0] next_addr;

  // Burst length, capped by 16 beats and the page end
  assign page_beats = {1'b1, {(PAGE_W - 1) {1'b0}}} - {1'b0, addr_reg[11:BEAT_LOG]};
  assign page_beats_wide = {{(BEATS_W - PAGE_W) {1'b0}}, page_beats};
  assign limit = (page_beats_wide < MAX_BEATS) ? page_beats_wide : MAX_BEATS;
  assign length = (beats_reg < limit) ? beats_reg : limit;
  assign next_addr = addr_reg + {{(40 - BEATS_W - BEAT_LOG) {1'b0}}, length, {BEAT_LOG{1'b0}}};

  assign req_ready = !busy_reg;
  assign burst_valid = busy_reg;
  assign burst_addr = addr_reg;
  assign burst_len = length[3:0] - 4'd1;
  assign burst_first = first_reg;
  assign burst_last = (beats_reg == length);

  always @(posedge clk) begin
    if (rst) begin
      busy_reg  <= 1'b0;
      first_reg <= 1'b0;
      addr_reg  <= 40'd0;
      beats_reg <= {BEATS_W{1'b0}};
    end else if (req_valid && req_ready) begin
      busy_reg  <= 1'b1;
      first_reg <= 1'b1;
      addr_reg  <= req_addr;
      beats_reg <= {1'b0, req_bytes[23:BEAT_LOG]};
    end else if (abort) begin
      busy_reg <= 1'b0;
    end else if (burst_take) begin
      busy_reg  <= !burst_last;
      first_reg <= 1'b0;
      addr_reg  <= next_addr;
      beats_reg <= beats_reg - length;
    end
  end

endmodule
