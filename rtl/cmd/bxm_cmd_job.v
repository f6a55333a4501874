// ============================================================================
// bxm_cmd_job.v : job control with hazards, watchdog and abort
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_regs_defs.vh"
`include "bxm_cmd_defs.vh"

module bxm_cmd_job #(
    parameter JOB = 0
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        srst,
    // Assignment from dispatch
    input  wire                        assign_valid,
    input  wire [       `BXM_OP_W-1:0] assign_op,
    input  wire [     `BXM_SLOT_W-1:0] assign_slot,
    input  wire [      `BXM_TAG_W-1:0] assign_tag,
    input  wire [                31:0] assign_galois,
    input  wire [   4*`BXM_ADDR_W-1:0] assign_start,
    input  wire [   4*`BXM_ADDR_W-1:0] assign_end,
    input  wire                        assign_uses_b,
    input  wire                        assign_uses_key,
    input  wire [                 3:0] assign_bsk,
    input  wire [ `BXM_CMD_RING_W-1:0] assign_ring,
    input  wire                        assign_phase,
    input  wire [     `BXM_ADDR_W-1:0] assign_cq_addr,
    input  wire                        assign_dep,
    input  wire [                 7:0] assign_psid,
    // The other job
    input  wire                        other_released,
    // Checker
    output wire                        chk_start_req,
    input  wire                        chk_start_gnt,
    input  wire                        chk_hdr_valid,
    input  wire [   `BXM_STATUS_W-1:0] chk_hdr_status,
    input  wire [                 3:0] chk_hdr_limbs,
    input  wire [`BXM_LOGN_CODE_W-1:0] chk_hdr_logn,
    input  wire [                 7:0] chk_hdr_level,
    input  wire [    `BXM_NOISE_W-1:0] chk_hdr_noise,
    input  wire                        chk_pass,
    input  wire [                31:0] res_crc,
    // Errors charged to this job, status per source
    input  wire                        err_chk_valid,
    input  wire [   `BXM_STATUS_W-1:0] err_chk_status,
    input  wire                        err_dma,
    input  wire                        err_ecc,
    input  wire [                31:0] watchdog_limit,
    // Header reads
    output wire                        hdr_push_valid,
    input  wire                        hdr_push_ready,
    output wire [      `BXM_DIN_W-1:0] hdr_push_uop,
    // Region claim
    output wire                        claim_req,
    output wire [                 7:0] claim_lps,
    input  wire                        claim_gnt,
    input  wire [       `BXM_LP_W-1:0] claim_base,
    input  wire                        claim_over,
    // Body reads and program generator
    output wire                        ingest_req,
    input  wire                        ingest_done,
    output wire                        prog_req,
    input  wire                        prog_done,
    input  wire                        comp_push,
    input  wire [                 2:0] comp_done,
    input  wire                        comp_issue,
    // Kill
    output wire                        kill_req,
    input  wire                        kill_done,
    // Write-back
    output wire                        dout_push_valid,
    input  wire                        dout_push_ready,
    output wire [     `BXM_DOUT_W-1:0] dout_push_uop,
    input  wire                        dout_done,
    output wire                        dctl_push_valid,
    input  wire                        dctl_push_ready,
    output wire [     `BXM_DOUT_W-1:0] dctl_push_uop,
    output wire [                 1:0] dctl_push_cls,
    input  wire                        dctl_done_valid,
    input  wire [                 1:0] dctl_done_cls,
    output wire [                31:0] t_now,
    output wire [               511:0] hdr_image,
    output wire [                95:0] cpl_image,
    // Scrub
    output wire                        scrub_req,
    input  wire                        scrub_done,
    // State seen by the rest of the core
    output wire                        idle,
    output wire                        quiet,
    output wire                        killing,
    output wire                        active,
    output wire                        slot_user,
    output wire [     `BXM_SLOT_W-1:0] slot,
    output wire [       `BXM_OP_W-1:0] op,
    output wire [                31:0] galois,
    output wire [                 3:0] limbs,
    output wire [                 3:0] bsk,
    output wire [`BXM_LOGN_CODE_W-1:0] logn,
    output wire [       `BXM_LP_W-1:0] lp_base,
    output wire [   4*`BXM_ADDR_W-1:0] range_start,
    output wire [   4*`BXM_ADDR_W-1:0] range_end,
    output wire                        released,
    output wire                        claim_clear,
    output wire                        prog_clear,
    output wire                        comp_clear,
    output wire [ `BXM_CMD_RING_W-1:0] ring,
    output wire [   `BXM_STATUS_W-1:0] status
);

  localparam [3:0] ST_IDLE = 4'd0, ST_DEP = 4'd1, ST_START = 4'd2, ST_HDRA = 4'd3,
      ST_HDRB = 4'd4, ST_HDRWAIT = 4'd5, ST_CLAIM = 4'd6, ST_PROG = 4'd7, ST_RUN = 4'd8,
      ST_WB = 4'd9, ST_KILL = 4'd10, ST_CPL = 4'd11, ST_SCRUB = 4'd12, ST_HALT = 4'd13,
      ST_HDRK = 4'd14, ST_SPAN = 4'd15;
  localparam [0:0] JOB_V = JOB;
  localparam AW = `BXM_ADDR_W;
  localparam LINE_W = AW - 6;
  localparam SPAN_W = 20;

  reg [3:0] state_reg;
  reg [`BXM_OP_W-1:0] op_reg;
  reg [`BXM_SLOT_W-1:0] slot_reg;
  reg [`BXM_TAG_W-1:0] tag_reg;
  reg [31:0] galois_reg;
  reg [4*AW-1:0] start_reg;
  reg [4*AW-1:0] end_reg;
  reg uses_b_reg;
  reg uses_key_reg;
  reg [3:0] bsk_reg;
  reg [`BXM_CMD_RING_W-1:0] ring_reg;
  reg phase_reg;
  reg [AW-1:0] cq_addr_reg;
  reg dep_reg;
  reg [`BXM_STATUS_W-1:0] status_reg;
  reg [`BXM_STATUS_W-1:0] late_status_reg;
  reg [7:0] psid_reg;
  reg [3:0] limbs_reg;
  reg [`BXM_LOGN_CODE_W-1:0] logn_reg;
  reg [7:0] level_reg;
  reg [`BXM_NOISE_W-1:0] noise_reg;
  reg [LINE_W-1:0] gap_reg;
  reg res_below_reg;
  reg [SPAN_W-1:0] span_reg;
  reg key_over_reg;
  reg [`BXM_LP_W-1:0] lp_base_reg;
  reg claimed_reg;
  reg ingest_done_reg;
  reg gen_done_reg;
  reg killed_reg;
  reg halt_reg;
  reg pass_reg;
  reg cpl_started_reg;
  reg [7:0] outstanding_reg;
  reg [31:0] t_now_reg;
  reg [31:0] t_detect_reg;
  reg wd_run_reg;
  reg [31:0] wd_count_reg;

  wire wb_released;
  wire wb_finished;

  // ==========================================================================
  // Result range against the exact key range
  // ==========================================================================
  // Addresses are 64-byte aligned, so distances and lengths are kept in
  // 64-byte lines. The distance is registered long before the verdict.
  wire [LINE_W-1:0] key_line = start_reg[2*AW+6+:LINE_W];
  wire [LINE_W-1:0] res_line = start_reg[3*AW+6+:LINE_W];
  wire [LINE_W:0] res_minus_key = {1'b0, res_line} - {1'b0, key_line};
  wire [LINE_W-1:0] key_minus_res = key_line - res_line;

  always @(posedge clk) begin
    res_below_reg <= res_minus_key[LINE_W];
    gap_reg       <= res_minus_key[LINE_W] ? key_minus_res : res_minus_key[LINE_W-1:0];
  end

  // Body lines of the key, (l + 1) l 2 N 8 bytes, and of the result,
  // 2 l N 8 bytes, for the verdict's l and N
  reg [7:0] key_polys;

  always @(*) begin
    case (chk_hdr_limbs)
      4'd0:    key_polys = 8'd0;
      4'd1:    key_polys = 8'd2;
      4'd2:    key_polys = 8'd6;
      4'd3:    key_polys = 8'd12;
      4'd4:    key_polys = 8'd20;
      4'd5:    key_polys = 8'd30;
      4'd6:    key_polys = 8'd42;
      4'd7:    key_polys = 8'd56;
      4'd8:    key_polys = 8'd72;
      4'd9:    key_polys = 8'd90;
      4'd10:   key_polys = 8'd110;
      4'd11:   key_polys = 8'd132;
      4'd12:   key_polys = 8'd156;
      4'd13:   key_polys = 8'd182;
      4'd14:   key_polys = 8'd210;
      default: key_polys = 8'd240;
    endcase
  end

  wire [       3:0] line_shift = 4'd10 + {2'd0, chk_hdr_logn};
  wire [SPAN_W-1:0] key_span = {{(SPAN_W - 8) {1'b0}}, key_polys} << line_shift;
  wire [SPAN_W-1:0] res_span = {{(SPAN_W - 4) {1'b0}}, chk_hdr_limbs} << line_shift;
  wire              key_over = (state_reg == ST_CLAIM) && key_over_reg;

  // The compare gets its own cycle in ST_SPAN to keep it off the claim path
  always @(posedge clk) begin
    key_over_reg <= uses_key_reg && (gap_reg <= {{(LINE_W - SPAN_W) {1'b0}}, span_reg});
  end

  // ==========================================================================
  // Error intake, lowest status code wins in one cycle
  // ==========================================================================
  wire hdr_here = (state_reg == ST_HDRB) || (state_reg == ST_HDRK) || (state_reg == ST_HDRWAIT);
  // A one-limb modulus drop has no program, so it fails here even if the
  // checker passed it
  wire drop_short = (op_reg == `BXM_OP_MODDROP) && (chk_hdr_limbs < 4'd2);
  wire hdr_above_limbs = (chk_hdr_status == `BXM_ST_OK) || (chk_hdr_status > `BXM_ST_LIMBS);
  wire [`BXM_STATUS_W-1:0] hdr_status = drop_short && hdr_above_limbs ? `BXM_ST_LIMBS :
      chk_hdr_status;

  // Every header class is settled in ST_CLAIM, two cycles after the verdict.
  // The result-over-key test outranks them there with MALFORMED, and a
  // program too large for the scratchpad outranks GALOIS and NOISE with LIMBS.
  wire late_bad = (late_status_reg != `BXM_ST_OK);
  wire late_first = late_bad && (late_status_reg <= `BXM_ST_LIMBS);
  wire size_bad = (state_reg == ST_CLAIM) && (claim_over || late_bad);
  wire watchdog = wd_run_reg && (wd_count_reg >= watchdog_limit);
  wire can_fail = (state_reg == ST_HDRA) || (state_reg == ST_HDRB) || (state_reg == ST_HDRK) ||
      (state_reg == ST_HDRWAIT) || (state_reg == ST_SPAN) || (state_reg == ST_CLAIM) ||
      (state_reg == ST_PROG) || (state_reg == ST_RUN) || ((state_reg == ST_WB) && !wb_released);

  reg [`BXM_STATUS_W-1:0] err_status;
  reg err_any;

  always @(*) begin
    err_any    = 1'b1;
    err_status = `BXM_ST_WATCHDOG;
    if (key_over) begin
      err_status = `BXM_ST_MALFORMED;
    end else if (err_dma) begin
      err_status = `BXM_ST_BUS;
    end else if (size_bad) begin
      err_status = late_first ? late_status_reg : claim_over ? `BXM_ST_LIMBS : late_status_reg;
    end else if (err_chk_valid) begin
      err_status = err_chk_status;
    end else if (err_ecc) begin
      err_status = `BXM_ST_ECC;
    end else if (!watchdog) begin
      err_any = 1'b0;
    end
  end

  wire       fail = can_fail && err_any;

  // ==========================================================================
  // Peak LP count and result LPs per program
  // ==========================================================================
  // These follow the local LP map of the program generator.
  wire [7:0] l = {4'd0, limbs_reg};
  wire [7:0] n = l + {4'd0, bsk_reg};
  wire [7:0] mul_tensor = {n[5:0], 2'd0};
  wire [7:0] mul_switch = {n[6:0], 1'b0} + n + {l[6:0], 1'b0} + l + 8'd2 + {7'd0, bsk_reg[0]};

  reg  [7:0] peak;
  reg  [6:0] res_c1;
  reg        res_step2;

  always @(*) begin
    res_c1    = l[6:0];
    res_step2 = 1'b0;
    case (op_reg)
      `BXM_OP_ADD, `BXM_OP_SUB: peak = {l[5:0], 2'd0};
      `BXM_OP_PTADD:            peak = {l[6:0], 1'b1};
      `BXM_OP_MODDROP:          peak = {l[6:0], 1'b0};
      `BXM_OP_ROTATE: begin
        peak      = {l[5:0], 2'd0} + {l[6:0], 1'b0} + 8'd2;
        res_c1    = {l[4:0], 2'd0} + 7'd3;
        res_step2 = 1'b1;
      end
      `BXM_OP_CTMUL: begin
        peak   = (mul_switch > mul_tensor) ? mul_switch : mul_tensor;
        res_c1 = n[6:0];
      end
      default:                  peak = {l[6:0], 1'b0} + l + 8'd1;
    endcase
  end

  wire [6:0] res_c0 = (op_reg == `BXM_OP_ROTATE) ? {l[5:0], 1'b0} + l[6:0] : 7'd0;
  wire       drop = (op_reg == `BXM_OP_MODDROP);
  wire [3:0] res_limbs = drop ? limbs_reg - 4'd1 : limbs_reg;
  wire [7:0] res_level = drop ? level_reg + 8'd1 : level_reg;

  // ==========================================================================
  // Sequence
  // ==========================================================================
  wire       hdr_push = hdr_push_valid && hdr_push_ready;
  wire       stopping = srst && !halt_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg       <= ST_IDLE;
      claimed_reg     <= 1'b0;
      ingest_done_reg <= 1'b0;
      gen_done_reg    <= 1'b0;
      killed_reg      <= 1'b0;
      halt_reg        <= 1'b0;
      pass_reg        <= 1'b0;
      cpl_started_reg <= 1'b0;
      wd_run_reg      <= 1'b0;
    end else begin
      cpl_started_reg <= 1'b0;
      // A pass can still arrive after a body error while the kill waits for
      // the other job's kill, and must not move T_DETECT
      if (chk_pass && (state_reg != ST_IDLE) && !pass_reg) begin
        pass_reg <= 1'b1;
        if (can_fail) begin
          t_detect_reg <= t_now_reg;
        end
      end
      if (comp_issue) begin
        wd_run_reg <= 1'b1;
      end
      if (ingest_done) begin
        ingest_done_reg <= 1'b1;
      end
      if (hdr_here && chk_hdr_valid) begin
        noise_reg <= chk_hdr_noise;
      end

      if (stopping && (state_reg != ST_IDLE) && (state_reg != ST_HALT)) begin
        // Software reset: no completion, no scrub
        halt_reg   <= 1'b1;
        wd_run_reg <= 1'b0;
        state_reg  <= (state_reg == ST_SCRUB) ? ST_HALT : ST_KILL;
      end else if (fail) begin
        status_reg   <= err_status;
        t_detect_reg <= t_now_reg;
        wd_run_reg   <= 1'b0;
        state_reg    <= ST_KILL;
      end else begin
        case (state_reg)
          ST_IDLE: begin
            if (assign_valid) begin
              op_reg          <= assign_op;
              slot_reg        <= assign_slot;
              tag_reg         <= assign_tag;
              galois_reg      <= assign_galois;
              uses_b_reg      <= assign_uses_b;
              uses_key_reg    <= assign_uses_key;
              bsk_reg         <= assign_bsk;
              start_reg       <= assign_start;
              end_reg         <= assign_end;
              ring_reg        <= assign_ring;
              phase_reg       <= assign_phase;
              cq_addr_reg     <= assign_cq_addr;
              dep_reg         <= assign_dep;
              status_reg      <= `BXM_ST_OK;
              psid_reg        <= assign_psid;
              t_now_reg       <= 32'd0;
              t_detect_reg    <= 32'd0;
              claimed_reg     <= 1'b0;
              ingest_done_reg <= 1'b0;
              gen_done_reg    <= 1'b0;
              killed_reg      <= 1'b0;
              pass_reg        <= 1'b0;
              wd_count_reg    <= 32'd0;
              state_reg       <= ST_DEP;
            end
          end

          ST_DEP: begin
            if (!dep_reg || other_released) begin
              state_reg <= ST_START;
            end
          end

          ST_START: begin
            if (chk_start_gnt) begin
              state_reg <= ST_HDRA;
            end
          end

          ST_HDRA: begin
            if (hdr_push) begin
              state_reg <= uses_b_reg ? ST_HDRB : uses_key_reg ? ST_HDRK : ST_HDRWAIT;
            end
          end

          ST_HDRB, ST_HDRK, ST_HDRWAIT: begin
            if ((state_reg == ST_HDRB) && hdr_push) begin
              state_reg <= uses_key_reg ? ST_HDRK : ST_HDRWAIT;
            end
            if ((state_reg == ST_HDRK) && hdr_push) begin
              state_reg <= ST_HDRWAIT;
            end
            if (chk_hdr_valid) begin
              late_status_reg <= hdr_status;
              span_reg <= res_below_reg ? res_span : key_span;
              limbs_reg <= chk_hdr_limbs;
              logn_reg <= chk_hdr_logn;
              level_reg <= chk_hdr_level;
              noise_reg <= chk_hdr_noise;
              state_reg <= ST_SPAN;
            end
          end

          ST_SPAN: begin
            state_reg <= ST_CLAIM;
          end

          ST_CLAIM: begin
            if (claim_gnt) begin
              claimed_reg <= 1'b1;
              lp_base_reg <= claim_base;
              state_reg   <= ST_PROG;
            end
          end

          ST_PROG: begin
            if (prog_done) begin
              gen_done_reg <= 1'b1;
              state_reg    <= ST_RUN;
            end
          end

          ST_RUN: begin
            if (pass_reg && (outstanding_reg == 8'd0)) begin
              state_reg <= ST_WB;
            end
          end

          ST_WB: begin
            if (wb_finished) begin
              state_reg <= ST_SCRUB;
            end
          end

          ST_KILL: begin
            if (kill_done) begin
              killed_reg <= 1'b1;
              if (halt_reg) begin
                state_reg <= ST_HALT;
              end else begin
                cpl_started_reg <= 1'b1;
                state_reg       <= ST_CPL;
              end
            end
          end

          ST_CPL: begin
            if (wb_finished) begin
              state_reg <= claimed_reg ? ST_SCRUB : ST_IDLE;
            end
          end

          ST_SCRUB: begin
            if (scrub_done) begin
              state_reg <= ST_IDLE;
            end
          end

          default: begin
          end
        endcase
      end

      // Cycle counter and watchdog
      if ((state_reg != ST_IDLE) && (t_now_reg != 32'hFFFF_FFFF)) begin
        t_now_reg <= t_now_reg + 32'd1;
      end
      if (wd_run_reg && (wd_count_reg != 32'hFFFF_FFFF)) begin
        wd_count_reg <= wd_count_reg + 32'd1;
      end
      if ((state_reg == ST_SCRUB) || (state_reg == ST_CPL) || (state_reg == ST_KILL)) begin
        wd_run_reg <= 1'b0;
      end
    end
  end

  // Compute micro-ops pushed and not yet done
  always @(posedge clk) begin
    if (rst || (assign_valid && (state_reg == ST_IDLE)) || kill_done) begin
      outstanding_reg <= 8'd0;
    end else begin
      outstanding_reg <= outstanding_reg + {7'd0, comp_push} - {5'd0, comp_done};
    end
  end

  // ==========================================================================
  // Header read micro-ops
  // ==========================================================================
  reg [`BXM_DIN_W-1:0] hdr_uop;

  always @(*) begin
    hdr_uop                = {`BXM_DIN_W{1'b0}};
    hdr_uop[`BXM_DIN_JOB]  = JOB_V;
    hdr_uop[`BXM_DIN_KIND] = `BXM_DIN_HEADER;
    case (state_reg)
      ST_HDRB: begin
        hdr_uop[`BXM_DIN_BODY] = `BXM_BODY_B;
        hdr_uop[`BXM_DIN_ADDR] = start_reg[1*AW+:AW];
      end
      ST_HDRK: begin
        hdr_uop[`BXM_DIN_BODY] = `BXM_BODY_KEY;
        hdr_uop[`BXM_DIN_ADDR] = start_reg[2*AW+:AW];
      end
      default: begin
        hdr_uop[`BXM_DIN_BODY] = `BXM_BODY_A;
        hdr_uop[`BXM_DIN_ADDR] = start_reg[0+:AW];
      end
    endcase
    hdr_uop[`BXM_DIN_BYTES] = `BXM_HDR_BYTES;
  end

  assign hdr_push_uop = hdr_uop;
  assign hdr_push_valid = ((state_reg == ST_HDRA) || (state_reg == ST_HDRB) ||
      (state_reg == ST_HDRK)) && !fail && !stopping;

  // ==========================================================================
  // Write-back
  // ==========================================================================
  wire wb_start = (state_reg == ST_RUN) && pass_reg && (outstanding_reg == 8'd0) && !fail &&
      !stopping;
  wire wb_cancel = (state_reg == ST_KILL) || (state_reg == ST_HALT);

  bxm_cmd_wb #(
      .JOB(JOB)
  ) u_wb (
      .clk            (clk),
      .rst            (rst),
      .start_full     (wb_start),
      .start_cpl      (cpl_started_reg),
      .cancel         (wb_cancel),
      .res_addr       (start_reg[3*AW+:AW]),
      .cq_addr        (cq_addr_reg),
      .tag            (tag_reg),
      .phase          (phase_reg),
      .status         (status_reg),
      .psid           (psid_reg),
      .logn           (logn_reg),
      .limbs          (res_limbs),
      .level          (res_level),
      .res_c0         (res_c0),
      .res_c1         (res_c1),
      .res_step2      (res_step2),
      .noise          (noise_reg),
      .crc            (res_crc),
      .t_detect       (t_detect_reg),
      .lp_base        (lp_base_reg),
      .body_push_valid(dout_push_valid),
      .body_push_ready(dout_push_ready),
      .body_push_uop  (dout_push_uop),
      .body_done      (dout_done),
      .ctl_push_valid (dctl_push_valid),
      .ctl_push_ready (dctl_push_ready),
      .ctl_push_uop   (dctl_push_uop),
      .ctl_push_cls   (dctl_push_cls),
      .ctl_done_valid (dctl_done_valid),
      .ctl_done_cls   (dctl_done_cls),
      .hdr_image      (hdr_image),
      .cpl_image      (cpl_image),
      .released       (wb_released),
      .finished       (wb_finished)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  wire gone = (state_reg == ST_IDLE) || killed_reg || (state_reg == ST_HALT);
  wire reading = (state_reg == ST_PROG) || (state_reg == ST_RUN);

  // Idle flags for the pins of bxm_cmd_dispatch, from the next state. A job
  // leaves ST_IDLE only on its assign and returns only from ST_CPL or
  // ST_SCRUB, where it cannot fail.
  reg idle_reg;
  reg active_reg;
  wire idle_next = (state_reg == ST_IDLE) ? !assign_valid :
      !stopping && (((state_reg == ST_CPL) && wb_finished && !claimed_reg) ||
                    ((state_reg == ST_SCRUB) && scrub_done));

  always @(posedge clk) begin
    if (rst) begin
      idle_reg   <= 1'b1;
      active_reg <= 1'b0;
    end else begin
      idle_reg   <= idle_next;
      active_reg <= !idle_next;
    end
  end

  assign chk_start_req = (state_reg == ST_START) && !stopping;
  assign claim_req     = (state_reg == ST_CLAIM) && !fail && !stopping;
  assign claim_lps     = peak;
  assign ingest_req    = claimed_reg && !ingest_done_reg && reading && !fail && !stopping;
  assign prog_req      = (state_reg == ST_PROG) && !fail && !stopping;
  assign kill_req      = (state_reg == ST_KILL);
  assign scrub_req     = (state_reg == ST_SCRUB) && !stopping;
  assign idle          = idle_reg;
  assign active        = active_reg;
  assign quiet         = (state_reg == ST_IDLE) || (state_reg == ST_HALT);
  assign killing       = (state_reg == ST_KILL) || (state_reg == ST_HALT);
  assign slot_user     = (state_reg != ST_IDLE);
  assign slot          = slot_reg;
  assign op            = op_reg;
  assign galois        = galois_reg;
  assign limbs         = limbs_reg;
  assign bsk           = bsk_reg;
  assign logn          = logn_reg;
  assign lp_base       = lp_base_reg;
  assign range_start   = start_reg;
  assign range_end     = end_reg;
  assign released      = gone || (wb_released && ((state_reg == ST_WB) || (state_reg == ST_SCRUB)));
  assign claim_clear   = gone || claimed_reg || (state_reg == ST_KILL);
  assign prog_clear    = gone || gen_done_reg || (state_reg == ST_KILL);
  assign comp_clear    = gone || (gen_done_reg && (outstanding_reg == 8'd0));
  assign t_now         = t_now_reg;
  assign ring          = ring_reg;
  assign status        = status_reg;

endmodule
