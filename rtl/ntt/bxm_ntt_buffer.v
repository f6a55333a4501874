// ============================================================================
// bxm_ntt_buffer.v : batch buffers between scratchpad and butterflies
// ============================================================================
`include "bxm_defs.vh"

module bxm_ntt_buffer #(
    parameter LANES = 64
) (
    input  wire                     clk,
    // Loaded rows, always into copy 0
    input  wire                     load_valid,
    input  wire                     load_buffer,
    input  wire [              4:0] load_row,
    input  wire [              1:0] load_logc,
    input  wire [LANES*`BXM_MW-1:0] load_data,
    // Rows to store, data taken into the store register on store_advance
    input  wire                     store_valid,
    input  wire                     store_buffer,
    input  wire                     store_copy,
    input  wire [              4:0] store_row,
    input  wire [              1:0] store_logc,
    input  wire                     store_advance,
    output wire [LANES*`BXM_MW-1:0] store_data,
    // Butterfly operands, two rows, data two cycles later
    input  wire                     read_valid,
    input  wire                     read_two,
    input  wire                     read_buffer,
    input  wire                     read_copy,
    input  wire [              1:0] read_logc,
    input  wire [              4:0] read_row_a,
    input  wire [              4:0] read_row_b,
    output wire [LANES*`BXM_MW-1:0] read_data_a,
    output wire [LANES*`BXM_MW-1:0] read_data_b,
    // Butterfly results, two rows
    input  wire                     write_valid,
    input  wire                     write_two,
    input  wire                     write_buffer,
    input  wire                     write_copy,
    input  wire [              1:0] write_logc,
    input  wire [              4:0] write_row_a,
    input  wire [              4:0] write_row_b,
    input  wire [LANES*`BXM_MW-1:0] write_data_a,
    input  wire [LANES*`BXM_MW-1:0] write_data_b
);

  localparam integer ROW_W = LANES * `BXM_MW;
  localparam integer RAMS = 4;
  localparam integer DEPTH = 32;

  // --------------------------------------------------------------------------
  // Row placement
  // --------------------------------------------------------------------------
  // Each buffer holds two copies of a 32-row batch in two register-file
  // banks, one per row of a butterfly beat. A stage reads one copy and
  // writes the other, so a bank sees at most one read and one write per
  // cycle, and the port only reaches the buffer the butterflies leave free.
  function automatic bank_of;
    input [2:0] row;
    input [1:0] logc;
    begin
      bank_of = row[0] ^ ((logc == 2'd2) ? row[2] : (logc == 2'd1) ? row[1] : 1'b0);
    end
  endfunction

  wire load_bank = bank_of(load_row[2:0], load_logc);
  wire store_bank = bank_of(store_row[2:0], store_logc);
  wire read_bank_a = bank_of(read_row_a[2:0], read_logc);
  wire write_bank_a = bank_of(write_row_a[2:0], write_logc);

  // Words of each bank
  wire [4:0] write_word_0 = write_bank_a ? {write_copy, write_row_b[4:1]} :
                                           {write_copy, write_row_a[4:1]};
  wire [4:0] write_word_1 = write_bank_a ? {write_copy, write_row_a[4:1]} :
                                           {write_copy, write_row_b[4:1]};
  wire [4:0] read_word_0 = read_bank_a ? {read_copy, read_row_b[4:1]} : {read_copy, read_row_a[4:1]};
  wire [4:0] read_word_1 = read_bank_a ? {read_copy, read_row_a[4:1]} : {read_copy, read_row_b[4:1]};
  wire [ROW_W-1:0] write_data_0 = write_bank_a ? write_data_b : write_data_a;
  wire [ROW_W-1:0] write_data_1 = write_bank_a ? write_data_a : write_data_b;

  reg [1:0] store_ram_reg;
  reg [1:0] read_ram_reg;

  // The store row is held until the next store read, the operands are used
  // in the cycle after their read only
  always @(posedge clk) begin
    if (store_valid) store_ram_reg <= {store_buffer, store_bank};
    read_ram_reg <= {read_buffer, read_bank_a};
  end

  // --------------------------------------------------------------------------
  // RAMs
  // --------------------------------------------------------------------------
  wire [ROW_W-1:0] ram_data[0:RAMS-1];

  genvar ram;
  generate
    for (ram = 0; ram < RAMS; ram = ram + 1) begin : g_ram
      localparam [0:0] BUFFER = (ram / 2 == 1);
      localparam [0:0] BANK = (ram % 2 == 1);

      wire beat_write = write_valid && (write_buffer == BUFFER) &&
                        (write_two || (write_bank_a == BANK));
      wire beat_read = read_valid && (read_buffer == BUFFER) && (read_two || (read_bank_a == BANK));
      wire load_write = load_valid && (load_buffer == BUFFER) && (load_bank == BANK);
      wire store_read = store_valid && (store_buffer == BUFFER) && (store_bank == BANK);
      wire [4:0] beat_write_word = BANK ? write_word_1 : write_word_0;
      wire [4:0] beat_read_word = BANK ? read_word_1 : read_word_0;
      wire [ROW_W-1:0] beat_write_data = BANK ? write_data_1 : write_data_0;

      bxm_ram_tp #(
          .WIDTH(ROW_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk    (clk),
          .wr_en  (beat_write || load_write),
          .wr_addr(beat_write ? beat_write_word : {1'b0, load_row[4:1]}),
          .wr_data(beat_write ? beat_write_data : load_data),
          .rd_en  (beat_read || store_read),
          .rd_addr(beat_read ? beat_read_word : {store_copy, store_row[4:1]}),
          .rd_data(ram_data[ram])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  // The rows leave for bxm_ntt_port and bxm_ntt_compute from registers after
  // the bank select. The store register loads only on store_advance, so a
  // row that a stalled grant leaves owed stays in it.
  reg [ROW_W-1:0] store_data_reg;
  reg [ROW_W-1:0] read_data_a_reg;
  reg [ROW_W-1:0] read_data_b_reg;

  always @(posedge clk) begin
    if (store_advance) store_data_reg <= ram_data[store_ram_reg];
    read_data_a_reg <= ram_data[read_ram_reg];
    read_data_b_reg <= ram_data[{read_ram_reg[1], !read_ram_reg[0]}];
  end

  assign store_data  = store_data_reg;
  assign read_data_a = read_data_a_reg;
  assign read_data_b = read_data_b_reg;

  // Row b of a beat sits in the other bank
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, read_row_b[0], write_row_b[0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
