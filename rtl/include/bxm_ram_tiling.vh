// ============================================================================
// bxm_ram_tiling.vh : macro choice and tile shape of the RAM wrappers
// ============================================================================
// Included inside the body of bxm_ram_sp and bxm_ram_tp, after each has
// declared KINDS and its kind_depth, kind_width and kind_area table. It has no
// include guard because each wrapper needs its own copy.

// ----------------------------------------------------------------------------
// Selection
// ----------------------------------------------------------------------------
// The flow refuses an inferred array over MAX_BITS. The kind with the least
// macro area plus MACRO_COST per macro (halo and pin access) is chosen.
localparam integer MAX_BITS = 4096;
localparam integer MACRO_COST = 250;

function integer kind_cost;
  input integer kind;
  integer rows;
  integer cols;
  begin
    rows      = (DEPTH + kind_depth(kind) - 1) / kind_depth(kind);
    cols      = (WIDTH + kind_width(kind) - 1) / kind_width(kind);
    kind_cost = rows * cols * (kind_area(kind) + MACRO_COST);
  end
endfunction

function integer best_kind;
  input integer first;
  integer kind;
  begin
    best_kind = first;
    for (kind = first + 1; kind < KINDS; kind = kind + 1) begin
      if (kind_cost(kind) < kind_cost(best_kind)) begin
        best_kind = kind;
      end
    end
  end
endfunction

// ----------------------------------------------------------------------------
// Tile shape
// ----------------------------------------------------------------------------
localparam integer KIND = best_kind(0);
localparam integer MD = kind_depth(KIND);
localparam integer MWD = kind_width(KIND);
localparam integer MA = $clog2(MD);
localparam integer ROWS = (DEPTH + MD - 1) / MD;
localparam integer COLS = (WIDTH + MWD - 1) / MWD;
localparam integer RW = (ROWS <= 2) ? 1 : $clog2(ROWS);
localparam integer LW = COLS * MWD;
