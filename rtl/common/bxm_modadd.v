// ============================================================================
// bxm_modadd.v : one-stage modular add
// ============================================================================
module bxm_modadd #(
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

  // a + b and a + b - p are formed side by side, the second through one
  // carry-save row, so the stage holds one carry-propagate add
  wire [MW+1:0] row_a = {2'b00, in_a};
  wire [MW+1:0] row_b = {2'b00, in_b};
  wire [MW+1:0] row_p = ~{2'b00, p};
  wire [MW+1:0] save_sum = row_a ^ row_b ^ row_p;
  wire [MW+1:0] save_carry = {
    (row_a[MW:0] & row_b[MW:0]) | (row_a[MW:0] & row_p[MW:0]) | (row_b[MW:0] & row_p[MW:0]), 1'b1
  };
  wire [MW-1:0] sum = in_a + in_b;
  wire [MW+1:0] reduced = save_sum + save_carry;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
    end else if (en) begin
      valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (en) begin
      r_reg <= reduced[MW+1] ? sum : reduced[MW-1:0];
    end
  end

  assign out_valid = valid_reg;
  assign out_r     = r_reg;

endmodule
