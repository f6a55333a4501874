// ============================================================================
// bxm_unit_resp.sv : behavioural scratchpad and constant port for unit benches
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_spad_defs.vh"
`include "bxm_regs_defs.vh"
`include "bxm_slot_defs.vh"

module bxm_unit_resp #(
    parameter int    LANES = 64,
    parameter int    MW    = `BXM_MW,
    parameter int    LPS   = 32,
    parameter int    NMAX  = 16384,
    parameter int    SLOTS = `BXM_NSLOTS,
    parameter string UNIT  = "unit"
) (
    input  logic                 clk,
    input  logic                 rst,
    // Scratchpad port
    input  logic                 req_valid,
    output logic                 req_ready,
    input  logic                 req_write,
    input  logic                 req_mode,
    input  logic [`BXM_LP_W-1:0] req_lp,
    input  logic [          9:0] req_row,
    input  logic [          1:0] req_logn,
    input  logic [ LANES*MW-1:0] req_wdata,
    output logic                 rd_valid,
    output logic [ LANES*MW-1:0] rd_data,
    // Constant port
    input  logic                 c_req_valid,
    output logic                 c_req_ready,
    input  logic [         14:0] c_req_addr,
    output logic                 c_rsp_valid,
    output logic [         63:0] c_rsp_data
);

  localparam int RD_LAT = `BXM_SPAD_RD_LAT;
  localparam int CP_LAT = `BXM_CP_LATENCY;
  localparam int ROW_W = LANES * MW;
  localparam int WORDS = `BXM_SLOT_WORDS;

  // ==========================================================================
  // Settings, written by the bench
  // ==========================================================================
  int          grant_percent = 70;
  int          const_percent = 60;
  bit          allow_row = 1'b1;
  bit          allow_stride = 1'b1;
  int          logn_code = -1;
  bit          readable [LPS];
  bit          writable [LPS];
  int          only_slot = -1;
  int          slots_used = SLOTS;
  bit          check_caddr = 1'b0;
  logic [14:0] expect_caddr;

  // Contents and counters
  logic [MW-1:0] mem  [LPS][NMAX];
  logic [  63:0] words[SLOTS*WORDS];
  int            row_reads = 0;
  int            row_writes = 0;
  int            const_reads = 0;

  initial begin
    foreach (readable[lp]) readable[lp] = 1'b1;
    foreach (writable[lp]) writable[lp] = 1'b1;
  end

  // Every LP readable and writable again
  function automatic void open_all();
    foreach (readable[lp]) readable[lp] = 1'b1;
    foreach (writable[lp]) writable[lp] = 1'b1;
  endfunction

  // Only the LPs in [lo, hi] readable, or writable
  function automatic void read_window(input int lo, input int hi);
    foreach (readable[lp]) readable[lp] = (lp >= lo) && (lp <= hi);
  endfunction

  function automatic void write_window(input int lo, input int hi);
    foreach (writable[lp]) writable[lp] = (lp >= lo) && (lp <= hi);
  endfunction

  // ==========================================================================
  // Layout of the scratchpad port
  // ==========================================================================
  // Row r holds coefficients r LANES + j. A stride row k holds (a0 + j) G + b
  // with b = k / (A / LANES) and a0 = (k mod (A / LANES)) LANES.
  function automatic int coefficient(input logic mode, input int code, input int row, input int lane);
    int n;
    int group_size;
    int rows_per_group;
    n = 4096 << code;
    if (mode == `BXM_SPAD_ROW) return row * LANES + lane;
    group_size = (code == 0) ? 64 : 128;
    rows_per_group = (n / group_size) / LANES;
    return ((row % rows_per_group) * LANES + lane) * group_size + row / rows_per_group;
  endfunction

  // ==========================================================================
  // Scratchpad, fixed read latency and random grant gaps
  // ==========================================================================
  logic [ ROW_W-1:0] rd_pipe      [RD_LAT];
  logic [RD_LAT-1:0] rd_pipe_valid;

  always @(posedge clk) begin
    if (rst) begin
      req_ready     <= 1'b0;
      rd_pipe_valid <= '0;
    end else begin
      if (req_valid && req_ready) begin
        int lp;
        int code;
        lp   = int'(req_lp);
        code = int'(req_logn);
        if (req_mode == `BXM_SPAD_ROW && !allow_row) $fatal(1, "row-mode request from %s", UNIT);
        if (req_mode == `BXM_SPAD_STRIDE && !allow_stride) $fatal(1, "stride request from %s", UNIT);
        if (code > 2) $fatal(1, "%s: logn code %0d", UNIT, code);
        if (logn_code >= 0 && code != logn_code) $fatal(1, "%s: wrong logn code %0d", UNIT, code);
        if ((4096 << code) > NMAX) $fatal(1, "%s: N %0d beyond the bench", UNIT, 4096 << code);
        if ((int'(req_row) + 1) * LANES > (4096 << code)) $fatal(1, "%s: row %0d out of range", UNIT, req_row);
        if (lp >= LPS) $fatal(1, "%s: LP %0d outside the bench", UNIT, lp);
        if (req_write) begin
          if (!writable[lp]) $fatal(1, "%s: write to LP %0d", UNIT, lp);
          for (int j = 0; j < LANES; j++) begin
            mem[lp][coefficient(req_mode, code, int'(req_row), j)] = req_wdata[j*MW+:MW];
          end
          row_writes++;
        end else begin
          if (!readable[lp]) $fatal(1, "%s: read of LP %0d", UNIT, lp);
          for (int j = 0; j < LANES; j++) begin
            rd_pipe[0][j*MW+:MW] <= mem[lp][coefficient(req_mode, code, int'(req_row), j)];
          end
          row_reads++;
        end
      end
      rd_pipe_valid[0] <= req_valid && req_ready && !req_write;
      for (int s = 1; s < RD_LAT; s++) begin
        rd_pipe[s]       <= rd_pipe[s-1];
        rd_pipe_valid[s] <= rd_pipe_valid[s-1];
      end
      req_ready <= ($urandom_range(99) < grant_percent);
    end
  end

  assign rd_valid = rd_pipe_valid[RD_LAT-1];
  assign rd_data  = rd_pipe[RD_LAT-1];

  // ==========================================================================
  // Constant port, in order, fixed latency
  // ==========================================================================
  // With only_slot set the bench holds one slot image at word 0 and every
  // read must name that slot. Otherwise the image of slot s starts at word
  // s WORDS and the slot must be below slots_used.
  logic [      63:0] c_pipe      [CP_LAT];
  logic [CP_LAT-1:0] c_pipe_valid;

  always @(posedge clk) begin
    if (rst) begin
      c_req_ready  <= 1'b0;
      c_pipe_valid <= '0;
    end else begin
      if (c_req_valid && c_req_ready) begin
        int slot;
        slot = int'(c_req_addr[14:12]);
        if (only_slot >= 0 && slot != only_slot) $fatal(1, "%s: constant read from slot %0d", UNIT, slot);
        if (only_slot < 0 && slot >= slots_used) $fatal(1, "%s: constant read of slot %0d", UNIT, slot);
        if (check_caddr && c_req_addr !== expect_caddr) begin
          $fatal(1, "%s: constant address %0h, expected %0h", UNIT, c_req_addr, expect_caddr);
        end
        c_pipe[0] <= words[((only_slot >= 0) ? 0 : slot * WORDS) + int'(c_req_addr[11:0])];
        const_reads++;
      end
      c_pipe_valid[0] <= c_req_valid && c_req_ready;
      for (int s = 1; s < CP_LAT; s++) begin
        c_pipe[s]       <= c_pipe[s-1];
        c_pipe_valid[s] <= c_pipe_valid[s-1];
      end
      c_req_ready <= ($urandom_range(99) < const_percent);
    end
  end

  assign c_rsp_valid = c_pipe_valid[CP_LAT-1];
  assign c_rsp_data  = c_pipe[CP_LAT-1];

endmodule
