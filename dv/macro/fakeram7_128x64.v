// ============================================================================
// fakeram7_128x64.v : simulation model of the fakeram7_128x64 macro
// ============================================================================
module fakeram7_128x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 6:0] addr_in,
    input  wire [63:0] wd_in,
    output wire [63:0] rd_out
);

  bxm_macro_sp #(
      .WIDTH(64),
      .DEPTH(128),
      .AW   (7)
  ) u_array (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );

endmodule
