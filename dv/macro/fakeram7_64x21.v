// ============================================================================
// fakeram7_64x21.v : simulation model of the fakeram7_64x21 macro
// ============================================================================
module fakeram7_64x21 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [20:0] wd_in,
    output wire [20:0] rd_out
);

  bxm_macro_sp #(
      .WIDTH(21),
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
