// ============================================================================
// bxm_sksc_slice.v : one MAC lane with its v and gamma registers
// ============================================================================
module bxm_sksc_slice #(
    parameter MW = 36
) (
    input  wire          clk,
    input  wire          rst,
    // Operand select, issue stage plus two
    input  wire          src_x,
    input  wire          src_y,
    input  wire          src_v,
    input  wire          src_w,
    input  wire [   2:0] src_slot,
    input  wire          src_buf,
    input  wire [MW-1:0] x_data,
    input  wire [MW-1:0] y_data,
    input  wire [MW-1:0] w_data,
    input  wire [MW-1:0] operand_b,
    input  wire [MW-1:0] operand_alt,
    // Lane inputs, issue stage plus three on
    input  wire          mul_valid,
    input  wire          acc_valid,
    input  wire          acc_first,
    input  wire [MW-1:0] addend,
    input  wire          red_valid,
    input  wire [MW+4:0] red_mu,
    input  wire [MW-1:0] red_p,
    // Register writes
    input  wire [MW-1:0] msk,
    input  wire          v_write,
    input  wire          gamma_write,
    input  wire [   2:0] write_slot,
    input  wire          write_buf,
    output wire [MW-1:0] out_r
);

  localparam integer SLOTS = 8;
  localparam integer XW = 2 * MW + 4;

  reg  [   MW-1:0] v_reg           [0:2*SLOTS-1];
  reg  [   MW-1:0] gamma_reg       [  0:SLOTS-1];
  reg  [SLOTS-1:0] negative_reg;
  reg  [   MW-1:0] operand_a;
  reg  [   MW-1:0] lane_b;
  reg  [   MW-1:0] operand_a_reg;
  reg  [   MW-1:0] lane_b_reg;
  reg              gamma_write_reg;
  reg  [      2:0] gamma_slot_reg;
  reg  [   MW-1:0] gamma_value_reg;
  wire [   XW-1:0] sum;

  // Operand select, registered ahead of the lane
  always @(*) begin
    lane_b = operand_b;
    if (src_x) begin
      operand_a = x_data;
    end else if (src_y) begin
      operand_a = y_data;
    end else if (src_v) begin
      operand_a = v_reg[{src_buf, src_slot}];
    end else if (src_w) begin
      operand_a = w_data;
    end else begin
      operand_a = gamma_reg[src_slot];
      if (negative_reg[src_slot]) lane_b = operand_alt;
    end
  end

  always @(posedge clk) begin
    operand_a_reg <= operand_a;
    lane_b_reg    <= lane_b;
  end

  bxm_bconv_lane #(
      .MW(MW)
  ) u_lane (
      .clk       (clk),
      .rst       (rst),
      .mul_valid (mul_valid),
      .mul_a     (operand_a_reg),
      .mul_b     (lane_b_reg),
      .acc_valid (acc_valid),
      .acc_first (acc_first),
      .acc_addend(addend),
      .red_valid (red_valid),
      .red_mu    (red_mu),
      .red_p     (red_p),
      .sum       (sum),
      .out_r     (out_r)
  );

  // Centred gamma, kept as a magnitude and the constant it takes
  // The lane result is registered before the compare and subtract, so the
  // lane output pin feeds a flop directly.
  always @(posedge clk) begin
    if (rst) begin
      gamma_write_reg <= 1'b0;
    end else begin
      gamma_write_reg <= gamma_write;
    end
  end

  always @(posedge clk) begin
    if (gamma_write) begin
      gamma_slot_reg  <= write_slot;
      gamma_value_reg <= out_r;
    end
  end

  wire [  MW:0] twice = {gamma_value_reg, 1'b0};
  wire          above = (twice > {1'b0, msk});
  wire [MW-1:0] flipped = msk - gamma_value_reg;

  always @(posedge clk) begin
    if (v_write) v_reg[{write_buf, write_slot}] <= out_r;
    if (gamma_write_reg) begin
      gamma_reg[gamma_slot_reg]    <= above ? flipped : gamma_value_reg;
      negative_reg[gamma_slot_reg] <= above;
    end
  end

  // Every sum here is reduced
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_sum = &{1'b0, sum};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
