// ============================================================================
// fakeram7_2048x39.v : simulation model of the fakeram7_2048x39 macro
// ============================================================================
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output wire [38:0] rd_out
);

  bxm_macro_sp #(
      .WIDTH(39),
      .DEPTH(2048),
      .AW   (11)
  ) u_array (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );

endmodule
