// ============================================================================
// bxm_ksw_lane.v : mod-down lane with the joined add
// ============================================================================
module bxm_ksw_lane #(
    parameter MW = 36
) (
    input  wire          clk,
    input  wire          rst,
    input  wire [MW-1:0] q,
    input  wire [MW+4:0] mu,
    input  wire [MW-1:0] inv,
    input  wire [MW-1:0] fix,
    input  wire [MW-1:0] top_half,
    input  wire          in_valid,
    input  wire [MW-1:0] in_a,
    input  wire [MW-1:0] in_top,
    input  wire [MW-1:0] join_term,
    output wire          out_valid,
    output wire [MW-1:0] out_r
);

  reg           valid_reg;
  reg  [MW-1:0] q_reg;
  reg  [MW+4:0] mu_reg;
  reg  [MW-1:0] inv_reg;
  reg  [MW-1:0] fix_reg;
  reg  [MW-1:0] top_half_reg;
  reg  [MW-1:0] in_a_reg;
  reg  [MW-1:0] in_top_reg;
  reg  [MW-1:0] join_term_reg;

  reg  [MW-1:0] a_reg;
  reg           negative_reg;
  reg           negative_late_reg;

  wire          low_valid;
  wire [MW-1:0] low;
  wire          diff_valid;
  wire [MW-1:0] diff;
  wire          centred_valid;
  wire [MW-1:0] centred;
  wire          scaled_valid;
  wire [MW-1:0] scaled;

  // Input stage
  // Every pin is registered before any logic, so the parent's paths end at
  // the lane pins and the multiplier paths start inside the lane.
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    q_reg         <= q;
    mu_reg        <= mu;
    inv_reg       <= inv;
    fix_reg       <= fix;
    top_half_reg  <= top_half;
    in_a_reg      <= in_a;
    in_top_reg    <= in_top;
    join_term_reg <= join_term;
  end

  // Top residue reduced to q
  bxm_modadd #(
      .MW(MW)
  ) u_reduce (
      .clk      (clk),
      .rst      (rst),
      .en       (1'b1),
      .p        (q_reg),
      .in_valid (valid_reg),
      .in_a     (in_top_reg),
      .in_b     ({MW{1'b0}}),
      .out_valid(low_valid),
      .out_r    (low)
  );

  always @(posedge clk) begin
    a_reg             <= in_a_reg;
    negative_reg      <= (in_top_reg > top_half_reg);
    negative_late_reg <= negative_reg;
  end

  // Difference and centring fix
  bxm_modsub #(
      .MW(MW)
  ) u_diff (
      .clk      (clk),
      .rst      (rst),
      .en       (1'b1),
      .p        (q_reg),
      .in_valid (low_valid),
      .in_a     (a_reg),
      .in_b     (low),
      .out_valid(diff_valid),
      .out_r    (diff)
  );

  bxm_modadd #(
      .MW(MW)
  ) u_centre (
      .clk      (clk),
      .rst      (rst),
      .en       (1'b1),
      .p        (q_reg),
      .in_valid (diff_valid),
      .in_a     (diff),
      .in_b     (negative_late_reg ? fix_reg : {MW{1'b0}}),
      .out_valid(centred_valid),
      .out_r    (centred)
  );

  // Scale by the inverse
  bxm_mulred #(
      .MW(MW)
  ) u_scale (
      .clk      (clk),
      .rst      (rst),
      .en       (1'b1),
      .p        (q_reg),
      .mu       (mu_reg),
      .in_valid (centred_valid),
      .in_a     (centred),
      .in_b     (inv_reg),
      .out_valid(scaled_valid),
      .out_r    (scaled)
  );

  // Joined term, delayed outside the lane to meet the scaled value
  bxm_modadd #(
      .MW(MW)
  ) u_join (
      .clk      (clk),
      .rst      (rst),
      .en       (1'b1),
      .p        (q_reg),
      .in_valid (scaled_valid),
      .in_a     (scaled),
      .in_b     (join_term_reg),
      .out_valid(out_valid),
      .out_r    (out_r)
  );

endmodule
