// ============================================================================
// bxm_cmd_set.v : member mask of a local LP set
// ============================================================================
`include "bxm_cmd_defs.vh"

module bxm_cmd_set (
    input  wire                       valid,
    input  wire [ `BXM_CMD_LLP_W-1:0] first,
    input  wire [`BXM_CMD_SETN_W-1:0] count,
    input  wire [`BXM_CMD_SETS_W-1:0] stride,
    output reg  [  `BXM_CMD_LLPS-1:0] mask
);

  localparam LW = `BXM_CMD_LLP_W;
  localparam NW = `BXM_CMD_SETN_W;
  localparam STW = `BXM_CMD_SETS_W;

  wire    [LW-1:0] step1 = {{(LW - STW) {1'b0}}, stride};
  wire    [LW-1:0] step2 = {step1[LW-2:0], 1'b0};
  wire    [LW-1:0] step3 = step1 + step2;
  wire             unit = (stride == {{(STW - 1) {1'b0}}, 1'b1});

  reg     [LW-1:0] offset;
  integer          e;

  always @(*) begin
    for (e = 0; e < `BXM_CMD_LLPS; e = e + 1) begin
      offset = e[LW-1:0] - first;
      if (!valid) begin
        mask[e] = 1'b0;
      end else if (unit) begin
        mask[e] = (offset < {{(LW - NW) {1'b0}}, count});
      end else begin
        mask[e] = ((count > 4'd0) && (offset == {LW{1'b0}})) ||
            ((count > 4'd1) && (offset == step1)) || ((count > 4'd2) && (offset == step2)) ||
            ((count > 4'd3) && (offset == step3));
      end
    end
  end

endmodule
