// ============================================================================
// fakeram7_64x25.v : simulation model of the fakeram7_64x25 macro
// ============================================================================
module fakeram7_64x25 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [24:0] wd_in,
    output wire [24:0] rd_out
);

  bxm_macro_sp #(
      .WIDTH(25),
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
