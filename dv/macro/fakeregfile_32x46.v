// ============================================================================
// fakeregfile_32x46.v : simulation model of the fakeregfile_32x46 macro
// ============================================================================
module fakeregfile_32x46 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output wire [45:0] rdata_out
);

  bxm_macro_tp #(
      .WIDTH(46),
      .DEPTH(32),
      .AW   (5)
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
