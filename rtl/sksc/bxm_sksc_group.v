// ============================================================================
// bxm_sksc_group.v : slice group with its broadcast registers
// ============================================================================
module bxm_sksc_group #(
    parameter SLICES = 4,
    parameter MW     = 36
) (
    input  wire                 clk,
    input  wire                 rst,
    // Operand select, issue stage plus one
    input  wire                 src_x,
    input  wire                 src_y,
    input  wire                 src_v,
    input  wire                 src_w,
    input  wire [          2:0] src_slot,
    input  wire                 src_buf,
    input  wire [       MW-1:0] operand_b,
    input  wire [       MW-1:0] operand_alt,
    // Lane inputs, issue stage plus two on
    input  wire                 mul_valid,
    input  wire                 acc_valid,
    input  wire                 acc_first,
    input  wire [       MW-1:0] addend,
    input  wire                 red_valid,
    input  wire [       MW+4:0] red_mu,
    input  wire [       MW-1:0] red_p,
    // Register writes
    input  wire [       MW-1:0] msk,
    input  wire                 v_write,
    input  wire                 gamma_write,
    input  wire [          2:0] write_slot,
    input  wire                 write_buf,
    // Rows of this group
    input  wire [SLICES*MW-1:0] x_data,
    input  wire [SLICES*MW-1:0] y_data,
    input  wire [SLICES*MW-1:0] w_data,
    output wire [SLICES*MW-1:0] out_r
);

  // --------------------------------------------------------------------------
  // Group registers
  // --------------------------------------------------------------------------
  // Each group of slices takes every broadcast from its own copy of the
  // register, because one copy cannot reach slices several hundred um apart
  // in a cycle. All copies load the same value. The keep attribute stops
  // Yosys from merging them.
  localparam integer MUW = MW + 5;

  reg           src_x_reg;
  reg           src_y_reg;
  reg           src_v_reg;
  reg           src_w_reg;
  reg [    2:0] src_slot_reg;
  reg           src_buf_reg;
  reg [ MW-1:0] b_reg;
  reg [ MW-1:0] alt_reg;
  reg           mul_valid_reg;
  reg           acc_valid_reg;
  reg           acc_first_reg;
  reg [ MW-1:0] addend_copy_reg;
  reg           red_valid_reg;
  reg [MUW-1:0] mu_reg;
  reg [ MW-1:0] p_reg;
  reg [ MW-1:0] msk_reg;
  reg           v_write_reg;
  reg           gamma_write_reg;
  reg [    2:0] write_slot_reg;
  reg           write_buf_reg;
  reg           rst_reg;

  // Slice reset
  // The slices leave reset a cycle after the unit, which is idle in that
  // cycle and sends them no strobe.
  (* keep *)
  always @(posedge clk) begin
    rst_reg <= rst;
  end

  // Strobes
  (* keep *)
  always @(posedge clk) begin
    if (rst) begin
      mul_valid_reg   <= 1'b0;
      acc_valid_reg   <= 1'b0;
      red_valid_reg   <= 1'b0;
      v_write_reg     <= 1'b0;
      gamma_write_reg <= 1'b0;
    end else begin
      mul_valid_reg   <= mul_valid;
      acc_valid_reg   <= acc_valid;
      red_valid_reg   <= red_valid;
      v_write_reg     <= v_write;
      gamma_write_reg <= gamma_write;
    end
  end

  // Selects and data, each loaded a stage ahead of its use
  (* keep *)
  always @(posedge clk) begin
    src_x_reg       <= src_x;
    src_y_reg       <= src_y;
    src_v_reg       <= src_v;
    src_w_reg       <= src_w;
    src_slot_reg    <= src_slot;
    src_buf_reg     <= src_buf;
    b_reg           <= operand_b;
    alt_reg         <= operand_alt;
    acc_first_reg   <= acc_first;
    addend_copy_reg <= addend;
    mu_reg          <= red_mu;
    p_reg           <= red_p;
    msk_reg         <= msk;
    write_slot_reg  <= write_slot;
    write_buf_reg   <= write_buf;
  end

  // --------------------------------------------------------------------------
  // Slices
  // --------------------------------------------------------------------------
  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      bxm_sksc_slice #(
          .MW(MW)
      ) u_slice (
          .clk        (clk),
          .rst        (rst_reg),
          .src_x      (src_x_reg),
          .src_y      (src_y_reg),
          .src_v      (src_v_reg),
          .src_w      (src_w_reg),
          .src_slot   (src_slot_reg),
          .src_buf    (src_buf_reg),
          .x_data     (x_data[slice*MW+:MW]),
          .y_data     (y_data[slice*MW+:MW]),
          .w_data     (w_data[slice*MW+:MW]),
          .operand_b  (b_reg),
          .operand_alt(alt_reg),
          .addend     (addend_copy_reg),
          .mul_valid  (mul_valid_reg),
          .acc_valid  (acc_valid_reg),
          .acc_first  (acc_first_reg),
          .red_valid  (red_valid_reg),
          .red_mu     (mu_reg),
          .red_p      (p_reg),
          .msk        (msk_reg),
          .v_write    (v_write_reg),
          .gamma_write(gamma_write_reg),
          .write_slot (write_slot_reg),
          .write_buf  (write_buf_reg),
          .out_r      (out_r[slice*MW+:MW])
      );
    end
  endgenerate

endmodule
