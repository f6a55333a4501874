// ============================================================================
// bxm_sksc_const_sva.sv : constant load checks of bxm_sksc
// ============================================================================
module bxm_sksc_const_sva (
    input logic       clk,
    input logic       rst,
    input logic       flushing,
    input logic       quiet,
    input logic       c_req_valid,
    input logic [8:0] loader_pending,
    input logic       loader_hold,
    input logic       loader_aborted,
    input logic       fold_issue,
    input logic       fold_busy,
    input logic       fold_pending
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // The loader sees the kill in its own cycle, so the block's fold, which
  // takes the abort from a register, issues nothing once the unit flushes
  a_flush_aborted :
  assert property (flushing |-> loader_aborted);
  a_no_fold_aborted :
  assert property (loader_aborted |-> !fold_issue);

  // A flush ends with no constant request offered or outstanding and the
  // fold idle, including a request taken in the cycle of the kill
  a_flush_end_clear :
  assert property (flushing && quiet |->
      !c_req_valid && loader_pending == 9'd0 && !loader_hold && !fold_busy);

  c_flush_end :
  cover property (flushing && quiet);

  // A kill after the last slot word and before the last fold
  c_fold_aborted :
  cover property (loader_aborted && fold_pending);

endmodule
