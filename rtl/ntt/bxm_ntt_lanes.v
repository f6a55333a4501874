// ============================================================================
// bxm_ntt_lanes.v : NTT butterfly lanes with operand and result routing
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
    input  wire [              4:0] read_index,
    input  wire [              1:0] read_mode,
    input  wire [              2:0] read_loge,
    input  wire [LANES*`BXM_MW-1:0] read_data_a,
    input  wire [LANES*`BXM_MW-1:0] read_data_b,
    input  wire [LANES*`BXM_MW-1:0] twiddle,
    // Result rows of the beat leaving the butterflies
    input  wire [              4:0] write_index,
    input  wire [              1:0] write_mode,
    input  wire [              2:0] write_loge,
    input  wire [              4:0] write_row_a,
    output wire [LANES*`BXM_MW-1:0] write_data_a,
    output wire [LANES*`BXM_MW-1:0] write_data_b
);

  localparam integer MW = `BXM_MW;
  localparam integer LOG_LANES = $clog2(LANES);
  localparam integer LOG_BEAT = LOG_LANES + 1;
  localparam integer LOG_BUF = LOG_BEAT + 4;

  `include "bxm_ntt_defs.vh"

  wire [4:0] read_half_row = half_row(read_index, read_loge);
  wire [4:0] read_row_a = (read_mode == MODE_CT) ? read_half_row :
                          (read_mode == MODE_GS) ? {read_index[3:0], 1'b0} : read_index;

  // --------------------------------------------------------------------------
  // Operand select and butterflies
  // --------------------------------------------------------------------------
  wire [MW-1:0] lane_u[0:LANES-1];
  wire [MW-1:0] lane_v[0:LANES-1];

  genvar lane;
  genvar slot;
  genvar bit_index;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [LOG_BUF-1:0] x_position = element(
          read_index, read_loge, lane, (read_mode == MODE_GS) ? 2'd2 : 2'd0
      );
      wire [LOG_BUF-1:0] y_position = element(
          read_index, read_loge, lane, (read_mode == MODE_GS) ? 2'd3 : 2'd1
      );
      wire [LOG_LANES-1:0] x_offset = x_position[LOG_LANES-1:0];
      wire [LOG_LANES-1:0] y_offset = y_position[LOG_LANES-1:0];
      wire x_from_a = (x_position[LOG_BUF-1:LOG_LANES] == read_row_a);
      wire y_from_a = (y_position[LOG_BUF-1:LOG_LANES] == read_row_a);
      wire [MW-1:0] x_word = (read_mode == MODE_SCALE) ? read_data_a[lane*MW+:MW] :
                             x_from_a ? read_data_a[x_offset*MW+:MW] : read_data_b[x_offset*MW+:MW];
      wire [MW-1:0] y_word = y_from_a ? read_data_a[y_offset*MW+:MW] : read_data_b[y_offset*MW+:MW];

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
  // Every result of a beat lands in its own slot of row a or row b, so each
  // slot is an AND-OR over the results aimed at it. A chain of indexed writes
  // would be as deep as the 2 LANES results and cannot close at 400 MHz.
  wire write_scale = (write_mode == MODE_SCALE);

  wire [LOG_LANES-1:0] u_slot[0:LANES-1];
  wire [LOG_LANES-1:0] v_slot[0:LANES-1];
  wire [LANES-1:0] u_in_a;
  wire [LANES-1:0] v_in_a;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_target
      localparam [LOG_LANES-1:0] LANE_SLOT = lane;

      wire [LOG_BUF-1:0] u_position = element(
          write_index, write_loge, lane, (write_mode == MODE_GS) ? 2'd0 : 2'd2
      );
      wire [LOG_BUF-1:0] v_position = element(
          write_index, write_loge, lane, (write_mode == MODE_GS) ? 2'd1 : 2'd3
      );

      // Scale beats keep every result in its own lane of row a
      assign u_slot[lane] = write_scale ? LANE_SLOT : u_position[LOG_LANES-1:0];
      assign v_slot[lane] = v_position[LOG_LANES-1:0];
      assign u_in_a[lane] = write_scale || (u_position[LOG_BUF-1:LOG_LANES] == write_row_a);
      assign v_in_a[lane] = (v_position[LOG_BUF-1:LOG_LANES] == write_row_a);
    end

    // Result bits by position, u of every lane then v of every lane
    for (bit_index = 0; bit_index < MW; bit_index = bit_index + 1) begin : g_column
      wire [2*LANES-1:0] column;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_bit
        assign column[lane]       = lane_u[lane][bit_index];
        assign column[LANES+lane] = lane_v[lane][bit_index];
      end
    end

    // Slot selects
    for (slot = 0; slot < LANES; slot = slot + 1) begin : g_slot
      localparam [LOG_LANES-1:0] SLOT_INDEX = slot;

      wire [2*LANES-1:0] hit_a;
      wire [2*LANES-1:0] hit_b;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_hit
        wire u_here = (u_slot[lane] == SLOT_INDEX);
        wire v_here = !write_scale && (v_slot[lane] == SLOT_INDEX);

        assign hit_a[lane]       = u_here && u_in_a[lane];
        assign hit_b[lane]       = u_here && !u_in_a[lane];
        assign hit_a[LANES+lane] = v_here && v_in_a[lane];
        assign hit_b[LANES+lane] = v_here && !v_in_a[lane];
      end

      for (bit_index = 0; bit_index < MW; bit_index = bit_index + 1) begin : g_bit
        assign write_data_a[slot*MW+bit_index] = |(hit_a & g_column[bit_index].column);
        assign write_data_b[slot*MW+bit_index] = |(hit_b & g_column[bit_index].column);
      end
    end
  endgenerate

endmodule
