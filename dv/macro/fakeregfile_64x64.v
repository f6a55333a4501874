// ============================================================================
// fakeregfile_64x64.v : simulation model of the fakeregfile_64x64 macro
// ============================================================================
module fakeregfile_64x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output wire [63:0] rdata_out
);

  bxm_macro_tp #(
      .WIDTH(64),
      .DEPTH(64),
      .AW   (6)
  ) u_array (
      .wclk (wclk),
      .wen  (wen_in),
      .waddr(waddr_in),
      .wdata(wdata_in),
      .wmask(wmask_in),
      .rclk (rclk),
      .ren  (ren_in),
      .raddr(raddr_in),
      .rdata(rdata_out)
  );

endmodule
