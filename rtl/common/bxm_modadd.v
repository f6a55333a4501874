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

  reg           valid_reg;
  reg  [MW-1:0] r_reg;

  wire [  MW:0] sum = {1'b0, in_a} + {1'b0, in_b};
  wire [MW+1:0] reduced = {1'b0, sum} - {2'b00, p};

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
    end else if (en) begin
      valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (en) begin
      r_reg <= reduced[MW+1] ? sum[MW-1:0] : reduced[MW-1:0];
    end
  end

  assign out_valid = valid_reg;
  assign out_r     = r_reg;

endmodule
