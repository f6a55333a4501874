// ============================================================================
// bxm_spad_arb.v : scratchpad requester arbiter and request select
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_spad_defs.vh"

module bxm_spad_arb #(
    parameter LANES = 64,
    parameter NREQ  = 8,
    parameter IW    = (NREQ <= 2) ? 1 : $clog2(NREQ),
    parameter CLW   = $clog2(NREQ + 1)
) (
    input  wire                             clk,
    input  wire                             rst,
    // Requesters
    input  wire [                 NREQ-1:0] req_valid,
    input  wire [                 NREQ-1:0] req_write,
    input  wire [                 NREQ-1:0] req_mode,
    input  wire [      NREQ*`BXM_JOB_W-1:0] req_job,
    input  wire [       NREQ*`BXM_LP_W-1:0] req_lp,
    input  wire [ NREQ*`BXM_SPAD_ROW_W-1:0] req_row,
    input  wire [NREQ*`BXM_LOGN_CODE_W-1:0] req_logn,
    input  wire [   NREQ*LANES*`BXM_MW-1:0] req_wdata,
    output reg  [                 NREQ-1:0] grant,
    // Scrub rows
    input  wire                             scrub_valid,
    input  wire [            `BXM_LP_W-1:0] scrub_lp,
    input  wire [      `BXM_SPAD_ROW_W-1:0] scrub_row,
    input  wire [     `BXM_LOGN_CODE_W-1:0] scrub_logn,
    // Granted request, one cycle after the grant
    output reg                              sel_valid_reg,
    output reg  [                  CLW-1:0] sel_client_reg,
    output reg                              sel_write_reg,
    output reg                              sel_mode_reg,
    output reg  [           `BXM_JOB_W-1:0] sel_job_reg,
    output reg  [            `BXM_LP_W-1:0] sel_lp_reg,
    output reg  [      `BXM_SPAD_ROW_W-1:0] sel_row_reg,
    output reg  [     `BXM_LOGN_CODE_W-1:0] sel_logn_reg,
    output reg  [        LANES*`BXM_MW-1:0] sel_wdata_reg
);

  localparam integer JW = `BXM_JOB_W;
  localparam integer LPW = `BXM_LP_W;
  localparam integer ROWW = `BXM_SPAD_ROW_W;
  localparam integer NW = `BXM_LOGN_CODE_W;
  localparam integer DW = LANES * `BXM_MW;
  localparam integer LAST_I = NREQ - 1;
  localparam integer SCRUB_CLIENT = NREQ;
  localparam [IW-1:0] LAST_CLIENT = LAST_I[IW-1:0];

  // ==========================================================================
  // Grant
  // ==========================================================================
  // Only the valid bits decide the grant, so the handshake stays in the cycle
  // of the request while the wide buses are registered first and selected one
  // cycle later.
  reg     [IW-1:0] last_reg;
  reg              pick_found;
  reg     [IW-1:0] pick;

  integer          i;

  // Round-robin pick over clients 1 and up
  // The search starts just above the last round-robin grant and wraps.
  always @(*) begin
    pick_found = 1'b0;
    pick       = {IW{1'b0}};
    for (i = 1; i < NREQ; i = i + 1) begin
      if (!pick_found && req_valid[i] && (i > last_reg)) begin
        pick_found = 1'b1;
        pick       = i[IW-1:0];
      end
    end
    for (i = 1; i < NREQ; i = i + 1) begin
      if (!pick_found && req_valid[i]) begin
        pick_found = 1'b1;
        pick       = i[IW-1:0];
      end
    end
  end

  // Grant, client 0 first
  // Nothing is granted in reset, so no transfer is taken by logic in reset.
  always @(*) begin
    grant = {NREQ{1'b0}};
    if (!rst) begin
      if (req_valid[0]) begin
        grant[0] = 1'b1;
      end else if (pick_found) begin
        grant[pick] = 1'b1;
      end
    end
  end

  wire scrub_grant = !rst && scrub_valid && (req_valid == {NREQ{1'b0}});

  // Round-robin state
  always @(posedge clk) begin
    if (rst) begin
      last_reg <= LAST_CLIENT;
    end else if (!req_valid[0] && pick_found) begin
      last_reg <= pick;
    end
  end

  // ==========================================================================
  // Registered requests and grant
  // ==========================================================================
  reg [       NREQ:0] grant_reg;
  reg [     NREQ-1:0] write_reg;
  reg [     NREQ-1:0] mode_reg;
  reg [  NREQ*JW-1:0] job_reg;
  reg [ NREQ*LPW-1:0] lp_reg;
  reg [NREQ*ROWW-1:0] row_reg;
  reg [  NREQ*NW-1:0] logn_reg;
  reg [  NREQ*DW-1:0] wdata_reg;
  reg [      LPW-1:0] scrub_lp_reg;
  reg [     ROWW-1:0] scrub_row_reg;
  reg [       NW-1:0] scrub_logn_reg;

  always @(posedge clk) begin
    if (rst) begin
      grant_reg <= {(NREQ + 1) {1'b0}};
    end else begin
      grant_reg <= {scrub_grant, grant};
    end
  end

  // Payloads are taken in every cycle, so no wide enable hangs on the grant
  always @(posedge clk) begin
    write_reg      <= req_write;
    mode_reg       <= req_mode;
    job_reg        <= req_job;
    lp_reg         <= req_lp;
    row_reg        <= req_row;
    logn_reg       <= req_logn;
    wdata_reg      <= req_wdata;
    scrub_lp_reg   <= scrub_lp;
    scrub_row_reg  <= scrub_row;
    scrub_logn_reg <= scrub_logn;
  end

  // ==========================================================================
  // Request select
  // ==========================================================================
  reg     [ CLW-1:0] select_client;
  reg                select_write;
  reg                select_mode;
  reg     [  JW-1:0] select_job;
  reg     [ LPW-1:0] select_lp;
  reg     [ROWW-1:0] select_row;
  reg     [  NW-1:0] select_logn;
  reg     [  DW-1:0] select_wdata;

  integer            c;

  always @(*) begin
    select_client = SCRUB_CLIENT[CLW-1:0];
    select_write  = grant_reg[NREQ];
    select_mode   = `BXM_SPAD_ROW;
    select_job    = {JW{1'b0}};
    select_lp     = {LPW{grant_reg[NREQ]}} & scrub_lp_reg;
    select_row    = {ROWW{grant_reg[NREQ]}} & scrub_row_reg;
    select_logn   = {NW{grant_reg[NREQ]}} & scrub_logn_reg;
    select_wdata  = {DW{1'b0}};
    for (c = 0; c < NREQ; c = c + 1) begin
      if (grant_reg[c]) begin
        select_client = c[CLW-1:0];
      end
      select_write = select_write | (grant_reg[c] & write_reg[c]);
      select_mode  = select_mode | (grant_reg[c] & mode_reg[c]);
      select_job   = select_job | ({JW{grant_reg[c]}} & job_reg[c*JW+:JW]);
      select_lp    = select_lp | ({LPW{grant_reg[c]}} & lp_reg[c*LPW+:LPW]);
      select_row   = select_row | ({ROWW{grant_reg[c]}} & row_reg[c*ROWW+:ROWW]);
      select_logn  = select_logn | ({NW{grant_reg[c]}} & logn_reg[c*NW+:NW]);
      select_wdata = select_wdata | ({DW{grant_reg[c]}} & wdata_reg[c*DW+:DW]);
    end
  end

  wire granted = (grant_reg != {(NREQ + 1) {1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      sel_valid_reg <= 1'b0;
    end else begin
      sel_valid_reg <= granted;
    end
  end

  always @(posedge clk) begin
    sel_client_reg <= select_client;
    sel_write_reg  <= select_write;
    sel_mode_reg   <= select_mode;
    sel_job_reg    <= select_job;
    sel_lp_reg     <= select_lp;
    sel_row_reg    <= select_row;
    sel_logn_reg   <= select_logn;
    sel_wdata_reg  <= select_wdata;
  end

endmodule
