// ============================================================================
// bxm_secded_enc.v : (43,36) Hsiao SECDED check bits
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_spad_defs.vh"

module bxm_secded_enc (
    input  wire [`BXM_MW-1:0]    data,
    output wire [`BXM_ECC_W-1:0] check
);

  assign check[0] = ^(data & `BXM_SECDED_ROW0);
  assign check[1] = ^(data & `BXM_SECDED_ROW1);
  assign check[2] = ^(data & `BXM_SECDED_ROW2);
  assign check[3] = ^(data & `BXM_SECDED_ROW3);
  assign check[4] = ^(data & `BXM_SECDED_ROW4);
  assign check[5] = ^(data & `BXM_SECDED_ROW5);
  assign check[6] = ^(data & `BXM_SECDED_ROW6);

endmodule
