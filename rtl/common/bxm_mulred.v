// ============================================================================
// bxm_mulred.v : modular multiply, product then four-stage Barrett
// ============================================================================
module bxm_mulred #(
    parameter MW     = 36,
    parameter IN_REG = 1
) (
    input  wire          clk,
    input  wire          rst,
    input  wire          en,
    input  wire [MW-1:0] p,
    input  wire [MW+4:0] mu,
    input  wire          in_valid,
    input  wire [MW-1:0] in_a,
    input  wire [MW-1:0] in_b,
    output wire          out_valid,
    output wire [MW-1:0] out_r
);

  wire            product_valid;
  wire [2*MW-1:0] product;

  bxm_mul #(
      .MW    (MW),
      .IN_REG(IN_REG)
  ) u_mul (
      .clk        (clk),
      .rst        (rst),
      .en         (en),
      .in_valid   (in_valid),
      .in_a       (in_a),
      .in_b       (in_b),
      .out_valid  (product_valid),
      .out_product(product)
  );

  bxm_barrett #(
      .MW(MW)
  ) u_barrett (
      .clk      (clk),
      .rst      (rst),
      .en       (en),
      .p        (p),
      .mu       (mu),
      .in_valid (product_valid),
      .in_x     ({4'b0000, product}),
      .out_valid(out_valid),
      .out_r    (out_r)
  );

endmodule
