// ============================================================================
// bxm_crc32c_shift.v : raw CRC-32C times x^(8 n), pipelined
// ============================================================================
module bxm_crc32c_shift #(
    parameter TAG_W   = 4,
    parameter COUNT_W = 32
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             in_valid,
    input  wire [     31:0] in_crc,
    input  wire [     31:0] in_bytes,
    input  wire [TAG_W-1:0] in_tag,
    output wire             out_valid,
    output wire [     31:0] out_crc,
    output wire [TAG_W-1:0] out_tag
);

  localparam [31:0] POLY = 32'h82F63B78;
  localparam integer STAGES = 16;
  localparam integer LIVE_STAGES = (COUNT_W + 1) / 2;

  // Reflected product modulo the polynomial, bit 31 holds x^0
  function [31:0] mul_mod;
    input [31:0] a;
    input [31:0] b;
    integer bit_index;
    reg [31:0] product;
    reg [31:0] term;
    begin
      product = 32'd0;
      term    = b;
      for (bit_index = 31; bit_index >= 0; bit_index = bit_index - 1) begin
        if (a[bit_index]) begin
          product = product ^ term;
        end
        term = term[0] ? ((term >> 1) ^ POLY) : (term >> 1);
      end
      mul_mod = product;
    end
  endfunction

  // x^(8 2^k), by squaring x^1 k + 3 times
  function [31:0] shift_factor;
    input integer k;
    integer step;
    reg [31:0] power;
    begin
      power = 32'h4000_0000;
      for (step = 0; step < k + 3; step = step + 1) begin
        power = mul_mod(power, power);
      end
      shift_factor = power;
    end
  endfunction

  reg [STAGES:0] valid_reg;
  reg [31:0] crc_reg[0:STAGES];
  reg [31:0] bytes_reg[0:STAGES];
  reg [TAG_W-1:0] tag_reg[0:STAGES];

  // Input stage
  always @(posedge clk) begin
    if (rst) begin
      valid_reg[0] <= 1'b0;
    end else begin
      valid_reg[0] <= in_valid;
    end
  end

  always @(posedge clk) begin
    crc_reg[0]   <= in_crc;
    bytes_reg[0] <= in_bytes;
    tag_reg[0]   <= in_tag;
  end

  // Two bits of the byte count per stage. Each product by a constant is a
  // fixed matrix, so every output bit is one parity over the stage input
  // instead of a 32-step fold.
  genvar stage;
  genvar column;
  genvar row;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      always @(posedge clk) begin
        if (rst) begin
          valid_reg[stage+1] <= 1'b0;
        end else begin
          valid_reg[stage+1] <= valid_reg[stage];
        end
      end

      always @(posedge clk) begin
        bytes_reg[stage+1] <= bytes_reg[stage];
        tag_reg[stage+1]   <= tag_reg[stage];
      end

      // Stages above the widest byte count only keep the latency
      if (stage < LIVE_STAGES) begin : g_live
        localparam [31:0] FACTOR_LOW = shift_factor(2 * stage);
        localparam [31:0] FACTOR_HIGH = shift_factor(2 * stage + 1);

        wire [31:0] mask_low[0:31];
        wire [31:0] mask_high[0:31];
        wire [31:0] mask_both[0:31];
        wire [31:0] times_low;
        wire [31:0] times_high;
        wire [31:0] times_both;
        wire [1:0] select = bytes_reg[stage][2*stage+:2];

        for (column = 0; column < 32; column = column + 1) begin : g_column
          localparam [31:0] UNIT = 32'd1 << column;
          localparam [31:0] COLUMN_LOW = mul_mod(FACTOR_LOW, UNIT);
          localparam [31:0] COLUMN_HIGH = mul_mod(FACTOR_HIGH, UNIT);
          localparam [31:0] COLUMN_BOTH = mul_mod(FACTOR_HIGH, COLUMN_LOW);
          for (row = 0; row < 32; row = row + 1) begin : g_row
            assign mask_low[row][column]  = COLUMN_LOW[row];
            assign mask_high[row][column] = COLUMN_HIGH[row];
            assign mask_both[row][column] = COLUMN_BOTH[row];
          end
        end

        for (row = 0; row < 32; row = row + 1) begin : g_parity
          assign times_low[row]  = ^(crc_reg[stage] & mask_low[row]);
          assign times_high[row] = ^(crc_reg[stage] & mask_high[row]);
          assign times_both[row] = ^(crc_reg[stage] & mask_both[row]);
        end

        always @(posedge clk) begin
          case (select)
            2'b01:   crc_reg[stage+1] <= times_low;
            2'b10:   crc_reg[stage+1] <= times_high;
            2'b11:   crc_reg[stage+1] <= times_both;
            default: crc_reg[stage+1] <= crc_reg[stage];
          endcase
        end
      end else begin : g_delay
        always @(posedge clk) begin
          crc_reg[stage+1] <= crc_reg[stage];
        end
      end
    end
  endgenerate

  assign out_valid = valid_reg[STAGES];
  assign out_crc   = crc_reg[STAGES];
  assign out_tag   = tag_reg[STAGES];

endmodule
