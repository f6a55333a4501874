// ============================================================================
// bxm_block_reset_sva.sv : block reset one cycle after its unit
// ============================================================================
module bxm_block_reset_sva #(
    parameter integer INPUTS = 1
) (
    input logic              clk,
    input logic              rst,
    input logic              block_rst,
    input logic [INPUTS-1:0] block_input
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // The block takes its reset from a register, so it is still in reset in the
  // unit's first cycle out of reset, which must send it nothing
  a_block_reset_follows :
  assert property ($past(rst) |-> block_rst);
  a_block_reset_idle :
  assert property (block_rst |-> block_input == '0);

  c_block_reset_end :
  cover property (block_rst);

  // Only a reset that meets a strobe tests the rule above. After a reset
  // from idle every strobe is low whatever the design does.
  c_block_reset_in_traffic :
  cover property (block_rst && $past(block_input != '0));

endmodule
