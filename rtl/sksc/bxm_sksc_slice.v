// ============================================================================
// bxm_sksc_slice.v : one MAC lane with its v and gamma registers
// ============================================================================
module bxm_sksc_slice #(
    parameter MW = 36
) (
    input  wire          clk,
    input  wire          rst,
    // Operand select, issue stage plus one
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
    input  wire [MW-1:0] addend,
    // Lane timing
    input  wire          mul_valid,
    input  wire          acc_valid,
    input  wire          acc_first,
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

  reg  [   MW-1:0] v_reg        [0:2*SLOTS-1];
  reg  [   MW-1:0] gamma_reg    [  0:SLOTS-1];
  reg  [SLOTS-1:0] negative_reg;
  reg  [   MW-1:0] operand_a;
  reg  [   MW-1:0] lane_b;
  wire [   XW-1:0] sum;

  // Operands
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

  bxm_bconv_lane #(
      .MW(MW)
  ) u_lane (
      .clk       (clk),
      .rst       (rst),
      .mul_valid (mul_valid),
      .mul_a     (operand_a),
      .mul_b     (lane_b),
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
  wire [  MW:0] twice = {out_r, 1'b0};
  wire          above = (twice > {1'b0, msk});
  wire [MW-1:0] flipped = msk - out_r;

  always @(posedge clk) begin
    if (v_write) v_reg[{write_buf, write_slot}] <= out_r;
    if (gamma_write) begin
      gamma_reg[write_slot]    <= above ? flipped : out_r;
      negative_reg[write_slot] <= above;
    end
  end

  // Every sum here is reduced
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_sum = &{1'b0, sum};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
