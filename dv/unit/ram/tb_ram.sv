// ============================================================================
// tb_ram.sv : RAM wrappers on the macro models
// ============================================================================
// The build parameters are accepted and unused, because the shapes below are
// fixed.
/* verilator lint_off UNUSEDPARAM */
module tb_ram #(
    parameter LANES     = 64,
    parameter AXI_DW    = 512,
    parameter LOGN_MAX  = 14,
    parameter LMAX      = 8,
    parameter MAC_LANES = 64
);
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Shapes
  // --------------------------------------------------------------------------
  // Scratchpad bank, a wide shallow row buffer, a reorder bank, an array left
  // as registers, a regs slot RAM and a reduced-size bank with its output
  // register; then FIFO-like and deep register files.
  localparam int SP = 6;
  localparam int SP_WIDTH[SP] = '{43, 2304, 257, 100, 512, 43};
  localparam int SP_DEPTH[SP] = '{24576, 4, 56, 40, 1024, 12288};
  localparam int SP_OUT_REG[SP] = '{0, 0, 0, 0, 0, 1};
  localparam int TP = 4;
  localparam int TP_WIDTH[TP] = '{2311, 64, 46, 30};
  localparam int TP_DEPTH[TP] = '{8, 200, 100, 64};
  localparam int CYCLES = 40000;

  logic clk = 1'b0;
  int   errors = 0;
  int   checks = 0;
  int   flips = 0;
  int   peeks = 0;

  always #1 clk = ~clk;

  function automatic logic [2399:0] random_word();
    logic [2399:0] word;
    for (int i = 0; i < 75; i++) word[i*32+:32] = $urandom;
    return word;
  endfunction

  // --------------------------------------------------------------------------
  // Single-port wrappers
  // --------------------------------------------------------------------------
  for (genvar s = 0; s < SP; s++) begin : g_sp
    localparam int W = SP_WIDTH[s];
    localparam int D = SP_DEPTH[s];
    localparam int OUT_REG = SP_OUT_REG[s];
    localparam int AW = $clog2(D);

    logic          en = 1'b0;
    logic          we;
    logic [AW-1:0] addr;
    logic [ W-1:0] wdata;
    logic [ W-1:0] rdata;
    logic [ W-1:0] model        [D];
    bit            written      [D];
    logic          check = 1'b0;
    logic [ W-1:0] expected;
    logic          check_late = 1'b0;
    logic [ W-1:0] expected_late;
    wire           check_now = (OUT_REG != 0) ? check_late : check;
    wire  [ W-1:0] expected_now = (OUT_REG != 0) ? expected_late : expected;

    bxm_ram_sp #(
        .WIDTH  (W),
        .DEPTH  (D),
        .OUT_REG(OUT_REG)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    always @(posedge clk) begin
      int flip_word;
      int flip_index;
      int peek_index;

      // Read issued on the last edge, or the one before with the output register
      if (check_now) begin
        checks++;
        if (rdata !== expected_now) begin
          errors++;
          if (errors < 10) $display("ERROR sp %0dx%0d: read %h expected %h", D, W, rdata, expected_now);
        end
      end
      check <= en && !we && written[addr];
      expected <= model[addr];
      check_late <= check;
      expected_late <= expected;
      if (en && we) begin
        model[addr]   <= wdata;
        written[addr] <= 1'b1;
      end

      // Stored word through the testbench function
      peek_index = $urandom % D;
      if (written[peek_index]) begin
        peeks++;
        if (u_ram.peek_word(peek_index) !== model[peek_index]) begin
          errors++;
          if (errors < 10) $display("ERROR sp %0dx%0d: peek of word %0d", D, W, peek_index);
        end
      end

      // Bit flip through the testbench task, on a word not written now
      flip_word  = $urandom % D;
      flip_index = $urandom % W;
      if ($urandom % 50 == 0 && written[flip_word] && !(en && we && addr == flip_word)) begin
        u_ram.flip_bit(flip_word, flip_index);
        model[flip_word][flip_index] <= ~model[flip_word][flip_index];
        flips++;
      end

      // Next access, biased to a few words so reads find data
      en    <= $urandom % 4 != 0;
      we    <= $urandom % 3 == 0;
      addr  <= ($urandom % 2) ? AW'($urandom % D) : AW'(($urandom % 16) * (D / 16));
      wdata <= W'(random_word());
    end
  end

  // --------------------------------------------------------------------------
  // One-read one-write wrappers
  // --------------------------------------------------------------------------
  for (genvar t = 0; t < TP; t++) begin : g_tp
    localparam int W = TP_WIDTH[t];
    localparam int D = TP_DEPTH[t];
    localparam int AW = $clog2(D);

    logic          wr_en = 1'b0;
    logic [AW-1:0] wr_addr;
    logic [ W-1:0] wr_data;
    logic          rd_en = 1'b0;
    logic [AW-1:0] rd_addr;
    logic [ W-1:0] rd_data;
    logic [ W-1:0] model        [D];
    bit            written      [D];
    logic          check = 1'b0;
    logic [ W-1:0] expected;

    bxm_ram_tp #(
        .WIDTH(W),
        .DEPTH(D)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );

    always @(posedge clk) begin
      if (check) begin
        checks++;
        if (rd_data !== expected) begin
          errors++;
          if (errors < 10)
            $display("ERROR tp %0dx%0d: read %h expected %h", D, W, rd_data, expected);
        end
      end

      // A read of the address written on the same edge is undefined
      check <= rd_en && written[rd_addr] && !(wr_en && wr_addr == rd_addr);
      expected <= model[rd_addr];
      if (wr_en) begin
        model[wr_addr]   <= wr_data;
        written[wr_addr] <= 1'b1;
      end

      wr_en   <= $urandom % 2;
      wr_addr <= AW'($urandom % D);
      wr_data <= W'(random_word());
      rd_en   <= $urandom % 4 != 0;
      rd_addr <= AW'($urandom % D);
    end
  end

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  initial begin
    repeat (CYCLES) @(posedge clk);
    $display("checks %0d peeks %0d flips %0d errors %0d", checks, peeks, flips, errors);
    if (errors == 0 && checks > CYCLES && peeks > 0 && flips > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
