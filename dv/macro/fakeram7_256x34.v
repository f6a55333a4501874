// ============================================================================
// fakeram7_256x34.v : simulation model of the fakeram7_256x34 macro
// ============================================================================
module fakeram7_256x34 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [33:0] wd_in,
    output wire [33:0] rd_out
);

  bxm_macro_sp #(
      .WIDTH(34),
      .DEPTH(256),
      .AW   (8)
  ) u_array (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );

endmodule
