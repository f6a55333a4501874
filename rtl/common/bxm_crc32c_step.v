// ============================================================================
// bxm_crc32c_step.v : CRC-32C update over one data word
// ============================================================================
module bxm_crc32c_step #(
    parameter DW = 512
) (
    input  wire [31:0]   crc_in,
    input  wire [DW-1:0] data,
    output reg  [31:0]   crc_out
);

  // Reflected polynomial 0x1EDC6F41, bytes taken from bit 0 upward
  localparam [31:0] POLY = 32'h82F63B78;

  integer bit_index;

  always @(*) begin
    crc_out = crc_in;
    for (bit_index = 0; bit_index < DW; bit_index = bit_index + 1) begin
      crc_out = (crc_out[0] ^ data[bit_index]) ? ((crc_out >> 1) ^ POLY) : (crc_out >> 1);
    end
  end

endmodule
