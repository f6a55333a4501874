// ============================================================================
// tb_barrett.sv : modular primitive bench at MW = 36 and MW = 10
// ============================================================================

module tb_barrett;

  parameter integer LANES = 64;
  parameter integer AXI_DW = 512;
  parameter integer LOGN_MAX = 14;
  parameter integer LMAX = 8;
  parameter integer MAC_LANES = 64;

  localparam integer WATCHDOG_CYCLES = 20_000_000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic done_wide;
  logic done_narrow;
  int   cycle = 0;

  always #1 clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  tb_barrett_arm #(
      .MW(36)
  ) u_wide (
      .clk (clk),
      .rst (rst),
      .done(done_wide)
  );

  tb_barrett_arm #(
      .MW(10)
  ) u_narrow (
      .clk (clk),
      .rst (rst),
      .done(done_narrow)
  );

  initial begin
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    wait (done_wide && done_narrow);
    repeat (4) @(posedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
