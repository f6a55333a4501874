// ============================================================================
// bxm_barrett.v : four-stage Barrett reduction below 2^(2MW+4)
// ============================================================================
module bxm_barrett #(
    parameter MW = 36
) (
    input  wire            clk,
    input  wire            rst,
    input  wire            en,
    input  wire [  MW-1:0] p,
    input  wire [  MW+4:0] mu,
    input  wire            in_valid,
    input  wire [2*MW+3:0] in_x,
    output wire            out_valid,
    output wire [  MW-1:0] out_r
);

  // mu = floor(2^(2MW+4) / p), qhat = ((x >> (MW-1)) mu) >> (MW+5)
  // mu is used in stage 1 and p in stages 3 and 4, so a value must see the
  // same p and mu throughout. A caller that switches modulus leaves a gap.
  localparam integer XW = 2 * MW + 4;
  localparam integer MUW = MW + 5;
  localparam integer SHIFT_IN = MW - 1;
  localparam integer SHIFT_OUT = MW + 5;
  localparam integer EW = 2 * MUW;

  // The remainder before correction is below 3p, so MW + 2 low bits suffice
  localparam integer RW = MW + 2;

  // Operand splits
  localparam integer H = (MUW + 1) / 2;
  localparam integer HH = MUW - H;
  localparam integer QL = (RW + 1) / 2;
  localparam integer QH = RW - QL;
  localparam integer PH = MW - QL;

  reg  [     3:0] valid_reg;

  // Stage 1 registers
  reg  [ 2*H-1:0] est_ll_reg;
  reg  [ MUW-1:0] est_lh_reg;
  reg  [ MUW-1:0] est_hl_reg;
  reg  [2*HH-1:0] est_hh_reg;
  reg  [  RW-1:0] x1_reg;

  // Stage 2 registers
  reg  [  RW-1:0] qhat_reg;
  reg  [  RW-1:0] x2_reg;

  // Stage 3 registers
  reg  [  RW-1:0] qp_ll_reg;
  reg  [  QH-1:0] qp_lh_reg;
  reg  [  QH-1:0] qp_hl_reg;
  reg  [  RW-1:0] x3_reg;

  // Stage 4 register
  reg  [  MW-1:0] r_reg;

  wire [ MUW-1:0] x_high = in_x[XW-1:SHIFT_IN];
  wire [   H-1:0] xh_lo = x_high[H-1:0];
  wire [  HH-1:0] xh_hi = x_high[MUW-1:H];
  wire [   H-1:0] mu_lo = mu[H-1:0];
  wire [  HH-1:0] mu_hi = mu[MUW-1:H];

  wire [  EW-1:0] est_outer = {est_hh_reg, est_ll_reg};
  wire [   MUW:0] est_middle = {1'b0, est_lh_reg} + {1'b0, est_hl_reg};
  // Only the quotient bits are kept, the rest feed carries
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  EW-1:0] estimate = est_outer + {{(HH - 1) {1'b0}}, est_middle, {H{1'b0}}};
  /* verilator lint_on UNUSEDSIGNAL */

  wire [  QL-1:0] q_lo = qhat_reg[QL-1:0];
  wire [  QH-1:0] q_hi = qhat_reg[RW-1:QL];
  wire [  QL-1:0] p_lo = p[QL-1:0];
  wire [  PH-1:0] p_hi = p[MW-1:QL];

  // The remainder is below 3p < 2^RW, so bit RW-1 of each candidate taken
  // modulo 2^RW is its sign. The three candidates are formed side by side.
  wire [  RW-1:0] qp_cross = {qp_lh_reg + qp_hl_reg, {QL{1'b0}}};
  wire [  MW-1:0] r0 = x3_reg[MW-1:0] - qp_ll_reg[MW-1:0] - qp_cross[MW-1:0];
  wire [  RW-1:0] r1 = x3_reg - qp_ll_reg - qp_cross - {2'b00, p};
  wire [  RW-1:0] r2 = x3_reg - qp_ll_reg - qp_cross - {1'b0, p, 1'b0};

  // Valid pipeline
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 4'd0;
    end else if (en) begin
      valid_reg <= {valid_reg[2:0], in_valid};
    end
  end

  // Quotient partial products
  always @(posedge clk) begin
    if (en) begin
      est_ll_reg <= xh_lo * mu_lo;
      est_lh_reg <= xh_lo * mu_hi;
      est_hl_reg <= xh_hi * mu_lo;
      est_hh_reg <= xh_hi * mu_hi;
      x1_reg     <= in_x[RW-1:0];
    end
  end

  // Quotient estimate
  always @(posedge clk) begin
    if (en) begin
      qhat_reg <= estimate[SHIFT_OUT+RW-1:SHIFT_OUT];
      x2_reg   <= x1_reg;
    end
  end

  // Low bits of qhat p
  always @(posedge clk) begin
    if (en) begin
      qp_ll_reg <= q_lo * p_lo;
      qp_lh_reg <= q_lo[QH-1:0] * p_hi;
      qp_hl_reg <= q_hi * p_lo[QH-1:0];
      x3_reg    <= x2_reg;
    end
  end

  // Remainder and two corrections
  always @(posedge clk) begin
    if (en) begin
      if (r1[RW-1]) begin
        r_reg <= r0;
      end else if (r2[RW-1]) begin
        r_reg <= r1[MW-1:0];
      end else begin
        r_reg <= r2[MW-1:0];
      end
    end
  end

  assign out_valid = valid_reg[3];
  assign out_r     = r_reg;

endmodule
