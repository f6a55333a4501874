// ============================================================================
// bxm_cmd_set.v : member mask of a local LP set
// ============================================================================
`include "bxm_cmd_defs.vh"

module bxm_cmd_set #(
    parameter LLPS = 128
) (
    input  wire                       valid,
    input  wire [ `BXM_CMD_LLP_W-1:0] first,
    input  wire [`BXM_CMD_SETN_W-1:0] count,
    input  wire [`BXM_CMD_SETS_W-1:0] stride,
    output wire [           LLPS-1:0] mask
);

  localparam LW = `BXM_CMD_LLP_W;
  localparam LB = $clog2(LLPS);
  localparam STW = `BXM_CMD_SETS_W;

  wire [LW-1:0] step1 = {{(LW - STW) {1'b0}}, stride};
  wire [LW-1:0] step2 = {step1[LW-2:0], 1'b0};
  wire [LW-1:0] step3 = step1 + step2;
  wire unit = (stride == {{(STW - 1) {1'b0}}, 1'b1});

  // ==========================================================================
  // Members relative to the first LP
  // ==========================================================================
  // Every program keeps its last member below LLPS, so an offset that does
  // not fit is never a member and the rotation never wraps one.
  reg [LLPS-1:0] pattern;
  integer k;

  always @(*) begin
    for (k = 0; k < LLPS; k = k + 1) begin
      if (!valid) begin
        pattern[k] = 1'b0;
      end else if (unit) begin
        pattern[k] = (k < 16) && (k[3:0] < count);
      end else begin
        pattern[k] = ((count > 4'd0) && (k == 0)) || ((count > 4'd1) && (k[LW-1:0] == step1)) ||
            ((count > 4'd2) && (k[LW-1:0] == step2)) || ((count > 4'd3) && (k[LW-1:0] == step3));
      end
    end
  end

  // ==========================================================================
  // Rotation to the first LP
  // ==========================================================================
  wire [LLPS-1:0] rotated[0:LB];

  assign rotated[0] = pattern;

  genvar s;
  generate
    for (s = 0; s < LB; s = s + 1) begin : g_rotate
      localparam integer SHIFT = 1 << s;
      assign rotated[s+1] = first[s] ?
          {rotated[s][LLPS-SHIFT-1:0], rotated[s][LLPS-1:LLPS-SHIFT]} : rotated[s];
    end
  endgenerate

  assign mask = rotated[LB];

  // A region of fewer than 128 LPs leaves the top bits of the first LP zero
  generate
    if (LB < LW) begin : g_high
      wire unused_high = ^first[LW-1:LB];
    end
  endgenerate

endmodule
