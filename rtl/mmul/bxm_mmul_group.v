// ============================================================================
// bxm_mmul_group.v : lane group registers and operand selects
// ============================================================================
`include "bxm_defs.vh"

module bxm_mmul_group #(
    parameter LANES = 4,
    parameter MW    = 36
) (
    input  wire                clk,
    input  wire                rst,
    // Term step
    input  wire                term_fire,
    input  wire [         3:0] op,
    input  wire [         2:0] term_step_next,
    input  wire                step_first,
    input  wire                step_last,
    input  wire                step_sel,
    // Constants
    input  wire [      MW-1:0] p,
    input  wire [      MW+4:0] mu,
    input  wire [      MW-1:0] p_minus_one,
    input  wire [      MW-1:0] delta,
    // Operand rows of this group
    input  wire [LANES*MW-1:0] pop_row,
    input  wire [LANES*MW-1:0] stage0_row,
    input  wire [LANES*MW-1:0] stage1_row,
    input  wire [LANES*MW-1:0] stage2_row,
    input  wire [LANES*MW-1:0] stage3_row,
    input  wire [LANES*MW-1:0] key_row,
    // Lane pins
    output wire                lane_valid,
    output wire                lane_first,
    output wire                lane_last,
    output wire                lane_sel,
    output wire [      MW-1:0] lane_p,
    output wire [      MW+4:0] lane_mu,
    output wire [LANES*MW-1:0] lane_x,
    output wire [LANES*MW-1:0] lane_y
);

  // --------------------------------------------------------------------------
  // Operand selects
  // --------------------------------------------------------------------------
  localparam integer MUW = MW + 5;

  localparam [1:0] X_POP = 2'd0;
  localparam [1:0] X_S0 = 2'd1;
  localparam [1:0] X_S1 = 2'd2;

  localparam [2:0] Y_POP = 3'd0;
  localparam [2:0] Y_S2 = 3'd1;
  localparam [2:0] Y_S3 = 3'd2;
  localparam [2:0] Y_ONE = 3'd3;
  localparam [2:0] Y_PM1 = 3'd4;
  localparam [2:0] Y_DELTA = 3'd5;
  localparam [2:0] Y_KEY = 3'd6;

  function automatic [1:0] x_source;
    input [3:0] code;
    input [2:0] step;
    begin
      x_source = X_POP;
      case (code)
        `BXM_MMUL_MUL, `BXM_MMUL_KEYMAC: begin
          if (step != 3'd0) x_source = X_S0;
        end
        `BXM_MMUL_TENSOR: begin
          case (step)
            3'd2, 3'd4: x_source = X_S0;
            3'd3, 3'd5: x_source = X_S1;
            default:    x_source = X_POP;
          endcase
        end
        default: ;
      endcase
    end
  endfunction

  function automatic [2:0] y_source;
    input [3:0] code;
    input [2:0] step;
    begin
      y_source = Y_ONE;
      case (code)
        `BXM_MMUL_COPY:   ;
        `BXM_MMUL_MUL: begin
          if (step != 3'd0) y_source = Y_POP;
        end
        `BXM_MMUL_TENSOR: begin
          case (step)
            3'd2, 3'd4: y_source = Y_POP;
            3'd3:       y_source = Y_S2;
            3'd5:       y_source = Y_S3;
            default:    y_source = Y_ONE;
          endcase
        end
        `BXM_MMUL_KEYMAC: y_source = Y_KEY;
        `BXM_MMUL_SUB: begin
          if (step != 3'd0) y_source = Y_PM1;
        end
        `BXM_MMUL_PTADD: begin
          if (step != 3'd0) y_source = Y_DELTA;
        end
        default:          ;
      endcase
    end
  endfunction

  // --------------------------------------------------------------------------
  // Group registers
  // --------------------------------------------------------------------------
  // The selects are decoded from the next term step, so they stand ready in
  // the cycle that step fires. The constants are copied every cycle, which is
  // well ahead of the first term of a micro-op. Every group holds its own
  // copy, and keep stops synthesis from merging the equal copies.
  reg           valid_reg;
  reg           first_reg;
  reg           last_reg;
  reg           sel_reg;
  // Yosys takes the select registers for state registers, and its FSM
  // pass fails on them, so they are kept out of FSM extraction
  (* fsm_encoding = "none" *)
  reg [    1:0] x_select_reg;
  (* fsm_encoding = "none" *)
  reg [    2:0] y_select_reg;
  reg [ MW-1:0] p_copy_reg;
  reg [MUW-1:0] mu_copy_reg;
  reg [ MW-1:0] p_minus_one_copy_reg;
  reg [ MW-1:0] delta_copy_reg;

  (* keep *)
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= term_fire;
    end
  end

  (* keep *)
  always @(posedge clk) begin
    first_reg            <= step_first;
    last_reg             <= step_last;
    sel_reg              <= step_sel;
    x_select_reg         <= x_source(op, term_step_next);
    y_select_reg         <= y_source(op, term_step_next);
    p_copy_reg           <= p;
    mu_copy_reg          <= mu;
    p_minus_one_copy_reg <= p_minus_one;
    delta_copy_reg       <= delta;
  end

  assign lane_valid = valid_reg;
  assign lane_first = first_reg;
  assign lane_last  = last_reg;
  assign lane_sel   = sel_reg;
  assign lane_p     = p_copy_reg;
  assign lane_mu    = mu_copy_reg;

  // --------------------------------------------------------------------------
  // Lane operands
  // --------------------------------------------------------------------------
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [MW-1:0] pop_word = pop_row[lane*MW+:MW];
      reg  [MW-1:0] x_reg;
      reg  [MW-1:0] y_reg;

      always @(posedge clk) begin
        case (x_select_reg)
          X_S0:    x_reg <= stage0_row[lane*MW+:MW];
          X_S1:    x_reg <= stage1_row[lane*MW+:MW];
          default: x_reg <= pop_word;
        endcase
        case (y_select_reg)
          Y_POP:   y_reg <= pop_word;
          Y_S2:    y_reg <= stage2_row[lane*MW+:MW];
          Y_S3:    y_reg <= stage3_row[lane*MW+:MW];
          Y_PM1:   y_reg <= p_minus_one_copy_reg;
          Y_DELTA: y_reg <= delta_copy_reg;
          Y_KEY:   y_reg <= key_row[lane*MW+:MW];
          default: y_reg <= {{(MW - 1) {1'b0}}, 1'b1};
        endcase
      end

      assign lane_x[lane*MW+:MW] = x_reg;
      assign lane_y[lane*MW+:MW] = y_reg;
    end
  endgenerate

endmodule
