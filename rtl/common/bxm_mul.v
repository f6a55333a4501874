// ============================================================================
// bxm_mul.v : pipelined MW x MW product in four stages
// ============================================================================
module bxm_mul #(
    parameter MW = 36
) (
    input  wire            clk,
    input  wire            rst,
    input  wire            en,
    input  wire            in_valid,
    input  wire [  MW-1:0] in_a,
    input  wire [  MW-1:0] in_b,
    output wire            out_valid,
    output wire [2*MW-1:0] out_product
);

  localparam integer LO_W = (MW + 1) / 2;
  localparam integer HI_W = MW - LO_W;
  localparam integer PW = 2 * MW;

  reg  [       3:0] valid_reg;

  reg  [    MW-1:0] a_reg;
  reg  [    MW-1:0] b_reg;

  reg  [2*LO_W-1:0] pp_ll_reg;
  reg  [    MW-1:0] pp_lh_reg;
  reg  [    MW-1:0] pp_hl_reg;
  reg  [2*HI_W-1:0] pp_hh_reg;

  reg  [    MW-1:0] low_reg;
  reg               low_carry_reg;
  reg  [    MW-1:0] sum_high_reg;
  reg  [    MW-1:0] carry_high_reg;

  reg  [    PW-1:0] product_reg;

  wire [  LO_W-1:0] a_lo = a_reg[LO_W-1:0];
  wire [  HI_W-1:0] a_hi = a_reg[MW-1:LO_W];
  wire [  LO_W-1:0] b_lo = b_reg[LO_W-1:0];
  wire [  HI_W-1:0] b_hi = b_reg[MW-1:LO_W];

  // Three partial-product rows in carry-save form
  wire [    PW-1:0] row_outer = {pp_hh_reg, pp_ll_reg};
  wire [    PW-1:0] row_lh = {{HI_W{1'b0}}, pp_lh_reg, {LO_W{1'b0}}};
  wire [    PW-1:0] row_hl = {{HI_W{1'b0}}, pp_hl_reg, {LO_W{1'b0}}};
  wire [    PW-1:0] save_sum = row_outer ^ row_lh ^ row_hl;
  wire [    PW-1:0] save_majority = (row_outer & row_lh) | (row_outer & row_hl) | (row_lh & row_hl);
  wire [    PW-1:0] save_carry = {save_majority[PW-2:0], 1'b0};
  wire [      MW:0] low_sum = {1'b0, save_sum[MW-1:0]} + {1'b0, save_carry[MW-1:0]};

  // The product is below 2^PW, so the carry out of the top bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire              unused_top = save_majority[PW-1];
  /* verilator lint_on UNUSEDSIGNAL */

  // Valid pipeline
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 4'd0;
    end else if (en) begin
      valid_reg <= {valid_reg[2:0], in_valid};
    end
  end

  // Operand registers
  always @(posedge clk) begin
    if (en) begin
      a_reg <= in_a;
      b_reg <= in_b;
    end
  end

  // Partial products
  always @(posedge clk) begin
    if (en) begin
      pp_ll_reg <= a_lo * b_lo;
      pp_lh_reg <= a_lo * b_hi;
      pp_hl_reg <= a_hi * b_lo;
      pp_hh_reg <= a_hi * b_hi;
    end
  end

  // Low half and its carry
  always @(posedge clk) begin
    if (en) begin
      low_reg        <= low_sum[MW-1:0];
      low_carry_reg  <= low_sum[MW];
      sum_high_reg   <= save_sum[PW-1:MW];
      carry_high_reg <= save_carry[PW-1:MW];
    end
  end

  // High half
  always @(posedge clk) begin
    if (en) begin
      product_reg <= {sum_high_reg + carry_high_reg + {{(MW - 1) {1'b0}}, low_carry_reg}, low_reg};
    end
  end

  assign out_valid   = valid_reg[3];
  assign out_product = product_reg;

endmodule
