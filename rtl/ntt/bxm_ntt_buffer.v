// ============================================================================
// bxm_ntt_buffer.v : banked batch buffers between scratchpad and butterflies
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
    // Rows to store, data one cycle later
    input  wire                     store_valid,
    input  wire                     store_buffer,
    input  wire                     store_copy,
    input  wire [              4:0] store_row,
    input  wire [              1:0] store_logc,
    output wire [LANES*`BXM_MW-1:0] store_data,
    // Butterfly operands, two rows, data one cycle later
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
  localparam integer RAMS = 32;

  // --------------------------------------------------------------------------
  // Row placement
  // --------------------------------------------------------------------------
  // A batch of 32 rows has two copies, written and read on alternate stages.
  // Each copy is split into four partitions of four beats, and each partition
  // into two banks, so the two rows of one butterfly beat sit in different
  // banks and a beat read never meets the write of the beat issued 11 cycles
  // earlier. Every RAM therefore sees at most one access per cycle.
  function automatic [4:0] ram_of;
    input buffer;
    input copy;
    input [4:0] row;
    input [1:0] logc;
    reg bank;
    begin
      bank   = row[0] ^ ((logc == 2'd2) ? row[2] : (logc == 2'd1) ? row[1] : 1'b0);
      ram_of = {buffer, copy, row[4:3], bank};
    end
  endfunction

  wire [4:0] load_ram = ram_of(load_buffer, 1'b0, load_row, load_logc);
  wire [4:0] store_ram = ram_of(store_buffer, store_copy, store_row, store_logc);
  wire [4:0] read_ram_a = ram_of(read_buffer, read_copy, read_row_a, read_logc);
  wire [4:0] read_ram_b = ram_of(read_buffer, read_copy, read_row_b, read_logc);
  wire [4:0] write_ram_a = ram_of(write_buffer, write_copy, write_row_a, write_logc);
  wire [4:0] write_ram_b = ram_of(write_buffer, write_copy, write_row_b, write_logc);

  reg  [4:0] store_ram_reg;
  reg  [4:0] read_ram_a_reg;
  reg  [4:0] read_ram_b_reg;

  // The store row is held until the next store read, the operands are used
  // in the cycle after their read only
  always @(posedge clk) begin
    if (store_valid) store_ram_reg <= store_ram;
    read_ram_a_reg <= read_ram_a;
    read_ram_b_reg <= read_ram_b;
  end

  // --------------------------------------------------------------------------
  // RAMs
  // --------------------------------------------------------------------------
  wire [ROW_W-1:0] ram_data[0:RAMS-1];

  genvar ram;
  generate
    for (ram = 0; ram < RAMS; ram = ram + 1) begin : g_ram
      wire hit_write_a = write_valid && (write_ram_a == ram);
      wire hit_write_b = write_valid && write_two && (write_ram_b == ram);
      wire hit_load = load_valid && (load_ram == ram);
      wire hit_read_a = read_valid && (read_ram_a == ram);
      wire hit_read_b = read_valid && read_two && (read_ram_b == ram);
      wire hit_store = store_valid && (store_ram == ram);
      wire [1:0] address = hit_write_a ? write_row_a[2:1] : hit_write_b ? write_row_b[2:1] :
                           hit_load ? load_row[2:1] : hit_read_a ? read_row_a[2:1] :
                           hit_read_b ? read_row_b[2:1] : store_row[2:1];
      wire [ROW_W-1:0] data = hit_write_a ? write_data_a : hit_write_b ? write_data_b : load_data;

      bxm_ram_sp #(
          .WIDTH(ROW_W),
          .DEPTH(4)
      ) u_ram (
          .clk  (clk),
          .en   (hit_write_a || hit_write_b || hit_load || hit_read_a || hit_read_b || hit_store),
          .we   (hit_write_a || hit_write_b || hit_load),
          .addr (address),
          .wdata(data),
          .rdata(ram_data[ram])
      );
    end
  endgenerate

  assign store_data  = ram_data[store_ram_reg];
  assign read_data_a = ram_data[read_ram_a_reg];
  assign read_data_b = ram_data[read_ram_b_reg];

endmodule
