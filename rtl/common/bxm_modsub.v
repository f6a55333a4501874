// ============================================================================
// bxm_modsub.v : one-stage modular subtract
// ============================================================================
module bxm_modsub #(
    parameter MW = 36
) (
    input  wire          clk,
    input  wire          rst,
    input  wire          en,
    input  wire [MW-1:0] p,
    input  wire          in_valid,
    input  wire [MW-1:0] in_a,
    input  wire [MW-1:0] in_b,
    output wire          out_valid,
    output wire [MW-1:0] out_r
);

  reg valid_reg;
  reg [MW-1:0] r_reg;

  // a - b and a - b + p are formed side by side, the second through one
  // carry-save row, so the stage holds one carry-propagate add
  wire [MW-1:0] row_b = ~in_b;
  wire [MW-1:0] save_sum = in_a ^ row_b ^ p;
  wire [MW-1:0] save_carry = {
    (in_a[MW-2:0] & row_b[MW-2:0]) | (in_a[MW-2:0] & p[MW-2:0]) | (row_b[MW-2:0] & p[MW-2:0]), 1'b1
  };
  wire [MW:0] difference = {1'b0, in_a} - {1'b0, in_b};
  wire [MW-1:0] wrapped = save_sum + save_carry;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
    end else if (en) begin
      valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (en) begin
      r_reg <= difference[MW] ? wrapped : difference[MW-1:0];
    end
  end

  assign out_valid = valid_reg;
  assign out_r     = r_reg;

endmodule
