// ============================================================================
// bxm_ntt_const.v : slot constant prefetch for the held NTT micro-ops
// ============================================================================
`include "bxm_defs.vh"

module bxm_ntt_const (
    input  wire                  clk,
    input  wire                  rst,
    // Held micro-ops
    input  wire [           1:0] wanted,
    input  wire                  head,
    input  wire                  abort,
    input  wire [           9:0] mi,
    input  wire [           1:0] inverse,
    input  wire [           5:0] slot,
    output wire                  loaded,
    output wire                  loaded_ctx,
    output wire                  load_words,
    output wire                  idle,
    // Slot constants
    output wire                  c_req_valid,
    input  wire                  c_req_ready,
    output wire [          14:0] c_req_addr,
    input  wire                  c_rsp_valid,
    input  wire [          63:0] c_rsp_data,
    // Constants of both micro-ops
    output wire [ 2*`BXM_MW-1:0] p,
    output wire [ 2*`BXM_MW+9:0] mu,
    output wire [ 2*`BXM_MW-1:0] ninv,
    output wire [          63:0] plain_t,
    output wire [28*`BXM_MW-1:0] seeds
);

  localparam integer MW = `BXM_MW;
  localparam integer SEEDS = 14;
  localparam [4:0] WORDS = 5'd18;
  localparam [4:0] LOAD_WORDS = 5'd2;

  reg busy_reg;
  reg ctx_reg;
  reg [4:0] sent_reg;
  reg [4:0] recv_reg;

  reg [MW-1:0] p_reg[0:1];
  reg [MW+4:0] mu_reg[0:1];
  reg [MW-1:0] ninv_reg[0:1];
  reg [31:0] plain_t_reg[0:1];
  reg [MW-1:0] seed_reg[0:31];

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  // Words: p, t, mu, N^-1, then the fourteen seeds of the direction. The
  // older micro-op is served first.
  wire pick_head = wanted[head];
  wire start = !busy_reg && !abort && (wanted != 2'b00);
  wire [4:0] ctx_mi = ctx_reg ? mi[9:5] : mi[4:0];
  wire [2:0] ctx_slot = ctx_reg ? slot[5:3] : slot[2:0];
  wire [11:0] mod_word = `BXM_SLOT_MOD_BASE + {2'b00, ctx_mi, 5'd0};
  wire [11:0] seed_base = mod_word + (inverse[ctx_reg] ? `BXM_MREC_PSI_INV : `BXM_MREC_PSI_FWD);
  reg [11:0] word;

  always @(*) begin
    case (sent_reg)
      5'd0:    word = mod_word + `BXM_MREC_P;
      5'd1:    word = `BXM_SLOT_W_T;
      5'd2:    word = mod_word + `BXM_MREC_MU;
      5'd3:    word = mod_word + `BXM_MREC_NINV;
      default: word = seed_base + {7'd0, sent_reg} - 12'd4;
    endcase
  end

  assign c_req_valid = busy_reg && !abort && (sent_reg != WORDS);
  assign c_req_addr  = {ctx_slot, word};
  assign loaded      = busy_reg && !abort && (recv_reg == WORDS);
  assign load_words  = busy_reg && !abort && (recv_reg >= LOAD_WORDS);
  assign loaded_ctx  = ctx_reg;
  assign idle        = (sent_reg == recv_reg);

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      ctx_reg  <= 1'b0;
      sent_reg <= 5'd0;
      recv_reg <= 5'd0;
    end else if (start) begin
      busy_reg <= 1'b1;
      ctx_reg  <= pick_head ? head : !head;
      sent_reg <= 5'd0;
      recv_reg <= 5'd0;
    end else begin
      if (c_req_valid && c_req_ready) sent_reg <= sent_reg + 5'd1;
      if (c_rsp_valid) recv_reg <= recv_reg + 5'd1;
      if (loaded || (abort && idle)) busy_reg <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------
  wire [3:0] seed_index = recv_reg[3:0] - 4'd4;

  always @(posedge clk) begin
    if (c_rsp_valid) begin
      case (recv_reg)
        5'd0:    p_reg[ctx_reg] <= c_rsp_data[MW-1:0];
        5'd1:    plain_t_reg[ctx_reg] <= c_rsp_data[31:0];
        5'd2:    mu_reg[ctx_reg] <= c_rsp_data[MW+4:0];
        5'd3:    ninv_reg[ctx_reg] <= c_rsp_data[MW-1:0];
        default: seed_reg[{ctx_reg, seed_index}] <= c_rsp_data[MW-1:0];
      endcase
    end
  end

  genvar entry;
  genvar seed;
  generate
    for (entry = 0; entry < 2; entry = entry + 1) begin : g_ctx
      assign p[entry*MW+:MW]        = p_reg[entry];
      assign mu[entry*(MW+5)+:MW+5] = mu_reg[entry];
      assign ninv[entry*MW+:MW]     = ninv_reg[entry];
      assign plain_t[entry*32+:32]  = plain_t_reg[entry];
      for (seed = 0; seed < SEEDS; seed = seed + 1) begin : g_seed
        assign seeds[(entry*SEEDS+seed)*MW+:MW] = seed_reg[entry*16+seed];
      end
    end
  endgenerate

  // Only the residue bits of each word are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, c_rsp_data[63:MW+5]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
