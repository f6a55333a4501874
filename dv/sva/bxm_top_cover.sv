// ============================================================================
// bxm_top_cover.sv : test-plan cover points of the top level
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_regs_defs.vh"

module bxm_top_cover #(
    parameter int AXI_DW   = 512,
    parameter int LOGN_MAX = 14,
    parameter int LMAX     = 8
) (
    input logic                                   clk,
    input logic                                   rst,
    input logic                                   srst_req,
    // Commands and completions
    input logic                                   f_rsp_valid,
    input logic [                     AXI_DW-1:0] f_rsp_data,
    input logic                                   f_rsp_last,
    input logic                                   dctl_valid,
    input logic                                   dctl_ready,
    input logic [                `BXM_DOUT_W-1:0] dctl_uop,
    input logic [                          511:0] dctl_data,
    input logic [     `BXM_RINGS*`BXM_ADDR_W-1:0] ring_cq_base,
    input logic [`BXM_RINGS*`BXM_RING_LOG2_W-1:0] ring_size_log2,
    // Jobs
    input logic                                   chk_start_valid,
    input logic                                   chk_start_job,
    input logic [                  `BXM_OP_W-1:0] chk_start_op,
    input logic                                   chk_hdr_valid,
    input logic                                   chk_hdr_job,
    input logic [                            3:0] chk_hdr_limbs,
    input logic [           `BXM_LOGN_CODE_W-1:0] chk_hdr_logn,
    input logic [                            1:0] job_active,
    input logic                                   barrier_waiting,
    input logic                                   kill_valid,
    input logic                                   kill_job,
    input logic                                   scrub_valid,
    input logic                                   scrub_ready,
    input logic                                   scrub_job,
    input logic                                   ecc_corr,
    input logic                                   ecc_uncorr,
    // Streams under way
    input logic                                   ks_req_valid,
    input logic                                   ks_req_ready,
    input logic                                   ks_valid,
    input logic                                   ks_ready,
    input logic                                   ks_last,
    input logic [                `BXM_NSLOTS-1:0] slot_busy,
    input logic                                   dout_valid,
    input logic                                   dout_ready,
    input logic                                   dout_done,
    // Memory port
    input logic                                   m_arvalid,
    input logic                                   m_arready,
    input logic [              `BXM_AXI_ID_W-1:0] m_arid,
    input logic [                `BXM_ADDR_W-1:0] m_araddr,
    input logic [                            7:0] m_arlen,
    input logic                                   m_rvalid,
    input logic                                   m_rready,
    input logic [              `BXM_AXI_ID_W-1:0] m_rid,
    input logic [                            1:0] m_rresp,
    input logic                                   m_rlast,
    input logic                                   m_awvalid,
    input logic                                   m_awready,
    input logic [                `BXM_ADDR_W-1:0] m_awaddr,
    input logic [                            7:0] m_awlen,
    input logic                                   m_bvalid,
    input logic                                   m_bready,
    input logic [                            1:0] m_bresp
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int IDS = 1 << `BXM_AXI_ID_W;
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int CMD_BEATS = 512 / AXI_DW;
  localparam logic [1:0] NMAX_CODE = 2'(LOGN_MAX - 12);
  localparam logic [3:0] LMAX_VALUE = 4'(LMAX);
  // 28 pool IDs, one command fetch and both slot-load IDs. The second fetch
  // ID is never open beside the first, because fetch takes one command at a
  // time.
  localparam int READS_MAX = 31;

  wire                  ar_fire = m_arvalid && m_arready;
  wire                  r_fire = m_rvalid && m_rready;
  wire                  aw_fire = m_awvalid && m_awready;
  wire                  b_fire = m_bvalid && m_bready;

  // ==========================================================================
  // Opcode of every fetched command, by tag
  // ==========================================================================
  // Only rejected commands, which never get a job slot, take their opcode
  // from here
  logic [`BXM_OP_W-1:0] op_of_tag                        [0:65535];
  logic [          1:0] fetch_beat;

  always_ff @(posedge clk) begin
    if (rst) begin
      fetch_beat <= 2'd0;
    end else if (f_rsp_valid) begin
      if (fetch_beat == 2'd0) op_of_tag[f_rsp_data[`BXM_CMD_TAG]] <= f_rsp_data[`BXM_CMD_OPCODE];
      fetch_beat <= (f_rsp_last || fetch_beat == 2'(CMD_BEATS - 1)) ? 2'd0 : fetch_beat + 2'd1;
    end
  end

  // ==========================================================================
  // Operation and size of each in-flight job
  // ==========================================================================
  logic [       `BXM_OP_W-1:0] job_op      [0:1];
  logic [                 3:0] job_limbs   [0:1];
  logic [`BXM_LOGN_CODE_W-1:0] job_logn    [0:1];
  logic [                 1:0] job_sized;
  logic [                 1:0] job_aborted;

  always_ff @(posedge clk) begin
    if (rst) begin
      job_sized   <= 2'b00;
      job_aborted <= 2'b00;
    end else begin
      if (chk_hdr_valid && !job_sized[chk_hdr_job]) begin
        job_sized[chk_hdr_job] <= 1'b1;
        job_limbs[chk_hdr_job] <= chk_hdr_limbs;
        job_logn[chk_hdr_job]  <= chk_hdr_logn;
      end
      if (kill_valid) job_aborted[kill_job] <= 1'b1;
      if (chk_start_valid) begin
        job_op[chk_start_job]      <= chk_start_op;
        job_sized[chk_start_job]   <= 1'b0;
        job_aborted[chk_start_job] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Completions
  // ==========================================================================
  wire cpl_fire = dctl_valid && dctl_ready && dctl_uop[`BXM_DOUT_KIND] == `BXM_DOUT_CPL;
  wire cpl_free = dctl_uop[`BXM_DOUT_FREE];
  wire cpl_job = dctl_uop[`BXM_DOUT_JOB];
  wire [`BXM_ADDR_W-1:0] cpl_addr = dctl_uop[`BXM_DOUT_ADDR];
  wire [`BXM_STATUS_W-1:0] cpl_status = dctl_data[`BXM_CPL_STATUS];
  wire cpl_phase = dctl_data[`BXM_CPL_PHASE];
  wire [`BXM_OP_W-1:0] cpl_op = cpl_free ? op_of_tag[dctl_data[`BXM_CPL_TAG]] : job_op[cpl_job];

  logic [1:0] cpl_ring;

  always_comb begin
    cpl_ring = 2'd0;
    for (int r = 0; r < `BXM_RINGS; r++) begin
      logic [`BXM_ADDR_W-1:0] base;
      logic [`BXM_ADDR_W-1:0] size;
      base = ring_cq_base[r*`BXM_ADDR_W+:`BXM_ADDR_W];
      size = `BXM_ADDR_W'(`BXM_CPL_BYTES) << ring_size_log2[r*`BXM_RING_LOG2_W+:`BXM_RING_LOG2_W];
      if (cpl_addr >= base && cpl_addr < base + size) cpl_ring = 2'(r);
    end
  end

  // Sizes of the jobs that passed their header checks. A job that ends
  // with NOISE counts as well, because a multiply of one limb has no budget
  // with the test moduli and would leave its bin unreachable.
  wire       job_ok = cpl_fire && !cpl_free && job_sized[cpl_job] &&
      (cpl_status == `BXM_ST_OK || cpl_status == `BXM_ST_NOISE);
  wire [7:0] op_nmin = (job_ok && job_logn[cpl_job] == 2'd0) ? job_op[cpl_job] : 8'd0;
  wire [7:0] op_nmax = (job_ok && job_logn[cpl_job] == NMAX_CODE) ? job_op[cpl_job] : 8'd0;
  wire lmin = job_limbs[cpl_job] == ((job_op[cpl_job] == `BXM_OP_MODDROP) ? 4'd2 : 4'd1);
  wire [7:0] op_lmin = (job_ok && lmin) ? job_op[cpl_job] : 8'd0;
  wire [7:0] op_lmax = (job_ok && job_limbs[cpl_job] == LMAX_VALUE) ? job_op[cpl_job] : 8'd0;

  // Registered copies for the covergroups
  // The covergroups take their guard before the clock edge and their
  // values after it, so each group reads registers that are loaded only at
  // a completion and hold until the next one.
  logic size_event_reg;
  logic failed_event_reg;
  logic cpl_event_reg;
  logic [7:0] op_nmin_reg;
  logic [7:0] op_nmax_reg;
  logic [7:0] op_lmin_reg;
  logic [7:0] op_lmax_reg;
  logic [15:0] class_op_reg;
  logic [7:0] status_reg;
  logic [2:0] ring_phase_reg;

  covergroup cg_sizes @(posedge clk iff size_event_reg);
    cp_nmin: coverpoint op_nmin_reg {bins op[] = {[1 : 7]};}
    cp_nmax: coverpoint op_nmax_reg {bins op[] = {[1 : 7]};}
    cp_lmin: coverpoint op_lmin_reg {bins op[] = {[1 : 7]};}
    cp_lmax: coverpoint op_lmax_reg {bins op[] = {[1 : 7]};}
  endgroup

  // Malformed class against operation, {status, opcode}. The Galois class
  // has only ROTATE, and a malformed command also counts with an opcode
  // that names no operation.
  wire [15:0] class_op = {cpl_status, cpl_op};
  wire        cpl_failed = cpl_fire && cpl_status != `BXM_ST_OK;

  covergroup cg_classes @(posedge clk iff failed_event_reg);
    cp_class_op: coverpoint class_op_reg {
      bins slot[] = {[16'h0101 : 16'h0107]};
      bins malformed[] = {[16'h0201 : 16'h0207]};
      bins malformed_opcode = {[16'h0200 : 16'h0200], [16'h0208 : 16'h02FF]};
      bins bus[] = {[16'h0301 : 16'h0307]};
      bins param[] = {[16'h0401 : 16'h0407]};
      bins limbs[] = {[16'h0501 : 16'h0507]};
      bins galois_rotate = {16'h0606};
      bins noise[] = {[16'h0701 : 16'h0707]};
      bins crc[] = {[16'h0801 : 16'h0807]};
      bins range[] = {[16'h0901 : 16'h0907]};
      bins ecc[] = {[16'h0A01 : 16'h0A07]};
    }
    // RESET has no bin, because the engine never writes that code: a job
    // killed by a software reset ends without a completion.
    cp_end: coverpoint status_reg {bins watchdog = {`BXM_ST_WATCHDOG};}
  endgroup

  // Both phases on every ring, phase 0 only after a wrap
  wire [2:0] ring_phase = {cpl_ring, cpl_phase};

  covergroup cg_rings @(posedge clk iff cpl_event_reg);
    cp_ring_phase: coverpoint ring_phase_reg {bins ring_phase[] = {[0 : 7]};}
  endgroup

  always_ff @(posedge clk) begin
    if (rst) begin
      size_event_reg   <= 1'b0;
      failed_event_reg <= 1'b0;
      cpl_event_reg    <= 1'b0;
    end else begin
      size_event_reg   <= job_ok;
      failed_event_reg <= cpl_failed;
      cpl_event_reg    <= cpl_fire;
    end
    if (job_ok) begin
      op_nmin_reg <= op_nmin;
      op_nmax_reg <= op_nmax;
      op_lmin_reg <= op_lmin;
      op_lmax_reg <= op_lmax;
    end
    if (cpl_failed) begin
      class_op_reg <= class_op;
      status_reg   <= cpl_status;
    end
    if (cpl_fire) ring_phase_reg <= ring_phase;
  end

  // ==========================================================================
  // Read IDs, order and 4 KiB splits
  // ==========================================================================
  logic [          IDS-1:0] id_busy;
  logic [             31:0] id_order    [0:IDS-1];
  logic [             31:0] order_count;
  logic                     r_in_burst;
  logic [`BXM_AXI_ID_W-1:0] r_last_id;
  logic [              5:0] reads_open;
  logic [              5:0] reads_after;

  // Counted with this cycle's handshakes, so a reset that follows the 31st AR
  // at once still shows it
  assign reads_after = reads_open + 6'(ar_fire) - 6'(r_fire && m_rlast);

  always_ff @(posedge clk) begin
    if (rst) begin
      id_busy     <= '0;
      order_count <= 32'd0;
      r_in_burst  <= 1'b0;
      reads_open  <= 6'd0;
    end else begin
      reads_open <= reads_after;
      if (ar_fire) begin
        id_busy[m_arid]  <= 1'b1;
        id_order[m_arid] <= order_count;
        order_count      <= order_count + 32'd1;
      end
      if (r_fire) begin
        r_in_burst <= !m_rlast;
        r_last_id  <= m_rid;
        if (m_rlast && !(ar_fire && m_arid == m_rid)) id_busy[m_rid] <= 1'b0;
      end
    end
  end

  // A first beat that overtakes an older read
  logic r_overtakes;

  always_comb begin
    r_overtakes = 1'b0;
    for (int k = 0; k < IDS; k++)
    if (id_busy[k] && k != int'(m_rid) && id_order[k] < id_order[m_rid]) r_overtakes = 1'b1;
  end

  wire ar_ends_at_4k = ((m_araddr + (`BXM_ADDR_W'(m_arlen) + 1) * BEAT_BYTES) & 40'hFFF) == 0;
  wire aw_ends_at_4k = ((m_awaddr + (`BXM_ADDR_W'(m_awlen) + 1) * BEAT_BYTES) & 40'hFFF) == 0;

  c_read_reordered :
  cover property (@(posedge clk) disable iff (rst) r_fire && !r_in_burst && r_overtakes);
  c_read_interleaved :
  cover property (@(posedge clk) disable iff (rst) r_fire && r_in_burst && m_rid != r_last_id);
  c_read_ids_all :
  cover property (@(posedge clk) disable iff (rst) reads_after == 6'(READS_MAX));
  c_read_split_4k :
  cover property (@(posedge clk) disable iff (rst) ar_fire && ar_ends_at_4k && m_arlen != 8'd15);
  c_write_split_4k :
  cover property (@(posedge clk) disable iff (rst) aw_fire && aw_ends_at_4k && m_awlen != 8'd15);
  c_read_slverr :
  cover property (@(posedge clk) disable iff (rst) r_fire && m_rresp == 2'b10);
  c_read_decerr :
  cover property (@(posedge clk) disable iff (rst) r_fire && m_rresp == 2'b11);
  c_write_slverr :
  cover property (@(posedge clk) disable iff (rst) b_fire && m_bresp == 2'b10);
  c_write_decerr :
  cover property (@(posedge clk) disable iff (rst) b_fire && m_bresp == 2'b11);

  // ==========================================================================
  // Jobs, scrub and scratchpad errors
  // ==========================================================================
  c_jobs_both_barrier :
  cover property (@(posedge clk) disable iff (rst) job_active == 2'b11 && barrier_waiting);
  c_scrub_after_abort :
  cover property (@(posedge clk) disable iff (rst)
      scrub_valid && scrub_ready && job_aborted[scrub_job]);
  c_ecc_single :
  cover property (@(posedge clk) disable iff (rst) ecc_corr);
  c_ecc_double :
  cover property (@(posedge clk) disable iff (rst) ecc_uncorr);

  // ==========================================================================
  // Resets in mid-operation
  // ==========================================================================
  // Counts of key requests, body write-backs and write bursts not yet
  // finished, all cleared by the pin reset like the design
  logic [7:0] key_open;
  logic [7:0] body_open;
  logic [7:0] writes_open;
  logic       rst_prev;
  logic       srst_prev;

  always_ff @(posedge clk) begin
    rst_prev  <= rst;
    srst_prev <= srst_req;
    if (rst) begin
      key_open    <= 8'd0;
      body_open   <= 8'd0;
      writes_open <= 8'd0;
    end else begin
      key_open <= key_open + 8'(ks_req_valid && ks_req_ready) -
          8'(ks_valid && ks_ready && ks_last && key_open != 8'd0);
      body_open <= body_open + 8'(dout_valid && dout_ready) - 8'(dout_done && body_open != 8'd0);
      writes_open <= writes_open + 8'(aw_fire) - 8'(b_fire && writes_open != 8'd0);
    end
  end

  // The first pin reset starts from random state, so it is left out by time
  wire pin_start = rst && !rst_prev && $realtime > 100ns;
  wire soft_start = srst_req && !srst_prev && !rst;
  wire writing_back = body_open != 8'd0 || writes_open != 8'd0;

  c_pin_reset_key_stream :
  cover property (@(posedge clk) pin_start && key_open != 8'd0);
  c_pin_reset_slot_load :
  cover property (@(posedge clk) pin_start && slot_busy != '0);
  c_pin_reset_write_back :
  cover property (@(posedge clk) pin_start && writing_back);
  c_soft_reset_key_stream :
  cover property (@(posedge clk) soft_start && key_open != 8'd0);
  c_soft_reset_slot_load :
  cover property (@(posedge clk) soft_start && slot_busy != '0);
  c_soft_reset_write_back :
  cover property (@(posedge clk) soft_start && writing_back);

  cg_sizes   u_sizes = new;
  cg_classes u_classes = new;
  cg_rings   u_rings = new;

endmodule

bind bxm_top bxm_top_cover #(
    .AXI_DW  (AXI_DW),
    .LOGN_MAX(LOGN_MAX),
    .LMAX    (LMAX)
) u_top_cover (
    .clk            (clk),
    .rst            (rst),
    .srst_req       (srst_req),
    .f_rsp_valid    (f_rsp_valid),
    .f_rsp_data     (f_rsp_data),
    .f_rsp_last     (f_rsp_last),
    .dctl_valid     (dctl_valid),
    .dctl_ready     (dctl_ready),
    .dctl_uop       (dctl_uop),
    .dctl_data      (dctl_data),
    .ring_cq_base   (ring_cq_base),
    .ring_size_log2 (ring_size_log2),
    .chk_start_valid(chk_start_valid),
    .chk_start_job  (chk_start_job),
    .chk_start_op   (chk_start_op),
    .chk_hdr_valid  (chk_hdr_valid),
    .chk_hdr_job    (chk_hdr_job),
    .chk_hdr_limbs  (chk_hdr_limbs),
    .chk_hdr_logn   (chk_hdr_logn),
    .job_active     (job_active),
    .barrier_waiting(u_cmd.u_dispatch.state_reg == 3'd1 && u_cmd.u_dispatch.barrier_reg),
    .kill_valid     (kill_valid),
    .kill_job       (kill_job),
    .scrub_valid    (scrub_valid),
    .scrub_ready    (scrub_ready),
    .scrub_job      (u_cmd.scrub_job_reg),
    .ecc_corr       (ecc_corr),
    .ecc_uncorr     (ecc_uncorr),
    .ks_req_valid   (ks_req_valid),
    .ks_req_ready   (ks_req_ready),
    .ks_valid       (ks_valid),
    .ks_ready       (ks_ready),
    .ks_last        (ks_last),
    .slot_busy      (slot_busy),
    .dout_valid     (dout_valid),
    .dout_ready     (dout_ready),
    .dout_done      (dout_done),
    .m_arvalid      (m_arvalid),
    .m_arready      (m_arready),
    .m_arid         (m_arid),
    .m_araddr       (m_araddr),
    .m_arlen        (m_arlen),
    .m_rvalid       (m_rvalid),
    .m_rready       (m_rready),
    .m_rid          (m_rid),
    .m_rresp        (m_rresp),
    .m_rlast        (m_rlast),
    .m_awvalid      (m_awvalid),
    .m_awready      (m_awready),
    .m_awaddr       (m_awaddr),
    .m_awlen        (m_awlen),
    .m_bvalid       (m_bvalid),
    .m_bready       (m_bready),
    .m_bresp        (m_bresp)
);
