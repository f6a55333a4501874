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
  localparam integer EW = 2 * MUW;

  // The quotient is summed from the truncated rows of the estimate without
  // the carries of the dropped low bits. That costs at most two more
  // subtractions, so the remainder before correction is below 5p and each
  // of r - p to r - 4p lies within +-4p, where bit RW-1 is its sign.
  localparam integer RW = MW + 3;

  // Operand splits
  localparam integer H = (MUW + 1) / 2;
  localparam integer HH = MUW - H;
  localparam integer QL = (RW + 1) / 2;
  localparam integer QH = RW - QL;
  localparam integer PH = MW - QL;

  reg  [        3:0] valid_reg;

  // Stage 1 registers, the bits of each row at and above 2^(MW+5)
  reg  [2*H-MUW-1:0] est_ll_reg;
  reg  [      H-1:0] est_lh_reg;
  reg  [      H-1:0] est_hl_reg;
  reg  [   2*HH-1:0] est_hh_reg;
  reg  [     RW-1:0] x1_reg;

  // Stage 2 registers
  reg  [     RW-1:0] qhat_reg;
  reg  [     RW-1:0] x2_reg;

  // Stage 3 registers
  reg  [     RW-1:0] qp_ll_reg;
  reg  [     QH-1:0] qp_lh_reg;
  reg  [     QH-1:0] qp_hl_reg;
  reg  [     RW-1:0] x3_reg;

  // Stage 4 register
  reg  [     MW-1:0] r_reg;

  wire [    MUW-1:0] x_high = in_x[XW-1:SHIFT_IN];
  wire [      H-1:0] xh_lo = x_high[H-1:0];
  wire [     HH-1:0] xh_hi = x_high[MUW-1:H];
  wire [      H-1:0] mu_lo = mu[H-1:0];
  wire [     HH-1:0] mu_hi = mu[MUW-1:H];

  // Majority of three rows, one bit short for the carry shift
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [RW-2:0] majority;
    input [RW-1:0] a;
    input [RW-1:0] b;
    input [RW-1:0] c;
    begin
      majority = (a[RW-2:0] & b[RW-2:0]) | (a[RW-2:0] & c[RW-2:0]) | (b[RW-2:0] & c[RW-2:0]);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Quotient estimate
  // --------------------------------------------------------------------------
  // The low bits of every row are dropped before the sum
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*H-1:0] est_ll = xh_lo * mu_lo;
  wire [MUW-1:0] est_lh = xh_lo * mu_hi;
  wire [MUW-1:0] est_hl = xh_hi * mu_lo;
  wire [EW-MUW-1:0] est_outer = {est_hh_reg, est_ll_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  wire [RW-1:0] est_row0 = est_outer[RW-1:0];
  wire [RW-1:0] est_row1 = {{(RW - H) {1'b0}}, est_lh_reg};
  wire [RW-1:0] est_row2 = {{(RW - H) {1'b0}}, est_hl_reg};
  wire [RW-1:0] est_sum = est_row0 ^ est_row1 ^ est_row2;
  wire [RW-1:0] estimate = est_sum + {majority(est_row0, est_row1, est_row2), 1'b0};

  // --------------------------------------------------------------------------
  // Remainder candidates
  // --------------------------------------------------------------------------
  // r - kp = x + ~ll + ~cross_lh + ~cross_hl + 3 + k ~p + k, each in carry-save
  // form with the +1 of every negation placed in the free low bit of a carry
  // row or in the carry-in of the final add
  wire [QL-1:0] q_lo = qhat_reg[QL-1:0];
  wire [QH-1:0] q_hi = qhat_reg[RW-1:QL];
  wire [QL-1:0] p_lo = p[QL-1:0];
  wire [PH-1:0] p_hi = p[MW-1:QL];

  wire [RW-1:0] cross_lh = {qp_lh_reg, {QL{1'b0}}};
  wire [RW-1:0] cross_hl = {qp_hl_reg, {QL{1'b0}}};
  wire [RW-1:0] p_once = {3'b000, p};
  wire [RW-1:0] p_twice = {2'b00, p, 1'b0};
  wire [RW-1:0] p_four = {1'b0, p, 2'b00};

  wire [RW-1:0] level1_sum;
  wire [RW-1:0] level1_carry;
  wire [RW-1:0] base_sum;
  wire [RW-1:0] base_carry;
  wire [RW-1:0] once_sum;
  wire [RW-1:0] once_carry;
  wire [RW-1:0] twice_sum;
  wire [RW-1:0] twice_carry;
  wire [RW-1:0] four_sum;
  wire [RW-1:0] four_carry;
  wire [RW-1:0] three_sum;
  wire [RW-1:0] three_carry;

  assign level1_sum   = x3_reg ^ ~qp_ll_reg ^ ~cross_lh;
  assign level1_carry = {majority(x3_reg, ~qp_ll_reg, ~cross_lh), 1'b1};
  assign base_sum     = level1_sum ^ level1_carry ^ ~cross_hl;
  assign base_carry   = {majority(level1_sum, level1_carry, ~cross_hl), 1'b1};
  assign once_sum     = base_sum ^ base_carry ^ ~p_once;
  assign once_carry   = {majority(base_sum, base_carry, ~p_once), 1'b1};
  assign twice_sum    = base_sum ^ base_carry ^ ~p_twice;
  assign twice_carry  = {majority(base_sum, base_carry, ~p_twice), 1'b1};
  assign four_sum     = base_sum ^ base_carry ^ ~p_four;
  assign four_carry   = {majority(base_sum, base_carry, ~p_four), 1'b1};
  assign three_sum    = once_sum ^ once_carry ^ ~p_twice;
  assign three_carry  = {majority(once_sum, once_carry, ~p_twice), 1'b1};

  // Only the residue bits of r0 are kept, it is never negative
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RW-1:0] r0 = base_sum + base_carry + {{(RW - 1) {1'b0}}, 1'b1};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RW-1:0] r1 = once_sum + once_carry + {{(RW - 1) {1'b0}}, 1'b1};
  wire [RW-1:0] r2 = twice_sum + twice_carry + {{(RW - 1) {1'b0}}, 1'b1};
  wire [RW-1:0] r3 = three_sum + three_carry + {{(RW - 1) {1'b0}}, 1'b1};
  wire [RW-1:0] r4 = four_sum + four_carry + {{(RW - 1) {1'b0}}, 1'b1};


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
      est_ll_reg <= est_ll[2*H-1:MUW];
      est_lh_reg <= est_lh[MUW-1:HH];
      est_hl_reg <= est_hl[MUW-1:HH];
      est_hh_reg <= xh_hi * mu_hi;
      x1_reg     <= in_x[RW-1:0];
    end
  end

  // Quotient estimate
  always @(posedge clk) begin
    if (en) begin
      qhat_reg <= estimate;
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

  // Largest non-negative candidate
  always @(posedge clk) begin
    if (en) begin
      if (!r4[RW-1]) begin
        r_reg <= r4[MW-1:0];
      end else if (!r3[RW-1]) begin
        r_reg <= r3[MW-1:0];
      end else if (!r2[RW-1]) begin
        r_reg <= r2[MW-1:0];
      end else if (!r1[RW-1]) begin
        r_reg <= r1[MW-1:0];
      end else begin
        r_reg <= r0[MW-1:0];
      end
    end
  end

  assign out_valid = valid_reg[3];
  assign out_r     = r_reg;

endmodule
