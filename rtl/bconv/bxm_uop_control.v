// ============================================================================
// bxm_uop_control.v : micro-op state and kill answer of a MAC unit
// ============================================================================
module bxm_uop_control (
    input  wire clk,
    input  wire rst,
    // Micro-ops
    input  wire uop_valid,
    output wire uop_ready,
    input  wire uop_job,
    output wire uop_done,
    input  wire kill_valid,
    input  wire kill_job,
    output wire kill_ack,
    // Unit progress
    input  wire const_ready,
    input  wire finish,
    input  wire quiet,
    output wire accept,
    output wire kill_hit,
    output wire run_start,
    output wire running,
    output wire flushing,
    output wire job
);

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_CONST = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;
  localparam [1:0] ST_FLUSH = 2'd3;

  reg [1:0] state_reg;
  reg       job_reg;
  reg       done_reg;
  reg       ack_reg;
  reg       other_ack_reg;

  assign accept = uop_valid && uop_ready;
  assign kill_hit = kill_valid && (state_reg != ST_IDLE) && (kill_job == job_reg);
  assign uop_ready = !rst && (state_reg == ST_IDLE) && !kill_valid;
  assign run_start = (state_reg == ST_CONST) && const_ready && !kill_hit;
  assign running = (state_reg == ST_RUN);
  assign flushing = (state_reg == ST_FLUSH);
  assign job = job_reg;

  always @(posedge clk) begin
    if (accept) job_reg <= uop_job;
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg     <= ST_IDLE;
      done_reg      <= 1'b0;
      ack_reg       <= 1'b0;
      other_ack_reg <= 1'b0;
    end else begin
      done_reg <= finish && running && !kill_hit;

      // A kill of the held job is answered once everything is quiet, any
      // other kill one cycle later, so two answers never share a pulse
      ack_reg  <= (flushing && quiet) || other_ack_reg;
      if (kill_valid && !kill_hit) begin
        other_ack_reg <= 1'b1;
      end else if (!(flushing && quiet)) begin
        other_ack_reg <= 1'b0;
      end

      case (state_reg)
        ST_IDLE: begin
          if (accept) state_reg <= ST_CONST;
        end
        ST_CONST: begin
          if (kill_hit) begin
            state_reg <= ST_FLUSH;
          end else if (const_ready) begin
            state_reg <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (kill_hit) begin
            state_reg <= ST_FLUSH;
          end else if (finish) begin
            state_reg <= ST_IDLE;
          end
        end
        default: begin
          if (quiet) state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  assign uop_done = done_reg;
  assign kill_ack = ack_reg;

endmodule
