// ============================================================================
// tb_secded.sv : exhaustive single and double error test of SECDED
// ============================================================================
`include "bxm_defs.vh"

module tb_secded #(
    parameter LANES     = 64,
    parameter AXI_DW    = 512,
    parameter LOGN_MAX  = 14,
    parameter LMAX      = 8,
    parameter MAC_LANES = 64
);

  localparam int MW = `BXM_MW;
  localparam int EW = `BXM_ECC_W;
  localparam int CW = MW + EW;
  localparam int RANDOMS = 200;

  logic [MW-1:0] enc_data;
  logic [EW-1:0] enc_check;
  logic [CW-1:0] dec_code;
  logic [MW-1:0] dec_data;
  logic          dec_corrected;
  logic          dec_uncorrectable;

  logic [EW-1:0] column            [MW];
  int            words_tested;
  int            errors_injected;

  bxm_secded_enc u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  bxm_secded_dec u_dec (
      .code         (dec_code),
      .data         (dec_data),
      .corrected    (dec_corrected),
      .uncorrectable(dec_uncorrectable)
  );

  // Reference check matrix
  // Built here from its definition (weight-3 columns in lexicographic
  // order, then 7'b1111100) rather than from the include file.
  function automatic void build_columns();
    int n;
    n = 0;
    for (int a = 0; a < EW; a++) begin
      for (int b = a + 1; b < EW; b++) begin
        for (int c = b + 1; c < EW; c++) begin
          column[n] = EW'((1 << a) | (1 << b) | (1 << c));
          n++;
        end
      end
    end
    column[n] = 7'b1111100;
  endfunction

  function automatic logic [EW-1:0] ref_check(logic [MW-1:0] data);
    logic [EW-1:0] check;
    check = '0;
    for (int i = 0; i < MW; i++) begin
      if (data[i]) check ^= column[i];
    end
    return check;
  endfunction

  // One decode
  task automatic decode(input logic [CW-1:0] code, input logic [MW-1:0] data_expected,
                        input logic corr_expected, input logic uncorr_expected, input string what);
    dec_code = code;
    #1;
    if (dec_corrected !== corr_expected || dec_uncorrectable !== uncorr_expected) begin
      $fatal(1, "%s: code %011h flags corrected %b uncorrectable %b, expected %b %b", what, code,
             dec_corrected, dec_uncorrectable, corr_expected, uncorr_expected);
    end
    if (!uncorr_expected && dec_data !== data_expected) begin
      $fatal(1, "%s: code %011h decoded %09h, expected %09h", what, code, dec_data, data_expected);
    end
  endtask

  // Every error pattern of weight one and two
  task automatic test_word(input logic [MW-1:0] data);
    logic [CW-1:0] code;
    enc_data = data;
    #1;
    if (enc_check !== ref_check(data)) begin
      $fatal(1, "check bits of %09h are %02h, expected %02h", data, enc_check, ref_check(data));
    end
    code = {enc_check, data};
    decode(code, data, 1'b0, 1'b0, "clean");

    for (int i = 0; i < CW; i++) begin
      decode(code ^ (CW'(1) << i), data, 1'b1, 1'b0, $sformatf("single bit %0d", i));
      errors_injected++;
    end

    for (int i = 0; i < CW; i++) begin
      for (int j = i + 1; j < CW; j++) begin
        decode(code ^ (CW'(1) << i) ^ (CW'(1) << j), data, 1'b0, 1'b1, $sformatf(
               "double bits %0d %0d", i, j));
        errors_injected++;
      end
    end
    words_tested++;
  endtask

  initial begin
    logic [MW-1:0] data;
    void'($urandom(32'h5EC0DE));
    build_columns();
    words_tested    = 0;
    errors_injected = 0;

    // Edge words
    test_word('0);
    test_word('1);
    test_word({(MW / 2) {2'b01}});
    test_word({(MW / 2) {2'b10}});
    test_word(MW'(64'h0_0000_0001));
    test_word(MW'(64'h8_0000_0000));
    test_word(MW'(64'hF_FFFF_FFFE));
    test_word(MW'(64'h7_FFFF_FFFF));
    for (int i = 0; i < MW; i++) begin
      test_word(MW'(1) << i);
      test_word(~(MW'(1) << i));
    end

    // Random words
    for (int n = 0; n < RANDOMS; n++) begin
      data = MW'({$urandom(), $urandom()});
      test_word(data);
    end

    // The zero word must carry zero check bits for scrub
    enc_data = '0;
    #1;
    if (enc_check !== '0) $fatal(1, "zero word has check bits %02h", enc_check);

    $display("%0d words, %0d error patterns", words_tested, errors_injected);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #10_000_000;
    $fatal(1, "watchdog expired");
  end

endmodule
