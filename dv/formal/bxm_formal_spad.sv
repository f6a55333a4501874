// ============================================================================
// bxm_formal_spad.sv : scratchpad arbiter with free requesters
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_spad_defs.vh"

module bxm_formal_spad #(
    parameter LANES = 2,
    parameter NREQ  = `BXM_SPAD_NREQ
) (
    input wire                             clk,
    input wire                             rst_in,
    input wire [                 NREQ-1:0] req_valid,
    input wire [                 NREQ-1:0] req_write,
    input wire [                 NREQ-1:0] req_mode,
    input wire [      NREQ*`BXM_JOB_W-1:0] req_job,
    input wire [       NREQ*`BXM_LP_W-1:0] req_lp,
    input wire [ NREQ*`BXM_SPAD_ROW_W-1:0] req_row,
    input wire [NREQ*`BXM_LOGN_CODE_W-1:0] req_logn,
    input wire [   NREQ*LANES*`BXM_MW-1:0] req_wdata,
    input wire                             scrub_valid,
    input wire [            `BXM_LP_W-1:0] scrub_lp,
    input wire [      `BXM_SPAD_ROW_W-1:0] scrub_row,
    input wire [     `BXM_LOGN_CODE_W-1:0] scrub_logn
);

  localparam integer DW = LANES * `BXM_MW;
  localparam integer CLW = $clog2(NREQ + 1);

  // ==========================================================================
  // Reset, first cycle and then free
  // ==========================================================================
  reg  init_reg = 1'b1;
  wire rst = init_reg || rst_in;

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  // ==========================================================================
  // Arbiter
  // ==========================================================================
  wire [            NREQ-1:0] grant;
  wire                        scrub_grant;
  wire                        sel_valid;
  wire [             CLW-1:0] sel_client;
  wire                        sel_write;
  wire                        sel_mode;
  wire [      `BXM_JOB_W-1:0] sel_job;
  wire [       `BXM_LP_W-1:0] sel_lp;
  wire [ `BXM_SPAD_ROW_W-1:0] sel_row;
  wire [`BXM_LOGN_CODE_W-1:0] sel_logn;
  wire [              DW-1:0] sel_wdata;

  bxm_spad_arb #(
      .LANES(LANES),
      .NREQ (NREQ)
  ) u_arb (
      .clk           (clk),
      .rst           (rst),
      .req_valid     (req_valid),
      .req_write     (req_write),
      .req_mode      (req_mode),
      .req_job       (req_job),
      .req_lp        (req_lp),
      .req_row       (req_row),
      .req_logn      (req_logn),
      .req_wdata     (req_wdata),
      .grant         (grant),
      .scrub_valid   (scrub_valid),
      .scrub_lp      (scrub_lp),
      .scrub_row     (scrub_row),
      .scrub_logn    (scrub_logn),
      .sel_valid_reg (sel_valid),
      .sel_client_reg(sel_client),
      .sel_write_reg (sel_write),
      .sel_mode_reg  (sel_mode),
      .sel_job_reg   (sel_job),
      .sel_lp_reg    (sel_lp),
      .sel_row_reg   (sel_row),
      .sel_logn_reg  (sel_logn),
      .sel_wdata_reg (sel_wdata)
  );

  // Scrub grant as bxm_spad decodes it next to the arbiter
  assign scrub_grant = !rst && scrub_valid && (req_valid == {NREQ{1'b0}});

  // ==========================================================================
  // Granted request, two cycles on
  // ==========================================================================
  reg     [      CLW-1:0] want_client;
  reg                     want_write;
  reg     [       DW-1:0] want_wdata;
  reg     [`BXM_LP_W-1:0] want_lp;
  integer                 c;

  always @(*) begin
    want_client = NREQ[CLW-1:0];
    want_write  = scrub_grant;
    want_wdata  = {DW{1'b0}};
    want_lp     = scrub_lp;
    for (c = 0; c < NREQ; c = c + 1) begin
      if (grant[c]) begin
        want_client = c[CLW-1:0];
        want_write  = req_write[c];
        want_wdata  = req_wdata[c*DW+:DW];
        want_lp     = req_lp[c*`BXM_LP_W+:`BXM_LP_W];
      end
    end
  end

  reg                 first_valid_reg;
  reg [      CLW-1:0] first_client_reg;
  reg                 first_write_reg;
  reg [       DW-1:0] first_wdata_reg;
  reg [`BXM_LP_W-1:0] first_lp_reg;
  reg                 second_valid_reg;
  reg [      CLW-1:0] second_client_reg;
  reg                 second_write_reg;
  reg [       DW-1:0] second_wdata_reg;
  reg [`BXM_LP_W-1:0] second_lp_reg;

  always @(posedge clk) begin
    if (rst) begin
      first_valid_reg  <= 1'b0;
      second_valid_reg <= 1'b0;
    end else begin
      first_valid_reg  <= (grant != {NREQ{1'b0}}) || scrub_grant;
      second_valid_reg <= first_valid_reg;
    end
    first_client_reg  <= want_client;
    first_write_reg   <= want_write;
    first_wdata_reg   <= want_wdata;
    first_lp_reg      <= want_lp;
    second_client_reg <= first_client_reg;
    second_write_reg  <= first_write_reg;
    second_wdata_reg  <= first_wdata_reg;
    second_lp_reg     <= first_lp_reg;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire [NREQ:0] owners = {scrub_grant, grant};

  a_one_owner :
  assert property (@(posedge clk) (owners & (owners - 1'b1)) == {(NREQ + 1) {1'b0}});

  a_grant_requested :
  assert property (@(posedge clk) (grant & ~req_valid) == {NREQ{1'b0}});

  a_scrub_idle :
  assert property (@(posedge clk) !scrub_grant || (scrub_valid && (req_valid == {NREQ{1'b0}})));

  a_ntt_first :
  assert property (@(posedge clk) rst || !req_valid[`BXM_SPAD_NTT] || grant[`BXM_SPAD_NTT]);

  a_work_conserving :
  assert property (@(posedge clk) rst || (req_valid == {NREQ{1'b0}}) || (grant != {NREQ{1'b0}}));

  a_no_grant_in_reset :
  assert property (@(posedge clk) !rst || (owners == {(NREQ + 1) {1'b0}}));

  a_select_in_order :
  assert property (@(posedge clk) rst || (sel_valid == second_valid_reg));

  a_select_owner :
  assert property (@(posedge clk) rst || !sel_valid ||
      ((sel_client == second_client_reg) && (sel_write == second_write_reg) &&
       (sel_wdata == second_wdata_reg) && (sel_lp == second_lp_reg)));

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_all_requesting :
  cover property (@(posedge clk) !rst && (req_valid == {NREQ{1'b1}}) && sel_valid && sel_write);

  c_scrub_write :
  cover property (@(posedge clk) !rst && sel_valid && (sel_client == NREQ[CLW-1:0]));

  wire unused_sel = ^{sel_mode, sel_job, sel_row, sel_logn};

endmodule
