// ============================================================================
// bxm_uop_port_sva.sv : micro-op port checks of every datapath unit
// ============================================================================
module bxm_uop_port_sva #(
    parameter integer UOP_W    = 96,
    parameter integer OPEN_MAX = 1
) (
    input logic             clk,
    input logic             rst,
    input logic             uop_valid,
    input logic             uop_ready,
    input logic [UOP_W-1:0] uop,
    input logic             uop_job,
    input logic             uop_done,
    input logic             kill_valid,
    input logic             kill_job,
    input logic             kill_ack
);

  localparam integer ACK_CYCLES = 100;

  // One slot more than the unit may hold, so an overrun shows in the count
  localparam integer SLOTS = OPEN_MAX + 1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // --------------------------------------------------------------------------
  // Handshake
  // --------------------------------------------------------------------------
  // Checked in the first reset cycle as well, because the ready decodes rst
  a_no_accept_in_reset: assert property (disable iff (1'b0) rst |-> !uop_ready);

  a_uop_stable: assert property (uop_valid && !uop_ready |=> !uop_valid || $stable(uop));

  // --------------------------------------------------------------------------
  // Open micro-ops
  // --------------------------------------------------------------------------
  // Jobs of the accepted micro-ops not yet done, oldest first. A done in the
  // cycle of a kill belongs to a micro-op taken before it, and a kill drops
  // every open micro-op of its job, including one taken in the same cycle.
  logic job_reg [SLOTS];
  logic job_next[SLOTS];
  int   count_reg;
  int   count_next;
  int   kept;

  always_comb begin
    job_next   = job_reg;
    count_next = count_reg;
    kept       = 0;

    if (uop_done && count_next > 0) begin
      for (int i = 0; i < SLOTS - 1; i++) job_next[i] = job_next[i+1];
      count_next = count_next - 1;
    end

    if (uop_valid && uop_ready && count_next < SLOTS) begin
      job_next[count_next] = uop_job;
      count_next = count_next + 1;
    end

    if (kill_valid) begin
      for (int i = 0; i < SLOTS; i++) begin
        if (i < count_next && job_next[i] != kill_job) begin
          job_next[kept] = job_next[i];
          kept = kept + 1;
        end
      end
      count_next = kept;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      count_reg <= 0;
    end else begin
      count_reg <= count_next;
    end
    job_reg <= job_next;
  end

  a_done_open: assert property (uop_done |-> count_reg != 0);
  a_open_bound: assert property (count_reg <= OPEN_MAX);

  // --------------------------------------------------------------------------
  // Kill
  // --------------------------------------------------------------------------
  a_kill_ack: assert property (kill_valid |-> ##[1:ACK_CYCLES] kill_ack);

  c_kill_open: cover property (kill_valid && count_reg != 0);
  c_offer_waits: cover property (uop_valid && !uop_ready);

endmodule
