// ============================================================================
// bxm_auto_sign.v : source registers and sign of a position slice
// ============================================================================
module bxm_auto_sign #(
    parameter POSITIONS = 32,
    parameter MW        = 36
) (
    input  wire                    clk,
    input  wire                    load,
    input  wire [POSITIONS*MW-1:0] in_data,
    input  wire [   POSITIONS-1:0] wraps,
    input  wire [          MW-1:0] p,
    output wire [POSITIONS*MW-1:0] out_data
);

  reg [POSITIONS*MW-1:0] data_reg;

  // A source index that wraps past N takes the sign, and zero stays zero
  genvar position;
  generate
    for (position = 0; position < POSITIONS; position = position + 1) begin : g_sign
      wire [MW-1:0] x = in_data[position*MW+:MW];
      wire flip = wraps[position] && (x != {MW{1'b0}});

      always @(posedge clk) begin
        if (load) begin
          data_reg[position*MW+:MW] <= flip ? p - x : x;
        end
      end
    end
  endgenerate

  assign out_data = data_reg;

endmodule
