// ============================================================================
// bxm_mmul_lane.v : multiply, lazy accumulate and Barrett lane
// ============================================================================
module bxm_mmul_lane #(
    parameter MW = 36
) (
    input  wire          clk,
    input  wire          rst,
    input  wire [MW-1:0] p,
    input  wire [MW+4:0] mu,
    input  wire          in_valid,
    input  wire [MW-1:0] in_x,
    input  wire [MW-1:0] in_y,
    input  wire          in_first,
    input  wire          in_last,
    input  wire          in_sel,
    output wire          out_valid,
    output wire [MW-1:0] out_r
);

  localparam integer PW = 2 * MW;
  localparam integer XW = 2 * MW + 4;

  localparam integer MUL_LAT = 4;

  wire               product_valid;
  wire [     PW-1:0] product;

  reg  [MUL_LAT-1:0] first_pipe_reg;
  reg  [MUL_LAT-1:0] last_pipe_reg;
  reg  [MUL_LAT-1:0] sel_pipe_reg;

  reg  [     XW-1:0] acc0_reg;
  reg  [     XW-1:0] acc1_reg;
  reg  [     XW-1:0] sum_reg;
  reg                sum_valid_reg;

  wire               acc_first = first_pipe_reg[MUL_LAT-1];
  wire               acc_last = last_pipe_reg[MUL_LAT-1];
  wire               acc_sel = sel_pipe_reg[MUL_LAT-1];
  wire [     XW-1:0] acc_old = acc_sel ? acc1_reg : acc0_reg;
  wire [     XW-1:0] acc_new = (acc_first ? {XW{1'b0}} : acc_old) + {4'b0000, product};

  // Product
  bxm_mul #(
      .MW(MW)
  ) u_mul (
      .clk        (clk),
      .rst        (rst),
      .en         (1'b1),
      .in_valid   (in_valid),
      .in_a       (in_x),
      .in_b       (in_y),
      .out_valid  (product_valid),
      .out_product(product)
  );

  // Term flags, aligned with the product
  always @(posedge clk) begin
    first_pipe_reg <= {first_pipe_reg[MUL_LAT-2:0], in_first};
    last_pipe_reg  <= {last_pipe_reg[MUL_LAT-2:0], in_last};
    sel_pipe_reg   <= {sel_pipe_reg[MUL_LAT-2:0], in_sel};
  end

  // Lazy accumulate, the sum of at most sixteen terms stays below 2^(2MW+4)
  always @(posedge clk) begin
    if (rst) begin
      sum_valid_reg <= 1'b0;
    end else begin
      sum_valid_reg <= product_valid && acc_last;
    end
  end

  always @(posedge clk) begin
    if (product_valid) begin
      if (acc_sel) begin
        acc1_reg <= acc_new;
      end else begin
        acc0_reg <= acc_new;
      end
      sum_reg <= acc_new;
    end
  end

  // Reduction
  bxm_barrett #(
      .MW(MW)
  ) u_barrett (
      .clk      (clk),
      .rst      (rst),
      .en       (1'b1),
      .p        (p),
      .mu       (mu),
      .in_valid (sum_valid_reg),
      .in_x     (sum_reg),
      .out_valid(out_valid),
      .out_r    (out_r)
  );

endmodule
