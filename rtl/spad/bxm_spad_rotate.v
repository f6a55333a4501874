// ============================================================================
// bxm_spad_rotate.v : barrel rotation of lane words
// ============================================================================
module bxm_spad_rotate #(
    parameter LANES = 64,
    parameter WIDTH = 43,
    parameter LB    = $clog2(LANES)
) (
    input  wire [LANES*WIDTH-1:0] data_in,
    input  wire [         LB-1:0] amount,
    output wire [LANES*WIDTH-1:0] data_out
);

  localparam integer TOTAL = LANES * WIDTH;

  wire [TOTAL-1:0] stage_data[0:LB];

  assign stage_data[0] = data_in;

  // Word k of data_in lands on word (k + amount) mod LANES
  genvar s;
  generate
    for (s = 0; s < LB; s = s + 1) begin : g_stage
      localparam integer SHIFT = (1 << s) * WIDTH;
      assign stage_data[s+1] = amount[s] ?
          {stage_data[s][TOTAL-SHIFT-1:0], stage_data[s][TOTAL-1-:SHIFT]} : stage_data[s];
    end
  endgenerate

  assign data_out = stage_data[LB];

endmodule
