// ============================================================================
// bxm_bconv_slice.v : one MAC lane with its overflow and z registers
// ============================================================================
module bxm_bconv_slice #(
    parameter MW = 36
) (
    input  wire          clk,
    input  wire          rst,
    // Operand select, issue stage plus one
    input  wire          src_x,
    input  wire          src_y,
    input  wire          src_r_pre,
    input  wire          src_r,
    input  wire [   2:0] src_slot,
    input  wire          src_buf,
    input  wire [MW-1:0] x_data,
    input  wire [MW-1:0] y_data,
    // Lane inputs, issue stage plus two on
    input  wire [MW-1:0] operand_b,
    input  wire          mul_valid,
    input  wire          acc_valid,
    input  wire          acc_first,
    input  wire          red_valid,
    input  wire [MW+4:0] red_mu,
    input  wire [MW-1:0] red_p,
    // Register writes
    input  wire          r_pre_write,
    input  wire          r_write,
    input  wire [   2:0] sum_slot,
    input  wire [MW-1:0] mt_mask,
    input  wire          z_write,
    input  wire [   2:0] z_slot,
    input  wire          z_buf,
    output wire [MW-1:0] out_r
);

  localparam integer SLOTS = 8;
  localparam integer XW = 2 * MW + 4;

  reg  [MW-1:0] r_pre_reg     [  0:SLOTS-1];
  reg  [MW-1:0] r_reg         [  0:SLOTS-1];
  reg  [MW-1:0] z_reg         [0:2*SLOTS-1];
  reg  [MW-1:0] operand_a;
  reg  [MW-1:0] operand_a_reg;
  wire [XW-1:0] sum;

  // Operand select, registered ahead of the lane
  always @(*) begin
    if (src_x) begin
      operand_a = x_data;
    end else if (src_y) begin
      operand_a = y_data;
    end else if (src_r_pre) begin
      operand_a = r_pre_reg[src_slot];
    end else if (src_r) begin
      operand_a = r_reg[src_slot];
    end else begin
      operand_a = z_reg[{src_buf, src_slot}];
    end
  end

  always @(posedge clk) begin
    operand_a_reg <= operand_a;
  end

  bxm_bconv_lane #(
      .MW(MW)
  ) u_lane (
      .clk       (clk),
      .rst       (rst),
      .mul_valid (mul_valid),
      .mul_a     (operand_a_reg),
      .mul_b     (operand_b),
      .acc_valid (acc_valid),
      .acc_first (acc_first),
      .acc_addend({MW{1'b0}}),
      .red_valid (red_valid),
      .red_mu    (red_mu),
      .red_p     (red_p),
      .sum       (sum),
      .out_r     (out_r)
  );

  // Overflow count r, kept modulo m~
  always @(posedge clk) begin
    if (r_pre_write) r_pre_reg[sum_slot] <= sum[MW-1:0] & mt_mask;
    if (r_write) r_reg[sum_slot] <= sum[MW-1:0] & mt_mask;
    if (z_write) z_reg[{z_buf, z_slot}] <= out_r;
  end

  // Only the low bits of the sum feed the m~ step
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_sum = &{1'b0, sum[XW-1:MW]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
