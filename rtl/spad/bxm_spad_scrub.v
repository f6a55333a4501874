// ============================================================================
// bxm_spad_scrub.v : scratchpad scrub row sequencer
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_spad_defs.vh"

module bxm_spad_scrub #(
    parameter LANES = 64
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         scrub_valid,
    output wire                         scrub_ready,
    input  wire [`BXM_SPAD_SCRUB_W-1:0] scrub_lp,
    input  wire [`BXM_SPAD_SCRUB_W-1:0] scrub_count,
    input  wire [ `BXM_LOGN_CODE_W-1:0] scrub_logn,
    output wire                         scrub_done,
    output wire                         row_valid,
    input  wire                         row_grant,
    output wire [        `BXM_LP_W-1:0] row_lp,
    output wire [  `BXM_SPAD_ROW_W-1:0] row_index,
    output wire [ `BXM_LOGN_CODE_W-1:0] row_logn
);

  localparam integer LB = $clog2(LANES);
  localparam integer ROW_W = `BXM_SPAD_ROW_W;
  localparam integer CNT_W = `BXM_SPAD_SCRUB_W;

  // Last row of an LP, N / LANES - 1
  localparam [ROW_W-1:0] LAST_ROW_4K = (1 << (12 - LB)) - 1;
  localparam [ROW_W-1:0] LAST_ROW_8K = (1 << (13 - LB)) - 1;
  localparam [ROW_W-1:0] LAST_ROW_16K = (1 << (14 - LB)) - 1;

  reg                         active_reg;
  reg                         done_reg;
  reg  [       `BXM_LP_W-1:0] lp_reg;
  reg  [           ROW_W-1:0] row_reg;
  reg  [           CNT_W-1:0] left_reg;
  reg  [`BXM_LOGN_CODE_W-1:0] logn_reg;
  reg  [           ROW_W-1:0] last_row;

  wire                        start = scrub_valid && scrub_ready;
  wire                        lp_end = (row_reg == last_row);
  wire                        range_end = lp_end && (left_reg == {{(CNT_W - 1) {1'b0}}, 1'b1});

  always @(*) begin
    case (logn_reg)
      `BXM_LOGN_4K: last_row = LAST_ROW_4K;
      `BXM_LOGN_8K: last_row = LAST_ROW_8K;
      default:      last_row = LAST_ROW_16K;
    endcase
  end

  assign scrub_ready = !rst && !active_reg;
  assign scrub_done  = done_reg;
  assign row_valid   = active_reg;
  assign row_lp      = lp_reg;
  assign row_index   = row_reg;
  assign row_logn    = logn_reg;

  // Sequencer
  always @(posedge clk) begin
    if (rst) begin
      active_reg <= 1'b0;
      done_reg   <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        if (scrub_count == {CNT_W{1'b0}}) begin
          done_reg <= 1'b1;
        end else begin
          active_reg <= 1'b1;
        end
      end else if (row_grant && range_end) begin
        active_reg <= 1'b0;
        done_reg   <= 1'b1;
      end
    end
  end

  // Row position
  always @(posedge clk) begin
    if (start) begin
      lp_reg   <= scrub_lp;
      row_reg  <= {ROW_W{1'b0}};
      left_reg <= scrub_count;
      logn_reg <= scrub_logn;
    end else if (row_grant) begin
      if (lp_end) begin
        lp_reg   <= lp_reg + 1'b1;
        row_reg  <= {ROW_W{1'b0}};
        left_reg <= left_reg - 1'b1;
      end else begin
        row_reg <= row_reg + 1'b1;
      end
    end
  end

endmodule
