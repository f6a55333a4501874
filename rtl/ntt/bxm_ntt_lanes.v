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
    output reg  [LANES*`BXM_MW-1:0] write_data_a,
    output reg  [LANES*`BXM_MW-1:0] write_data_b
);

  localparam integer MW = `BXM_MW;
  localparam integer ROW_W = LANES * MW;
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
  integer               write_lane;
  reg     [LOG_BUF-1:0] u_position;
  reg     [LOG_BUF-1:0] v_position;

  always @(*) begin
    write_data_a = {ROW_W{1'b0}};
    write_data_b = {ROW_W{1'b0}};
    u_position   = {LOG_BUF{1'b0}};
    v_position   = {LOG_BUF{1'b0}};
    for (write_lane = 0; write_lane < LANES; write_lane = write_lane + 1) begin
      if (write_mode == MODE_SCALE) begin
        write_data_a[write_lane*MW+:MW] = lane_u[write_lane];
      end else begin
        u_position =
            element(write_index, write_loge, write_lane, (write_mode == MODE_GS) ? 2'd0 : 2'd2);
        v_position =
            element(write_index, write_loge, write_lane, (write_mode == MODE_GS) ? 2'd1 : 2'd3);
        if (u_position[LOG_BUF-1:LOG_LANES] == write_row_a) begin
          write_data_a[u_position[LOG_LANES-1:0]*MW+:MW] = lane_u[write_lane];
        end else begin
          write_data_b[u_position[LOG_LANES-1:0]*MW+:MW] = lane_u[write_lane];
        end
        if (v_position[LOG_BUF-1:LOG_LANES] == write_row_a) begin
          write_data_a[v_position[LOG_LANES-1:0]*MW+:MW] = lane_v[write_lane];
        end else begin
          write_data_b[v_position[LOG_LANES-1:0]*MW+:MW] = lane_v[write_lane];
        end
      end
    end
  end


endmodule
