// ============================================================================
// bxm_crc32c_step.v : CRC-32C update over one data word
// ============================================================================
module bxm_crc32c_step #(
    parameter DW = 512
) (
    input  wire [  31:0] crc_in,
    input  wire [DW-1:0] data,
    output wire [  31:0] crc_out
);

  // Reflected polynomial 0x1EDC6F41, bytes taken from bit 0 upward
  localparam [31:0] POLY = 32'h82F63B78;
  localparam IW = DW + 32;

  // Parity masks
  // The bit-serial update is linear over GF(2), so each output bit is the
  // parity of a fixed subset of {data, crc_in}. The subsets are computed at
  // elaboration, because a synthesized serial loop stays a chain of about
  // DW XOR gates and cannot close at 400 MHz.
  function [32*IW-1:0] crc_masks;
    input integer data_width;
    reg     [IW-1:0] feedback;
    integer          step;
    integer          k;
    begin
      crc_masks = 0;
      for (k = 0; k < 32; k = k + 1) begin
        crc_masks[k*IW+k] = 1'b1;
      end
      for (step = 0; step < data_width; step = step + 1) begin
        feedback = crc_masks[0+:IW];
        feedback[32+step] = ~feedback[32+step];
        for (k = 0; k < 31; k = k + 1) begin
          crc_masks[k*IW+:IW] = crc_masks[(k+1)*IW+:IW] ^ (POLY[k] ? feedback : {IW{1'b0}});
        end
        crc_masks[31*IW+:IW] = POLY[31] ? feedback : {IW{1'b0}};
      end
    end
  endfunction

  localparam [32*IW-1:0] MASKS = crc_masks(DW);

  // Output parities
  genvar out_bit;
  generate
    for (out_bit = 0; out_bit < 32; out_bit = out_bit + 1) begin : g_bit
      assign crc_out[out_bit] = ^({data, crc_in} & MASKS[out_bit*IW+:IW]);
    end
  endgenerate

endmodule
