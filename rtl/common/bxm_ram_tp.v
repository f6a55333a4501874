// ============================================================================
// bxm_ram_tp.v : one-read one-write RAM wrapper
// ============================================================================
module bxm_ram_tp #(
    parameter WIDTH = 64,
    parameter DEPTH = 64,
    parameter AW    = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             wr_en,
    input  wire [   AW-1:0] wr_addr,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             rd_en,
    input  wire [   AW-1:0] rd_addr,
    output reg  [WIDTH-1:0] rd_data
);

  // A read of the address written in the same cycle returns undefined data
  // on the register-file macros, so clients must bypass that case.

`ifdef SYNTHESIS
  `define BXM_RAM_TP_MACROS
`elsif BXM_RAM_MACROS
  `define BXM_RAM_TP_MACROS
`endif

`ifdef BXM_RAM_TP_MACROS
  // --------------------------------------------------------------------------
  // Macro tiling
  // --------------------------------------------------------------------------
  // Arrays over MAX_BITS are tiled from one kind of fakeregfile macro, chosen
  // by the same selection as the single-port wrapper. The write mask is not
  // used.
  localparam integer KINDS = 3;

  // Depth, width and area in square micrometres of each kind
  function integer kind_depth;
    input integer kind;
    case (kind)
      0: kind_depth = 128;
      1: kind_depth = 64;
      2: kind_depth = 32;
      default: kind_depth = 0;
    endcase
  endfunction
  function integer kind_width;
    input integer kind;
    case (kind)
      0: kind_width = 64;
      1: kind_width = 64;
      2: kind_width = 46;
      default: kind_width = 0;
    endcase
  endfunction
  function integer kind_area;
    input integer kind;
    case (kind)
      0: kind_area = 275;
      1: kind_area = 229;
      2: kind_area = 82;
      default: kind_area = 0;
    endcase
  endfunction

  `include "bxm_ram_tiling.vh"

  generate
    if (WIDTH * DEPTH > MAX_BITS) begin : g_macro
      // Address bits above the tiles are zero and unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire [AW+MA+RW-1:0] wr_addr_wide = {{(MA + RW) {1'b0}}, wr_addr};
      wire [AW+MA+RW-1:0] rd_addr_wide = {{(MA + RW) {1'b0}}, rd_addr};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [      MA-1:0] macro_wr_addr = wr_addr_wide[MA-1:0];
      wire [      MA-1:0] macro_rd_addr = rd_addr_wide[MA-1:0];
      wire [      RW-1:0] wr_row = wr_addr_wide[MA+RW-1:MA];
      wire [      RW-1:0] rd_row = rd_addr_wide[MA+RW-1:MA];
      wire [      LW-1:0] line_wr_data;
      wire [ ROWS*LW-1:0] row_rd_data;
      reg  [      RW-1:0] rd_row_reg;

      assign line_wr_data[WIDTH-1:0] = wr_data;
      if (LW > WIDTH) begin : g_pad
        assign line_wr_data[LW-1:WIDTH] = {(LW - WIDTH) {1'b0}};
      end

      // Row of the last read
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_reg <= rd_row;
        end
      end

      always @(*) begin
        rd_data = row_rd_data[rd_row_reg*LW+:WIDTH];
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        localparam [RW-1:0] ROW_INDEX = r;
        wire tile_wr_en = wr_en && (wr_row == ROW_INDEX);
        wire tile_rd_en = rd_en && (rd_row == ROW_INDEX);

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          wire [MWD-1:0] tile_wr_data = line_wr_data[c*MWD+:MWD];
          wire [MWD-1:0] tile_rd_data;

          assign row_rd_data[r*LW+c*MWD+:MWD] = tile_rd_data;

          if (KIND == 0) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (tile_wr_en),
                .waddr_in (macro_wr_addr),
                .wdata_in (tile_wr_data),
                .wmask_in ({MWD{1'b1}}),
                .rclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (macro_rd_addr),
                .rdata_out(tile_rd_data)
            );
          end else if (KIND == 1) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (tile_wr_en),
                .waddr_in (macro_wr_addr),
                .wdata_in (tile_wr_data),
                .wmask_in ({MWD{1'b1}}),
                .rclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (macro_rd_addr),
                .rdata_out(tile_rd_data)
            );
          end else if (KIND == 2) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (tile_wr_en),
                .waddr_in (macro_wr_addr),
                .wdata_in (tile_wr_data),
                .wmask_in ({MWD{1'b1}}),
                .rclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (macro_rd_addr),
                .rdata_out(tile_rd_data)
            );
          end
        end
      end
    end else begin : g_array
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];

      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data <= mem_reg[rd_addr];
        end
      end
    end
  endgenerate

  `undef BXM_RAM_TP_MACROS
`else
  // --------------------------------------------------------------------------
  // Behavioural array
  // --------------------------------------------------------------------------
  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];

  // Write port
  always @(posedge clk) begin
    if (wr_en) begin
      mem_reg[wr_addr] <= wr_data;
    end
  end

  // Read port
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem_reg[rd_addr];
    end
  end
`endif

endmodule
