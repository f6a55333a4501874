// ============================================================================
// fakeram7_64x256.v : simulation model of the fakeram7_64x256 macro
// ============================================================================
module fakeram7_64x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  5:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  bxm_macro_sp #(
      .WIDTH(256),
      .DEPTH(64),
      .AW   (6)
  ) u_array (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );

endmodule
