// ============================================================================
// bxm_gl_cells.v : ASAP7 flip-flop models for Verilator and Yosys
// ============================================================================
// The platform's flip-flop models are built on sequential UDPs, which
// cannot be compiled for Verilator. These models keep the cell names, the
// pins and the clocked function only. Icarus runs the platform's own models.
// The stored bit is the D side, so a zero start state in an equivalence
// check matches the RTL register.

module DFFHQNx1_ASAP7_75t_R (
    output wire QN,
    input  wire D,
    input  wire CLK
);
  reg state_reg;

  always @(posedge CLK) state_reg <= D;

  assign QN = ~state_reg;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output wire QN,
    input  wire D,
    input  wire CLK
);
  reg state_reg;

  always @(posedge CLK) state_reg <= D;

  assign QN = ~state_reg;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output wire QN,
    input  wire D,
    input  wire CLK
);
  reg state_reg;

  always @(posedge CLK) state_reg <= D;

  assign QN = ~state_reg;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) Q <= D;
endmodule
