// ============================================================================
// bxm_check_sva.sv : one verdict per started job
// ============================================================================
`include "bxm_defs.vh"

module bxm_check_sva (
    input logic       clk,
    input logic       rst,
    input logic       chk_start_valid,
    input logic       chk_start_job,
    input logic       kill_valid,
    input logic       kill_job,
    input logic       chk_hdr_valid,
    input logic       chk_hdr_job,
    input logic [7:0] chk_hdr_status,
    input logic       chk_err_valid,
    input logic       chk_err_job,
    input logic [7:0] chk_err_status,
    input logic       chk_pass_valid,
    input logic       chk_pass_job,
    input logic       c_req_valid,
    input logic       c_req_ready,
    input logic [14:0] c_req_addr
);

  // Per job: started, verdict given, body class or pass given
  logic [1:0] open_reg;
  logic [1:0] verdict_reg;
  logic [1:0] ended_reg;
  logic [1:0] ok_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      open_reg    <= '0;
      verdict_reg <= '0;
      ended_reg   <= '0;
      ok_reg      <= '0;
    end else begin
      for (int j = 0; j < 2; j++) begin
        if (kill_valid && kill_job == j[0]) open_reg[j] <= 1'b0;
        if (chk_hdr_valid && chk_hdr_job == j[0]) begin
          verdict_reg[j] <= 1'b1;
          ok_reg[j]      <= chk_hdr_status == `BXM_ST_OK;
        end
        if ((chk_err_valid && chk_err_job == j[0]) || (chk_pass_valid && chk_pass_job == j[0]))
          ended_reg[j] <= 1'b1;
        if (chk_start_valid && chk_start_job == j[0]) begin
          open_reg[j]    <= 1'b1;
          verdict_reg[j] <= 1'b0;
          ended_reg[j]   <= 1'b0;
          ok_reg[j]      <= 1'b0;
        end
      end
    end
  end

  // One header verdict per started job, for a job still open
  a_verdict_open :
  assert property (@(posedge clk) disable iff (rst) chk_hdr_valid |-> open_reg[chk_hdr_job]);
  a_one_verdict :
  assert property (@(posedge clk) disable iff (rst) chk_hdr_valid |-> !verdict_reg[chk_hdr_job]);

  // One body class or one pass, only after an OK verdict
  a_body_after_ok :
  assert property (@(posedge clk) disable iff (rst)
                   chk_pass_valid |-> open_reg[chk_pass_job] && ok_reg[chk_pass_job]);
  a_one_end_pass :
  assert property (@(posedge clk) disable iff (rst) chk_pass_valid |-> !ended_reg[chk_pass_job]);
  a_one_end_err :
  assert property (@(posedge clk) disable iff (rst) chk_err_valid |-> !ended_reg[chk_err_job]);
  a_err_open :
  assert property (@(posedge clk) disable iff (rst) chk_err_valid |-> open_reg[chk_err_job]);
  a_err_after_ok :
  assert property (@(posedge clk) disable iff (rst) chk_err_valid |-> ok_reg[chk_err_job]);
  a_err_class :
  assert property (@(posedge clk) disable iff (rst)
                   chk_err_valid |-> chk_err_status inside {`BXM_ST_CRC, `BXM_ST_RANGE});
  a_hdr_class :
  assert property (@(posedge clk) disable iff (rst)
                   chk_hdr_valid |-> chk_hdr_status inside {`BXM_ST_OK, `BXM_ST_PARAM,
                   `BXM_ST_LIMBS, `BXM_ST_GALOIS, `BXM_ST_NOISE});

  // Constant requests held until taken
  a_creq_hold :
  assert property (@(posedge clk) disable iff (rst)
                   c_req_valid && !c_req_ready |=> c_req_valid && $stable(c_req_addr));

endmodule

bind bxm_check bxm_check_sva u_bxm_check_sva (
    .clk            (clk),
    .rst            (rst),
    .chk_start_valid(chk_start_valid),
    .chk_start_job  (chk_start_job),
    .kill_valid     (kill_valid),
    .kill_job       (kill_job),
    .chk_hdr_valid  (chk_hdr_valid),
    .chk_hdr_job    (chk_hdr_job),
    .chk_hdr_status (chk_hdr_status),
    .chk_err_valid  (chk_err_valid),
    .chk_err_job    (chk_err_job),
    .chk_err_status (chk_err_status),
    .chk_pass_valid (chk_pass_valid),
    .chk_pass_job   (chk_pass_job),
    .c_req_valid    (c_req_valid),
    .c_req_ready    (c_req_ready),
    .c_req_addr     (c_req_addr)
);
