// ============================================================================
// bxm_auto_net.v : bit slice of the automorphism butterfly network
// ============================================================================
module bxm_auto_net #(
    parameter LOG_A = 6,
    parameter WIDTH = 9
) (
    input  wire                                clk,
    input  wire                                full,
    input  wire                                load,
    input  wire [        (1<<LOG_A)*WIDTH-1:0] in_data,
    input  wire [(1<<(LOG_A-1))*(LOG_A+1)-1:0] in_v,
    output wire [        (1<<LOG_A)*WIDTH-1:0] out_data
);

  localparam integer A_MAX = 1 << LOG_A;
  localparam integer VW = LOG_A + 1;
  localparam integer SLICE_W = A_MAX * WIDTH;

  reg  [          SLICE_W-1:0] out_reg;
  wire [(LOG_A+1)*SLICE_W-1:0] level_data;

  always @(posedge clk) begin
    if (load) begin
      out_reg <= level_data[LOG_A*SLICE_W+:SLICE_W];
    end
  end

  // Level t settles bit s = LOG_A - 1 - t of the image index. A switch swaps
  // its pair when bit s of (g L + u) is set, L being the pair's low s bits,
  // which are still the source bits at that level.
  genvar level;
  genvar pair;
  generate
    for (level = 0; level < LOG_A; level = level + 1) begin : g_level
      localparam integer S = LOG_A - 1 - level;
      localparam integer DIST = 1 << S;
      wire [SLICE_W-1:0] level_in = level_data[level*SLICE_W+:SLICE_W];
      wire stage_on = (S < LOG_A - 1) || full;

      for (pair = 0; pair < A_MAX / 2; pair = pair + 1) begin : g_pair
        localparam integer LOW = pair % DIST;
        localparam integer LOWER = ((pair / DIST) * 2 * DIST) + LOW;
        localparam integer UPPER = LOWER + DIST;
        wire [VW-1:0] v = in_v[LOW*VW+:VW];
        wire swap = stage_on && v[S];
        assign level_data[(level+1)*SLICE_W+LOWER*WIDTH+:WIDTH] =
            swap ? level_in[UPPER*WIDTH+:WIDTH] : level_in[LOWER*WIDTH+:WIDTH];
        assign level_data[(level+1)*SLICE_W+UPPER*WIDTH+:WIDTH] =
            swap ? level_in[LOWER*WIDTH+:WIDTH] : level_in[UPPER*WIDTH+:WIDTH];
      end
    end
  endgenerate

  assign level_data[SLICE_W-1:0] = in_data;
  assign out_data = out_reg;

endmodule
