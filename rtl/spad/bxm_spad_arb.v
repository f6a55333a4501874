// ============================================================================
// bxm_spad_arb.v : scratchpad requester arbiter
// ============================================================================
module bxm_spad_arb #(
    parameter NREQ = 8,
    parameter IW   = (NREQ <= 2) ? 1 : $clog2(NREQ)
) (
    input  wire            clk,
    input  wire            rst,
    input  wire [NREQ-1:0] req_valid,
    input  wire            scrub_valid,
    output reg  [NREQ-1:0] grant,
    output wire            scrub_grant,
    output wire            any_grant
);

  localparam integer LAST_I = NREQ - 1;
  localparam [IW-1:0] LAST_CLIENT = LAST_I[IW-1:0];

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

  assign scrub_grant = !rst && scrub_valid && (req_valid == {NREQ{1'b0}});
  assign any_grant   = (grant != {NREQ{1'b0}}) || scrub_grant;

  // Round-robin state
  always @(posedge clk) begin
    if (rst) begin
      last_reg <= LAST_CLIENT;
    end else if (!req_valid[0] && pick_found) begin
      last_reg <= pick;
    end
  end

endmodule
