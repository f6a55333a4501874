// ============================================================================
// bxm_ntt_lanes.v : NTT butterfly lanes with fixed operand wiring
// ============================================================================
`include "bxm_defs.vh"

module bxm_ntt_lanes #(
    parameter LANES = 64
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire [      `BXM_MW-1:0] p,
    input  wire [      `BXM_MW+4:0] mu,
    // Operand rows and twiddles of a beat
    input  wire                     read_valid,
    input  wire [              1:0] read_mode,
    input  wire                     read_narrow,
    input  wire [LANES*`BXM_MW-1:0] read_data_a,
    input  wire [LANES*`BXM_MW-1:0] read_data_b,
    input  wire [LANES*`BXM_MW-1:0] twiddle,
    // Result rows of the beat leaving the butterflies
    input  wire [              1:0] write_mode,
    input  wire                     write_narrow,
    output wire [LANES*`BXM_MW-1:0] write_data_a,
    output wire [LANES*`BXM_MW-1:0] write_data_b
);

  localparam integer MW = `BXM_MW;
  localparam integer HALF = LANES / 2;
  localparam integer LOG_LANES = $clog2(LANES);
  localparam integer LOG_BEAT = LOG_LANES + 1;

  `include "bxm_ntt_defs.vh"

  // --------------------------------------------------------------------------
  // Beat patterns
  // --------------------------------------------------------------------------
  // Every stage reads the pair (k, k + E/2) and writes the pair (2k, 2k + 1),
  // so operands and results move between lanes in one of three fixed
  // patterns. A split beat holds two groups of E = LANES, the lower half of
  // the lanes on row a and the upper half on row b. A pair beat takes
  // neighbouring slots, the lower half of the lanes from row a. Every other
  // beat keeps lane order. Groups below LANES do not occur.
  wire read_pairs = (read_mode == MODE_GS);
  wire read_split = (read_mode == MODE_CT) && read_narrow;

  wire write_pairs = (write_mode == MODE_CT);
  wire write_split = (write_mode == MODE_GS) && write_narrow;

  // --------------------------------------------------------------------------
  // Operand select and butterflies
  // --------------------------------------------------------------------------
  wire [MW-1:0] lane_u[0:LANES-1];
  wire [MW-1:0] lane_v[0:LANES-1];

  genvar lane;
  genvar slot;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [0:0] LOW = (lane < HALF);
      localparam integer SPLIT_X = LOW ? lane : lane - HALF;
      localparam integer SPLIT_Y = LOW ? lane + HALF : lane;
      localparam integer PAIR = (2 * lane) % LANES;

      wire [MW-1:0] split_x = LOW ? read_data_a[SPLIT_X*MW+:MW] : read_data_b[SPLIT_X*MW+:MW];
      wire [MW-1:0] split_y = LOW ? read_data_a[SPLIT_Y*MW+:MW] : read_data_b[SPLIT_Y*MW+:MW];
      wire [MW-1:0] pair_x = LOW ? read_data_a[PAIR*MW+:MW] : read_data_b[PAIR*MW+:MW];
      wire [MW-1:0] pair_y = LOW ? read_data_a[(PAIR+1)*MW+:MW] : read_data_b[(PAIR+1)*MW+:MW];

      wire [MW-1:0] x_word = read_pairs ? pair_x : read_split ? split_x : read_data_a[lane*MW+:MW];
      wire [MW-1:0] y_word = read_pairs ? pair_y : read_split ? split_y : read_data_b[lane*MW+:MW];

      bxm_ntt_bfly #(
          .MW(MW)
      ) u_bfly (
          .clk     (clk),
          .rst     (rst),
          .p       (p),
          .mu      (mu),
          .in_valid(read_valid),
          .in_mode (read_mode),
          .in_x    (x_word),
          .in_y    (y_word),
          .in_w    (twiddle[lane*MW+:MW]),
          .out_u   (lane_u[lane]),
          .out_v   (lane_v[lane])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Result rows
  // --------------------------------------------------------------------------
  generate
    for (slot = 0; slot < LANES; slot = slot + 1) begin : g_slot
      localparam [0:0] EVEN = (slot % 2 == 0);
      localparam [0:0] LOW = (slot < HALF);
      localparam integer PAIR_LANE = slot / 2;
      localparam integer SPLIT_A = LOW ? slot : slot - HALF;
      localparam integer SPLIT_B = LOW ? slot + HALF : slot;

      wire [MW-1:0] pair_a = EVEN ? lane_u[PAIR_LANE] : lane_v[PAIR_LANE];
      wire [MW-1:0] pair_b = EVEN ? lane_u[HALF+PAIR_LANE] : lane_v[HALF+PAIR_LANE];
      wire [MW-1:0] split_a = LOW ? lane_u[SPLIT_A] : lane_v[SPLIT_A];
      wire [MW-1:0] split_b = LOW ? lane_u[SPLIT_B] : lane_v[SPLIT_B];

      assign write_data_a[slot*MW+:MW] = write_pairs ? pair_a : write_split ? split_a : lane_u[slot];
      assign write_data_b[slot*MW+:MW] = write_pairs ? pair_b : write_split ? split_b : lane_v[slot];
    end
  endgenerate

  /* verilator lint_off UNUSEDPARAM */
  wire unused_ok = &{1'b0, MODE_SCALE};
  /* verilator lint_on UNUSEDPARAM */

endmodule
