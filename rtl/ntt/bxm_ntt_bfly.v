// ============================================================================
// bxm_ntt_bfly.v : Cooley-Tukey, Gentleman-Sande and scale butterfly lane
// ============================================================================
module bxm_ntt_bfly #(
    parameter MW = 36
) (
    input  wire          clk,
    input  wire          rst,
    input  wire [MW-1:0] p,
    input  wire [MW+4:0] mu,
    input  wire          in_valid,
    input  wire [   1:0] in_mode,
    input  wire [MW-1:0] in_x,
    input  wire [MW-1:0] in_y,
    input  wire [MW-1:0] in_w,
    output wire [MW-1:0] out_u,
    output wire [MW-1:0] out_v
);

  localparam [1:0] MODE_CT = 2'd0;
  localparam [1:0] MODE_GS = 2'd1;

  // The product takes its operands straight from the select below, so the
  // multiply and reduction are one stage shorter than a plain bxm_mulred
  localparam integer MUL_LAT = 7;

  // Input stage
  // The operands arrive through the buffer RAM and the lane routing, so
  // they are registered before the modular add and subtract.
  reg  [MW-1:0] x_reg;
  reg  [MW-1:0] y_reg;
  reg  [MW-1:0] w_reg;
  reg  [   1:0] mode_reg;

  always @(posedge clk) begin
    x_reg    <= in_x;
    y_reg    <= in_y;
    w_reg    <= in_w;
    mode_reg <= in_mode;
  end

  // Sum and difference
  reg  [MW-1:0] x_pre_reg;
  reg  [MW-1:0] y_pre_reg;
  reg  [MW-1:0] w_pre_reg;
  reg  [   1:0] mode_pre_reg;
  wire [MW-1:0] sum;
  wire [MW-1:0] difference;
  wire          unused_add_valid;
  wire          unused_sub_valid;

  bxm_modadd #(
      .MW(MW)
  ) u_pre_add (
      .clk      (clk),
      .rst      (rst),
      .en       (1'b1),
      .p        (p),
      .in_valid (1'b0),
      .in_a     (x_reg),
      .in_b     (y_reg),
      .out_valid(unused_add_valid),
      .out_r    (sum)
  );

  bxm_modsub #(
      .MW(MW)
  ) u_pre_sub (
      .clk      (clk),
      .rst      (rst),
      .en       (1'b1),
      .p        (p),
      .in_valid (1'b0),
      .in_a     (x_reg),
      .in_b     (y_reg),
      .out_valid(unused_sub_valid),
      .out_r    (difference)
  );

  always @(posedge clk) begin
    x_pre_reg    <= x_reg;
    y_pre_reg    <= y_reg;
    w_pre_reg    <= w_reg;
    mode_pre_reg <= mode_reg;
  end

  // Product and the operand that bypasses it
  wire [MW-1:0] mul_in = (mode_pre_reg == MODE_CT) ? y_pre_reg :
                         (mode_pre_reg == MODE_GS) ? difference : x_pre_reg;
  wire [MW-1:0] keep_in = (mode_pre_reg == MODE_CT) ? x_pre_reg : sum;
  wire [MW-1:0] product;
  wire unused_product_valid;

  reg [MW-1:0] keep_pipe_reg[0:MUL_LAT-1];
  reg [1:0] mode_pipe_reg[0:MUL_LAT-1];

  integer stage;

  bxm_mulred #(
      .MW    (MW),
      .IN_REG(0)
  ) u_mulred (
      .clk      (clk),
      .rst      (rst),
      .en       (1'b1),
      .p        (p),
      .mu       (mu),
      .in_valid (1'b0),
      .in_a     (mul_in),
      .in_b     (w_pre_reg),
      .out_valid(unused_product_valid),
      .out_r    (product)
  );

  always @(posedge clk) begin
    keep_pipe_reg[0] <= keep_in;
    mode_pipe_reg[0] <= mode_pre_reg;
    for (stage = 1; stage < MUL_LAT; stage = stage + 1) begin
      keep_pipe_reg[stage] <= keep_pipe_reg[stage-1];
      mode_pipe_reg[stage] <= mode_pipe_reg[stage-1];
    end
  end

  // Output stage
  wire [MW-1:0] keep_out = keep_pipe_reg[MUL_LAT-1];
  wire [   1:0] mode_out = mode_pipe_reg[MUL_LAT-1];
  wire [MW-1:0] post_sum;
  wire [MW-1:0] post_difference;
  wire          unused_post_add_valid;
  wire          unused_post_sub_valid;
  reg  [MW-1:0] keep_last_reg;
  reg  [MW-1:0] product_last_reg;
  reg  [   1:0] mode_last_reg;

  bxm_modadd #(
      .MW(MW)
  ) u_post_add (
      .clk      (clk),
      .rst      (rst),
      .en       (1'b1),
      .p        (p),
      .in_valid (1'b0),
      .in_a     (keep_out),
      .in_b     (product),
      .out_valid(unused_post_add_valid),
      .out_r    (post_sum)
  );

  bxm_modsub #(
      .MW(MW)
  ) u_post_sub (
      .clk      (clk),
      .rst      (rst),
      .en       (1'b1),
      .p        (p),
      .in_valid (1'b0),
      .in_a     (keep_out),
      .in_b     (product),
      .out_valid(unused_post_sub_valid),
      .out_r    (post_difference)
  );

  always @(posedge clk) begin
    keep_last_reg    <= keep_out;
    product_last_reg <= product;
    mode_last_reg    <= mode_out;
  end

  // Scale mode returns the plain product on u
  assign out_u = (mode_last_reg == MODE_CT) ? post_sum :
                 (mode_last_reg == MODE_GS) ? keep_last_reg : product_last_reg;
  assign out_v = (mode_last_reg == MODE_CT) ? post_difference : product_last_reg;

  // Valid flags of the shared primitives are not needed, the caller tracks timing
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, in_valid, unused_add_valid, unused_sub_valid, unused_product_valid,
                     unused_post_add_valid, unused_post_sub_valid};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
