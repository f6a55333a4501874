// ============================================================================
// bxm_ram_sp.v : single-port RAM wrapper
// ============================================================================
module bxm_ram_sp #(
    parameter WIDTH   = 43,
    parameter DEPTH   = 1024,
    parameter OUT_REG = 0,
    parameter AW      = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             en,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output reg  [WIDTH-1:0] rdata
);

  // Read data before the output register
  reg [WIDTH-1:0] read_data;

  // Clients must not rely on rdata after a write. The behavioural array
  // keeps it, but the macros give no read-during-write guarantee.

`ifdef SYNTHESIS
  `define BXM_RAM_SP_MACROS
`elsif BXM_RAM_MACROS
  `define BXM_RAM_SP_MACROS
`endif

`ifdef BXM_RAM_SP_MACROS
  // --------------------------------------------------------------------------
  // Macro tiling
  // --------------------------------------------------------------------------
  // Every array over MAX_BITS is tiled from one kind of fakeram7 macro, ROWS
  // deep and COLS wide. The kind is chosen from the table below by the
  // selection shared with the two-port wrapper.
  localparam integer KINDS = 9;

  // Depth, width and area in square micrometres of each kind
  function integer kind_depth;
    input integer kind;
    case (kind)
      0: kind_depth = 2048;
      1: kind_depth = 256;
      2: kind_depth = 64;
      3: kind_depth = 256;
      4: kind_depth = 256;
      5: kind_depth = 128;
      6: kind_depth = 64;
      7: kind_depth = 64;
      8: kind_depth = 64;
      default: kind_depth = 0;
    endcase
  endfunction
  function integer kind_width;
    input integer kind;
    case (kind)
      0: kind_width = 39;
      1: kind_width = 256;
      2: kind_width = 256;
      3: kind_width = 34;
      4: kind_width = 32;
      5: kind_width = 64;
      6: kind_width = 28;
      7: kind_width = 25;
      8: kind_width = 21;
      default: kind_width = 0;
    endcase
  endfunction
  function integer kind_area;
    input integer kind;
    case (kind)
      0: kind_area = 3354;
      1: kind_area = 2752;
      2: kind_area = 1517;
      3: kind_area = 365;
      4: kind_area = 344;
      5: kind_area = 344;
      6: kind_area = 75;
      7: kind_area = 67;
      8: kind_area = 56;
      default: kind_area = 0;
    endcase
  endfunction

  `include "bxm_ram_tiling.vh"

`ifndef SYNTHESIS
  // Error injection
  // The task posts each flip in a log, and the tile that holds the word
  // applies every flip posted since it last looked, because the tiles wake
  // only once when the testbench posts many flips in one time step. The log
  // holds 4 DEPTH flips of one time step.
  localparam integer FLIP_LOG = 4 * DEPTH;

  integer flip_posted = 0;
  integer flip_log_word[0:FLIP_LOG-1];
  integer flip_log_index[0:FLIP_LOG-1];
  event flip_event;

  // Stored words for the testbench
  // The tiles cannot be indexed by a variable, so simulation keeps a copy of
  // every word written, flips it with the tile, and peek_word reads the copy.
  reg [WIDTH-1:0] shadow_reg[0:DEPTH-1];

  always @(posedge clk) begin
    if (en && we) begin
      shadow_reg[addr] <= wdata;
    end
  end

  task flip_bit;
    input integer word;
    input integer bit_index;
    begin
      flip_log_word[flip_posted%FLIP_LOG]  = word;
      flip_log_index[flip_posted%FLIP_LOG] = bit_index;
      flip_posted                          = flip_posted + 1;
      shadow_reg[word][bit_index]          = ~shadow_reg[word][bit_index];
      ->flip_event;
    end
  endtask

  /* verilator lint_off UNUSEDSIGNAL */
  function [WIDTH-1:0] peek_word;
    input integer word;
    begin
      peek_word = shadow_reg[word];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Whether log entry lands in the tile at row and column
  function flip_tile;
    input integer entry;
    input integer row;
    input integer col;
    begin
      flip_tile = (flip_log_word[entry%FLIP_LOG] / MD == row) &&
                  (flip_log_index[entry%FLIP_LOG] / MWD == col);
    end
  endfunction
`endif

  generate
    if (WIDTH * DEPTH > MAX_BITS) begin : g_macro
      // Address bits above the tiles are zero and unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire [AW+MA+RW-1:0] addr_wide = {{(MA + RW) {1'b0}}, addr};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [      MA-1:0] macro_addr = addr_wide[MA-1:0];
      wire [      RW-1:0] row = addr_wide[MA+RW-1:MA];
      wire [      LW-1:0] line_wdata;
      wire [ ROWS*LW-1:0] row_rdata;
      reg  [      RW-1:0] row_reg;

      assign line_wdata[WIDTH-1:0] = wdata;
      if (LW > WIDTH) begin : g_pad
        assign line_wdata[LW-1:WIDTH] = {(LW - WIDTH) {1'b0}};
      end

      // Row of the last read
      always @(posedge clk) begin
        if (en && !we) begin
          row_reg <= row;
        end
      end

      always @(*) begin
        read_data = row_rdata[row_reg*LW+:WIDTH];
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        localparam [RW-1:0] ROW_INDEX = r;
        wire tile_ce = en && (row == ROW_INDEX);

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          wire [MWD-1:0] tile_wdata = line_wdata[c*MWD+:MWD];
          wire [MWD-1:0] tile_rdata;

          assign row_rdata[r*LW+c*MWD+:MWD] = tile_rdata;

          if (KIND == 0) begin : g_tile
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == 1) begin : g_tile
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == 2) begin : g_tile
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == 3) begin : g_tile
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == 4) begin : g_tile
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == 5) begin : g_tile
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == 6) begin : g_tile
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == 7) begin : g_tile
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == 8) begin : g_tile
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end

`ifndef SYNTHESIS
          // Error injection into the elaborated kind
          /* verilator lint_off PROCASSINIT */
          integer flip_taken = 0;
          /* verilator lint_on PROCASSINIT */

          always @(flip_event) begin
            while (flip_taken < flip_posted) begin
              if (flip_tile(flip_taken, r, c)) begin
                g_tile.u_macro.u_array.flip_bit(flip_log_word[flip_taken%FLIP_LOG] % MD,
                                                flip_log_index[flip_taken%FLIP_LOG] % MWD);
              end
              flip_taken = flip_taken + 1;
            end
          end
`endif
        end
      end
    end else begin : g_array
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem_reg[addr] <= wdata;
          end else begin
            read_data <= mem_reg[addr];
          end
        end
      end

`ifndef SYNTHESIS
      /* verilator lint_off PROCASSINIT */
      integer flip_taken = 0;
      /* verilator lint_on PROCASSINIT */

      always @(flip_event) begin
        while (flip_taken < flip_posted) begin
          mem_reg[flip_log_word[flip_taken%FLIP_LOG]][flip_log_index[flip_taken%FLIP_LOG]] =
              ~mem_reg[flip_log_word[flip_taken%FLIP_LOG]][flip_log_index[flip_taken%FLIP_LOG]];
          flip_taken = flip_taken + 1;
        end
      end
`endif
    end
  endgenerate

  `undef BXM_RAM_SP_MACROS
`else
  // --------------------------------------------------------------------------
  // Behavioural array
  // --------------------------------------------------------------------------
  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem_reg[addr] <= wdata;
      end else begin
        read_data <= mem_reg[addr];
      end
    end
  end

  // Error injection
  // The indices are plain integers for the testbench, so their upper bits
  // are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  task flip_bit;
    input integer word;
    input integer bit_index;
    begin
      mem_reg[word][bit_index] = ~mem_reg[word][bit_index];
    end
  endtask

  function [WIDTH-1:0] peek_word;
    input integer word;
    begin
      peek_word = mem_reg[word];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
`endif

  // --------------------------------------------------------------------------
  // Output register
  // --------------------------------------------------------------------------
  // With OUT_REG the read data leaves a flop after the row select, one cycle
  // later. The flop loads in every cycle and so holds while the port is idle.
  generate
    if (OUT_REG != 0) begin : g_out_reg
      always @(posedge clk) begin
        rdata <= read_data;
      end
    end else begin : g_out_wire
      always @(*) begin
        rdata = read_data;
      end
    end
  endgenerate

endmodule
