// ============================================================================
// bxm_mul.v : pipelined MW x MW product in three or four stages
// ============================================================================
module bxm_mul #(
    parameter MW     = 36,
    parameter IN_REG = 1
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
  localparam integer LAT = 3 + IN_REG;

  reg  [   LAT-1:0] valid_reg;

  wire [    MW-1:0] operand_a;
  wire [    MW-1:0] operand_b;

  reg  [2*LO_W-1:0] pp_ll_reg;
  reg  [    MW-1:0] pp_lh_reg;
  reg  [    MW-1:0] pp_hl_reg;
  reg  [2*HI_W-1:0] pp_hh_reg;

  reg  [    MW-1:0] low_reg;
  reg               low_carry_reg;
  reg  [    MW-1:0] sum_high_reg;
  reg  [    MW-1:0] carry_high_reg;

  reg  [    PW-1:0] product_reg;

  wire [  LO_W-1:0] a_lo = operand_a[LO_W-1:0];
  wire [  HI_W-1:0] a_hi = operand_a[MW-1:LO_W];
  wire [  LO_W-1:0] b_lo = operand_b[LO_W-1:0];
  wire [  HI_W-1:0] b_hi = operand_b[MW-1:LO_W];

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
      valid_reg <= {LAT{1'b0}};
    end else if (en) begin
      valid_reg <= {valid_reg[LAT-2:0], in_valid};
    end
  end

  // Operand registers, left out where the caller feeds the product from
  // its own registers through a short select
  generate
    if (IN_REG != 0) begin : g_in_reg
      reg [MW-1:0] a_in_reg;
      reg [MW-1:0] b_in_reg;

      always @(posedge clk) begin
        if (en) begin
          a_in_reg <= in_a;
          b_in_reg <= in_b;
        end
      end

      assign operand_a = a_in_reg;
      assign operand_b = b_in_reg;
    end else begin : g_no_in_reg
      assign operand_a = in_a;
      assign operand_b = in_b;
    end
  endgenerate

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

  assign out_valid   = valid_reg[LAT-1];
  assign out_product = product_reg;

endmodule
