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

  // Top residue reduced to q
  bxm_modadd #(
      .MW(MW)
  ) u_reduce (
      .clk      (clk),
      .rst      (rst),
      .en       (1'b1),
      .p        (q),
      .in_valid (in_valid),
      .in_a     (in_top),
      .in_b     ({MW{1'b0}}),
      .out_valid(low_valid),
      .out_r    (low)
  );

  always @(posedge clk) begin
    a_reg             <= in_a;
    negative_reg      <= (in_top > top_half);
    negative_late_reg <= negative_reg;
  end

  // Difference and centring fix
  bxm_modsub #(
      .MW(MW)
  ) u_diff (
      .clk      (clk),
      .rst      (rst),
      .en       (1'b1),
      .p        (q),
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
      .p        (q),
      .in_valid (diff_valid),
      .in_a     (diff),
      .in_b     (negative_late_reg ? fix : {MW{1'b0}}),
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
      .p        (q),
      .mu       (mu),
      .in_valid (centred_valid),
      .in_a     (centred),
      .in_b     (inv),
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
      .p        (q),
      .in_valid (scaled_valid),
      .in_a     (scaled),
      .in_b     (join_term),
      .out_valid(out_valid),
      .out_r    (out_r)
  );

endmodule
