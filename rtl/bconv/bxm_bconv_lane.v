// ============================================================================
// bxm_bconv_lane.v : multiply, split lazy accumulate and Barrett lane
// ============================================================================
module bxm_bconv_lane #(
    parameter MW = 36
) (
    input  wire            clk,
    input  wire            rst,
    // Product
    input  wire            mul_valid,
    input  wire [  MW-1:0] mul_a,
    input  wire [  MW-1:0] mul_b,
    // Accumulate, four cycles after the product inputs
    input  wire            acc_valid,
    input  wire            acc_first,
    input  wire [  MW-1:0] acc_addend,
    // Reduction, six cycles after the product inputs, constants a cycle ahead
    input  wire            red_valid,
    input  wire [  MW+4:0] red_mu,
    input  wire [  MW-1:0] red_p,
    // Results
    output wire [2*MW+3:0] sum,
    output wire [  MW-1:0] out_r
);

  localparam integer PW = 2 * MW;
  localparam integer XW = 2 * MW + 4;
  localparam integer LO_W = MW + 2;
  localparam integer HI_W = XW - LO_W;

  wire            product_valid;
  wire [  PW-1:0] product;

  reg  [  LO_W:0] acc_lo_reg;
  reg  [HI_W-1:0] acc_hi_reg;
  reg  [  XW-1:0] sum_reg;
  reg  [  MW+4:0] mu_reg;
  reg  [  MW-1:0] p_reg;

  // Product
  bxm_mul #(
      .MW(MW)
  ) u_mul (
      .clk        (clk),
      .rst        (rst),
      .en         (1'b1),
      .in_valid   (mul_valid),
      .in_a       (mul_a),
      .in_b       (mul_b),
      .out_valid  (product_valid),
      .out_product(product)
  );

  // Split accumulate
  // The carry out of the low half is added into the high half one term
  // later, so each half is one add of about MW + 2 bits.
  wire [LO_W-1:0] product_lo = product[LO_W-1:0];
  wire [HI_W-1:0] product_hi = {{(HI_W - PW + LO_W) {1'b0}}, product[PW-1:LO_W]};
  wire [LO_W-1:0] base_lo = acc_first ? {2'b00, acc_addend} : acc_lo_reg[LO_W-1:0];
  wire [HI_W-1:0] base_hi = acc_first ? {HI_W{1'b0}} : acc_hi_reg;
  wire            base_carry = !acc_first && acc_lo_reg[LO_W];

  always @(posedge clk) begin
    if (acc_valid) begin
      acc_lo_reg <= {1'b0, base_lo} + {1'b0, product_lo};
      acc_hi_reg <= base_hi + product_hi + {{(HI_W - 1) {1'b0}}, base_carry};
    end
  end

  // Carry fold
  always @(posedge clk) begin
    sum_reg <= {acc_hi_reg + {{(HI_W - 1) {1'b0}}, acc_lo_reg[LO_W]}, acc_lo_reg[LO_W-1:0]};
  end

  // Reduction constants
  // The modulus and mu arrive through a buffer tree that spans the lane
  // array, so each lane registers its own copy before the reducer uses it.
  always @(posedge clk) begin
    mu_reg <= red_mu;
    p_reg  <= red_p;
  end

  // Reduction
  // The controller times every result, so the reducer's valid is left open.
  /* verilator lint_off PINCONNECTEMPTY */
  bxm_barrett #(
      .MW(MW)
  ) u_barrett (
      .clk      (clk),
      .rst      (rst),
      .en       (1'b1),
      .p        (p_reg),
      .mu       (mu_reg),
      .in_valid (red_valid),
      .in_x     (sum_reg),
      .out_valid(),
      .out_r    (out_r)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign sum = sum_reg;

  // The product flag is likewise unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = product_valid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
