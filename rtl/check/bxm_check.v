// ============================================================================
// bxm_check.v : header, range and CRC checks on the ingest stream
// ============================================================================
`include "bxm_defs.vh"

// Every unit takes the build parameters, this one needs two of them
/* verilator lint_off UNUSEDPARAM */
module bxm_check #(
    parameter LANES     = 64,
    parameter AXI_DW    = 512,
    parameter LOGN_MAX  = 14,
    parameter LMAX      = 8,
    parameter MAC_LANES = 64
) (
    input  wire                        clk,
    input  wire                        rst,
    // Job start from bxm_cmd
    input  wire                        chk_start_valid,
    input  wire [      `BXM_JOB_W-1:0] chk_start_job,
    input  wire [       `BXM_OP_W-1:0] chk_start_op,
    input  wire [     `BXM_SLOT_W-1:0] chk_start_slot,
    input  wire [                31:0] chk_start_galois,
    input  wire                        kill_valid,
    input  wire [      `BXM_JOB_W-1:0] kill_job,
    // Constant port
    output reg                         c_req_valid,
    input  wire                        c_req_ready,
    output wire [                14:0] c_req_addr,
    input  wire                        c_rsp_valid,
    input  wire [     `BXM_WORD_W-1:0] c_rsp_data,
    // Ingest bus and CRC reports from bxm_dma
    input  wire                        ing_valid,
    input  wire [          AXI_DW-1:0] ing_data,
    input  wire                        ing_hdr,
    input  wire [      `BXM_JOB_W-1:0] ing_job,
    input  wire [                 1:0] ing_body,
    input  wire [       `BXM_MI_W-1:0] ing_mi,
    input  wire                        ing_first,
    input  wire                        ing_last,
    input  wire                        crc_valid,
    input  wire [      `BXM_JOB_W-1:0] crc_job,
    input  wire [                 1:0] crc_body,
    input  wire [                31:0] crc_value,
    // Verdicts
    output reg                         chk_hdr_valid,
    output reg  [      `BXM_JOB_W-1:0] chk_hdr_job,
    output reg  [   `BXM_STATUS_W-1:0] chk_hdr_status,
    output reg  [                 3:0] chk_hdr_limbs,
    output reg  [`BXM_LOGN_CODE_W-1:0] chk_hdr_logn,
    output reg  [                 7:0] chk_hdr_level,
    output reg  [    `BXM_NOISE_W-1:0] chk_hdr_noise,
    output reg                         chk_err_valid,
    output reg  [      `BXM_JOB_W-1:0] chk_err_job,
    output reg  [   `BXM_STATUS_W-1:0] chk_err_status,
    output reg                         chk_pass_valid,
    output reg  [      `BXM_JOB_W-1:0] chk_pass_job,
    output wire [                31:0] chk_res_crc0,
    output wire [                31:0] chk_res_crc1
);
  /* verilator lint_on UNUSEDPARAM */

  localparam integer JOBS = 2;
  localparam integer WPB = AXI_DW / `BXM_WORD_W;
  localparam integer MW = `BXM_MW;
  localparam integer CONSTS = 3 + 3 * LMAX;
  localparam integer LAST_CONST_I = CONSTS - 1;
  localparam integer LAST_Q_I = LMAX + 1;
  localparam integer IDX_P_I = LMAX + 2;
  localparam [5:0] LAST_CONST = LAST_CONST_I[5:0];
  localparam [5:0] LAST_Q = LAST_Q_I[5:0];
  localparam [5:0] IDX_P = IDX_P_I[5:0];
  localparam [4:0] LMAX_MI = LMAX[4:0];
  localparam [11:0] WORD_P = `BXM_SLOT_MOD_BASE + `BXM_MI_P * `BXM_SLOT_MOD_STRIDE;
  localparam [11:0] LEVEL_STEP = `BXM_SLOT_LVL_STRIDE;

  integer j;
  integer job_index;
  integer c;

  // ==========================================================================
  // Job starts and kills
  // ==========================================================================
  wire [JOBS-1:0] start;
  wire [JOBS-1:0] kill;
  wire [JOBS-1:0] active;

  assign start[0] = chk_start_valid && (chk_start_job == 1'b0);
  assign start[1] = chk_start_valid && (chk_start_job == 1'b1);
  assign kill[0]  = kill_valid && (kill_job == 1'b0);
  assign kill[1]  = kill_valid && (kill_job == 1'b1);

  reg [`BXM_SLOT_W-1:0] slot_reg    [0:JOBS-1];
  reg [            1:0] kword_reg   [0:JOBS-1];

  // Level record noise word per operation
  reg [            1:0] start_kword;
  always @(*) begin
    case (chk_start_op)
      `BXM_OP_PTMUL, `BXM_OP_CTMUL:    start_kword = `BXM_LREC_NOISE_K1;
      `BXM_OP_ROTATE, `BXM_OP_MODDROP: start_kword = `BXM_LREC_NOISE_K2;
      default:                         start_kword = `BXM_LREC_NOISE_K0;
    endcase
  end

  always @(posedge clk) begin
    for (j = 0; j < JOBS; j = j + 1) begin
      if (start[j]) begin
        slot_reg[j]  <= chk_start_slot;
        kword_reg[j] <= start_kword;
      end
    end
  end

  // ==========================================================================
  // Constant loader
  // ==========================================================================
  // Words in order: info, t, q_0 to q_(LMAX-1), P, then the noise limit and
  // the operation's noise word of every level record.
  reg  [JOBS-1:0] load_wait_reg;
  reg             load_busy_reg;
  reg             load_job_reg;
  reg  [     5:0] req_index_reg;
  reg  [    11:0] req_word_reg;
  reg  [    11:0] level_base_reg;
  reg  [     5:0] rsp_index_reg;

  wire            load_next_job = !load_wait_reg[0];
  wire            load_begin = !load_busy_reg && (|load_wait_reg);
  wire            req_take = c_req_valid && c_req_ready;
  wire            last_rsp = c_rsp_valid && (rsp_index_reg == LAST_CONST);

  always @(posedge clk) begin
    if (rst) begin
      load_wait_reg <= {JOBS{1'b0}};
      load_busy_reg <= 1'b0;
      load_job_reg  <= 1'b0;
      c_req_valid   <= 1'b0;
      req_index_reg <= 6'd0;
      rsp_index_reg <= 6'd0;
    end else begin
      for (job_index = 0; job_index < JOBS; job_index = job_index + 1) begin
        if (start[job_index]) begin
          load_wait_reg[job_index] <= 1'b1;
        end else if (load_begin && (load_next_job == job_index[0])) begin
          load_wait_reg[job_index] <= 1'b0;
        end
      end

      if (load_begin) begin
        load_busy_reg <= 1'b1;
        load_job_reg  <= load_next_job;
        c_req_valid   <= 1'b1;
        req_index_reg <= 6'd0;
        rsp_index_reg <= 6'd0;
      end else begin
        if (req_take) begin
          req_index_reg <= req_index_reg + 6'd1;
          if (req_index_reg == LAST_CONST) begin
            c_req_valid <= 1'b0;
          end
        end
        if (c_rsp_valid) begin
          rsp_index_reg <= rsp_index_reg + 6'd1;
        end
        if (last_rsp) begin
          load_busy_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (load_begin) begin
      req_word_reg   <= `BXM_SLOT_W_INFO;
      level_base_reg <= `BXM_SLOT_LVL_BASE;
    end else if (req_take) begin
      if (req_index_reg == 6'd0) begin
        req_word_reg <= `BXM_SLOT_W_T;
      end else if (req_index_reg == 6'd1) begin
        req_word_reg <= `BXM_SLOT_MOD_BASE;
      end else if (req_index_reg < LAST_Q) begin
        req_word_reg <= req_word_reg + `BXM_SLOT_MOD_STRIDE;
      end else if (req_index_reg == LAST_Q) begin
        req_word_reg <= WORD_P;
      end else if (req_index_reg == IDX_P) begin
        req_word_reg <= level_base_reg;
      end else if (req_index_reg[0] == IDX_P[0]) begin
        req_word_reg   <= level_base_reg + LEVEL_STEP;
        level_base_reg <= level_base_reg + LEVEL_STEP;
      end else begin
        req_word_reg <= level_base_reg + {10'd0, kword_reg[load_job_reg]};
      end
    end
  end

  assign c_req_addr = {slot_reg[load_job_reg], req_word_reg};

  // A restarted job reloads, so the done of the older load is dropped
  wire [JOBS-1:0] const_valid;
  wire [JOBS-1:0] const_done;
  assign const_valid[0] = c_rsp_valid && (load_job_reg == 1'b0);
  assign const_valid[1] = c_rsp_valid && (load_job_reg == 1'b1);
  assign const_done[0]  = last_rsp && (load_job_reg == 1'b0) && !load_wait_reg[0];
  assign const_done[1]  = last_rsp && (load_job_reg == 1'b1) && !load_wait_reg[1];

  // ==========================================================================
  // Job contexts
  // ==========================================================================
  wire [     (LMAX+1)*MW-1:0] moduli       [0:JOBS-1];
  wire [                31:0] plain_modulus[0:JOBS-1];
  wire [            JOBS-1:0] hdr_pending;
  wire [            JOBS-1:0] err_pending;
  wire [            JOBS-1:0] pass_pending;
  reg  [            JOBS-1:0] hdr_grant;
  reg  [            JOBS-1:0] err_grant;
  reg  [            JOBS-1:0] pass_grant;
  wire [   `BXM_STATUS_W-1:0] hdr_status   [0:JOBS-1];
  wire [                 3:0] hdr_limbs    [0:JOBS-1];
  wire [`BXM_LOGN_CODE_W-1:0] hdr_logn     [0:JOBS-1];
  wire [                 7:0] hdr_level    [0:JOBS-1];
  wire [    `BXM_NOISE_W-1:0] hdr_noise    [0:JOBS-1];
  wire [   `BXM_STATUS_W-1:0] err_status   [0:JOBS-1];
  wire [                31:0] res_crc      [0:JOBS-1];

  // Range pipeline, declared ahead of the job contexts that take its output
  reg                         r0_valid_reg;
  reg                         r0_check_reg;
  reg                         r0_job_reg;
  reg  [                 1:0] r0_body_reg;
  reg                         r0_last_reg;
  reg  [          AXI_DW-1:0] r0_data_reg;
  reg  [              MW-1:0] r0_bound_reg;
  reg                         r1_valid_reg;
  reg                         r1_job_reg;
  reg  [                 1:0] r1_body_reg;
  reg                         r1_last_reg;
  reg  [             WPB-1:0] r1_fail_reg;
  reg                         r2_valid_reg;
  reg                         r2_job_reg;
  reg  [                 1:0] r2_body_reg;
  reg                         r2_last_reg;
  reg                         r2_fail_reg;

  genvar g;
  generate
    for (g = 0; g < JOBS; g = g + 1) begin : g_job
      bxm_check_job #(
          .AXI_DW(AXI_DW),
          .LMAX  (LMAX),
          .JOB   (g)
      ) u_job (
          .clk          (clk),
          .rst          (rst),
          .start        (start[g]),
          .start_op     (chk_start_op),
          .start_galois (chk_start_galois),
          .kill         (kill[g]),
          .active       (active[g]),
          .const_valid  (const_valid[g]),
          .const_index  (rsp_index_reg),
          .const_data   (c_rsp_data),
          .const_done   (const_done[g]),
          .moduli       (moduli[g]),
          .plain_modulus(plain_modulus[g]),
          .ing_valid    (ing_valid),
          .ing_data     (ing_data),
          .ing_hdr      (ing_hdr),
          .ing_job      (ing_job),
          .ing_body     (ing_body),
          .ing_first    (ing_first),
          .crc_valid    (crc_valid),
          .crc_job      (crc_job),
          .crc_body     (crc_body),
          .crc_value    (crc_value),
          .beat_valid   (r2_valid_reg),
          .beat_job     (r2_job_reg),
          .beat_body    (r2_body_reg),
          .beat_last    (r2_last_reg),
          .beat_fail    (r2_fail_reg),
          .hdr_pending  (hdr_pending[g]),
          .hdr_grant    (hdr_grant[g]),
          .hdr_status   (hdr_status[g]),
          .hdr_limbs    (hdr_limbs[g]),
          .hdr_logn     (hdr_logn[g]),
          .hdr_level    (hdr_level[g]),
          .hdr_noise    (hdr_noise[g]),
          .err_pending  (err_pending[g]),
          .err_grant    (err_grant[g]),
          .err_status   (err_status[g]),
          .pass_pending (pass_pending[g]),
          .pass_grant   (pass_grant[g]),
          .res_crc      (res_crc[g])
      );
    end
  endgenerate

  assign chk_res_crc0 = res_crc[0];
  assign chk_res_crc1 = res_crc[1];


  // ==========================================================================
  // Range check, one beat per cycle
  // ==========================================================================
  // Modulus of the beat, moduli the ingest never carries go unchecked
  reg [MW-1:0] bound;
  reg          bound_known;
  always @(*) begin
    bound       = {MW{1'b1}};
    bound_known = 1'b1;
    if (ing_mi == `BXM_MI_T) begin
      bound = {{(MW - 32) {1'b0}}, plain_modulus[ing_job]};
    end else if (ing_mi == `BXM_MI_P) begin
      bound = moduli[ing_job][LMAX*MW+:MW];
    end else if (ing_mi < LMAX_MI) begin
      bound = moduli[ing_job][ing_mi[3:0]*MW+:MW];
    end else begin
      bound_known = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      r0_valid_reg <= 1'b0;
      r1_valid_reg <= 1'b0;
      r2_valid_reg <= 1'b0;
    end else begin
      r0_valid_reg <= ing_valid && !ing_hdr && (ing_body != `BXM_BODY_RES) && active[ing_job];
      r1_valid_reg <= r0_valid_reg;
      r2_valid_reg <= r1_valid_reg;
    end
  end

  always @(posedge clk) begin
    r0_check_reg <= bound_known;
    r0_job_reg   <= ing_job;
    r0_body_reg  <= ing_body;
    r0_last_reg  <= ing_last;
    r0_data_reg  <= ing_data;
    r0_bound_reg <= bound;
    r1_job_reg   <= r0_job_reg;
    r1_body_reg  <= r0_body_reg;
    r1_last_reg  <= r0_last_reg;
    for (c = 0; c < WPB; c = c + 1) begin
      r1_fail_reg[c] <= r0_check_reg &&
                        ((r0_data_reg[c*64+MW+:64-MW] != {(64 - MW) {1'b0}}) ||
                         (r0_data_reg[c*64+:MW] >= r0_bound_reg));
    end
    r2_job_reg  <= r1_job_reg;
    r2_body_reg <= r1_body_reg;
    r2_last_reg <= r1_last_reg;
    r2_fail_reg <= |r1_fail_reg;
  end

  // ==========================================================================
  // Verdict outputs, job 0 first when both are pending
  // ==========================================================================
  always @(*) begin
    hdr_grant  = {JOBS{1'b0}};
    err_grant  = {JOBS{1'b0}};
    pass_grant = {JOBS{1'b0}};
    if (hdr_pending[0]) begin
      hdr_grant[0] = 1'b1;
    end else if (hdr_pending[1]) begin
      hdr_grant[1] = 1'b1;
    end
    if (err_pending[0]) begin
      err_grant[0] = 1'b1;
    end else if (err_pending[1]) begin
      err_grant[1] = 1'b1;
    end
    if (pass_pending[0]) begin
      pass_grant[0] = 1'b1;
    end else if (pass_pending[1]) begin
      pass_grant[1] = 1'b1;
    end
  end

  wire hdr_pick = !hdr_pending[0];
  wire err_pick = !err_pending[0];
  wire pass_pick = !pass_pending[0];

  always @(posedge clk) begin
    if (rst) begin
      chk_hdr_valid  <= 1'b0;
      chk_err_valid  <= 1'b0;
      chk_pass_valid <= 1'b0;
    end else begin
      chk_hdr_valid  <= |(hdr_grant & ~kill);
      chk_err_valid  <= |(err_grant & ~kill);
      chk_pass_valid <= |(pass_grant & ~kill);
    end
  end

  always @(posedge clk) begin
    chk_hdr_job    <= hdr_pick;
    chk_hdr_status <= hdr_status[hdr_pick];
    chk_hdr_limbs  <= hdr_limbs[hdr_pick];
    chk_hdr_logn   <= hdr_logn[hdr_pick];
    chk_hdr_level  <= hdr_level[hdr_pick];
    chk_hdr_noise  <= hdr_noise[hdr_pick];
    chk_err_job    <= err_pick;
    chk_err_status <= err_status[err_pick];
    chk_pass_job   <= pass_pick;
  end

endmodule
