// ============================================================================
// bxm_secded_dec.v : (43,36) Hsiao SECDED decoder and corrector
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_spad_defs.vh"

module bxm_secded_dec (
    input  wire [`BXM_SPAD_CODE_W-1:0] code,
    output reg  [         `BXM_MW-1:0] data,
    output wire                        corrected,
    output wire                        uncorrectable
);

  localparam integer MW = `BXM_MW;
  localparam integer EW = `BXM_ECC_W;

  localparam [MW-1:0] ROW0 = `BXM_SECDED_ROW0;
  localparam [MW-1:0] ROW1 = `BXM_SECDED_ROW1;
  localparam [MW-1:0] ROW2 = `BXM_SECDED_ROW2;
  localparam [MW-1:0] ROW3 = `BXM_SECDED_ROW3;
  localparam [MW-1:0] ROW4 = `BXM_SECDED_ROW4;
  localparam [MW-1:0] ROW5 = `BXM_SECDED_ROW5;
  localparam [MW-1:0] ROW6 = `BXM_SECDED_ROW6;

  wire [MW-1:0] data_in = code[MW-1:0];
  wire [EW-1:0] check_in = code[MW+EW-1:MW];
  wire [EW-1:0] check_calc;
  wire [EW-1:0] syndrome;
  reg [MW-1:0] flip;

  integer i;

  // Syndrome
  bxm_secded_enc u_enc (
      .data (data_in),
      .check(check_calc)
  );

  assign syndrome = check_in ^ check_calc;

  // Data bit correction
  always @(*) begin
    for (i = 0; i < MW; i = i + 1) begin
      flip[i] = (syndrome == {ROW6[i], ROW5[i], ROW4[i], ROW3[i], ROW2[i], ROW1[i], ROW0[i]});
    end
    data = data_in ^ flip;
  end

  // Classification
  // An odd syndrome that matches no column comes from three or more errors
  // and is reported as uncorrectable rather than miscorrected.
  wire odd_weight = ^syndrome;
  wire check_error = odd_weight && ((syndrome & (syndrome - 1'b1)) == {EW{1'b0}});
  wire data_error = |flip;

  assign corrected     = data_error || check_error;
  assign uncorrectable = (syndrome != {EW{1'b0}}) && !corrected;

endmodule
