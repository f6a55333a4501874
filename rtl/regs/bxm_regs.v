// ============================================================================
// bxm_regs.v : AXI4-Lite register file, rings and slot store
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_regs_defs.vh"

module bxm_regs #(
    parameter LANES      = 64,
    parameter AXI_DW     = 512,
    parameter LOGN_MAX   = 14,
    parameter LMAX       = 8,
    parameter MAC_LANES  = 64,
    parameter SPAD_DEPTH = `BXM_SPAD_DEPTH,
    parameter CLIENTS    = `BXM_CP_COUNT
) (
    input  wire                                   clk,
    input  wire                                   rst,
    // AXI4-Lite slave
    input  wire                                   s_awvalid,
    output wire                                   s_awready,
    // Byte offsets inside a register are ignored, wstrb selects the lanes
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           `BXM_LITE_ADDR_W-1:0] s_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                   s_wvalid,
    output wire                                   s_wready,
    input  wire [           `BXM_LITE_DATA_W-1:0] s_wdata,
    input  wire [                            3:0] s_wstrb,
    output wire                                   s_bvalid,
    input  wire                                   s_bready,
    output wire [                            1:0] s_bresp,
    input  wire                                   s_arvalid,
    output wire                                   s_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           `BXM_LITE_ADDR_W-1:0] s_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                   s_rvalid,
    input  wire                                   s_rready,
    output reg  [           `BXM_LITE_DATA_W-1:0] s_rdata,
    output wire [                            1:0] s_rresp,
    output wire [                 `BXM_RINGS-1:0] irq,
    // bxm_cmd
    output wire [     `BXM_RINGS*`BXM_ADDR_W-1:0] ring_base,
    output wire [`BXM_RINGS*`BXM_RING_LOG2_W-1:0] ring_size_log2,
    output wire [ `BXM_RINGS*`BXM_RING_IDX_W-1:0] ring_tail,
    output wire [     `BXM_RINGS*`BXM_ADDR_W-1:0] ring_cq_base,
    input  wire [ `BXM_RINGS*`BXM_RING_IDX_W-1:0] ring_head,
    output wire                                   enable,
    output wire [                           31:0] watchdog_limit,
    output wire [                `BXM_NSLOTS-1:0] slot_loaded,
    output wire [                `BXM_NSLOTS-1:0] slot_block,
    input  wire [                `BXM_NSLOTS-1:0] slot_busy,
    input  wire [                            1:0] job_busy,
    input  wire                                   cpl_valid,
    input  wire [                            1:0] cpl_ring,
    input  wire                                   err_count_valid,
    input  wire [              `BXM_STATUS_W-1:0] err_count_code,
    output wire                                   srst_req,
    input  wire                                   srst_quiet,
    output reg                                    soft_clear,
    // Event inputs
    input  wire                                   ntt_active,
    input  wire                                   ntt_fire,
    input  wire                                   ecc_corr,
    input  wire                                   ecc_uncorr,
    input  wire [           `BXM_SPAD_BANK_W-1:0] ecc_log_bank,
    input  wire [           `BXM_SPAD_WORD_W-1:0] ecc_log_word,
    input  wire [            `BXM_SPAD_REQ_W-1:0] ecc_log_req,
    input  wire [                 `BXM_JOB_W-1:0] ecc_log_job,
    // Slot load read client of bxm_dma
    output wire                                   sl_req_valid,
    input  wire                                   sl_req_ready,
    output wire [                `BXM_ADDR_W-1:0] sl_req_addr,
    output wire [                           23:0] sl_req_bytes,
    input  wire                                   sl_rsp_valid,
    input  wire [                     AXI_DW-1:0] sl_rsp_data,
    input  wire                                   sl_rsp_last,
    input  wire                                   sl_rsp_err,
    // Constant ports
    input  wire [                    CLIENTS-1:0] c_req_valid,
    output wire [                    CLIENTS-1:0] c_req_ready,
    input  wire [     CLIENTS*`BXM_CP_ADDR_W-1:0] c_req_addr,
    output wire [                    CLIENTS-1:0] c_rsp_valid,
    output wire [        CLIENTS*`BXM_WORD_W-1:0] c_rsp_data
);

  localparam integer RINGS = `BXM_RINGS;
  localparam integer IDX_W = `BXM_RING_IDX_W;
  localparam integer LOG2_W = `BXM_RING_LOG2_W;
  localparam integer ERRS = `BXM_ST_COUNT;
  localparam [15:0] A_ERR_FIRST = `BXM_REG_ERR_BASE + 16'd4;
  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;
  localparam [1:0] RESP_OKAY = 2'b00;

  localparam [7:0] BUILD_LANES = LANES[7:0];
  localparam [3:0] BUILD_LOGN = LOGN_MAX[3:0];
  localparam [3:0] BUILD_LMAX = LMAX[3:0];
  localparam [7:0] BUILD_MAC = MAC_LANES[7:0];
  localparam integer AXI_BYTES = AXI_DW / 8;
  localparam [7:0] BUILD_AXI = AXI_BYTES[7:0];
  localparam [31:0] BUILD_VALUE = {BUILD_AXI, BUILD_MAC, BUILD_LMAX, BUILD_LOGN, BUILD_LANES};
  localparam [31:0] BANK_DEPTH_VALUE = SPAD_DEPTH;

  // Register word offsets
  localparam [15:0] A_ID = `BXM_REG_ID;
  localparam [15:0] A_VERSION = `BXM_REG_VERSION;
  localparam [15:0] A_BUILD = `BXM_REG_BUILD;
  localparam [15:0] A_BANK_DEPTH = `BXM_REG_BANK_DEPTH;
  localparam [15:0] A_CTRL = `BXM_REG_CTRL;
  localparam [15:0] A_STATUS = `BXM_REG_STATUS;
  localparam [15:0] A_WATCHDOG = `BXM_REG_WATCHDOG;
  localparam [15:0] A_NTT_CYCLES = `BXM_REG_NTT_CYCLES;
  localparam [15:0] A_NTT_BUSY = `BXM_REG_NTT_BUSY;
  localparam [15:0] A_ECC_CORR = `BXM_REG_ECC_CORR;
  localparam [15:0] A_ECC_UNCORR = `BXM_REG_ECC_UNCORR;
  localparam [15:0] A_ERR_BASE = `BXM_REG_ERR_BASE;
  localparam [15:0] A_ERR_END = `BXM_REG_ERR_BASE + 4 * `BXM_ST_COUNT;
  localparam [15:0] A_SLOT_INDEX = `BXM_REG_SLOT_INDEX;
  localparam [15:0] A_SLOT_ADDR_LO = `BXM_REG_SLOT_ADDR_LO;
  localparam [15:0] A_SLOT_ADDR_HI = `BXM_REG_SLOT_ADDR_HI;
  localparam [15:0] A_SLOT_CTRL = `BXM_REG_SLOT_CTRL;
  localparam [15:0] A_SLOT_STATUS = `BXM_REG_SLOT_STATUS;
  localparam [15:0] A_ECC_ULOG = `BXM_REG_ECC_ULOG;
  localparam [15:0] A_ECC_CLOG = `BXM_REG_ECC_CLOG;
  localparam [15:0] A_RING_PAGE = `BXM_REG_RING_BASE;
  localparam [7:0] R_BASE_LO = `BXM_RING_BASE_LO;
  localparam [7:0] R_BASE_HI = `BXM_RING_BASE_HI;
  localparam [7:0] R_SIZE_LOG2 = `BXM_RING_SIZE_LOG2;
  localparam [7:0] R_TAIL = `BXM_RING_TAIL;
  localparam [7:0] R_HEAD = `BXM_RING_HEAD;
  localparam [7:0] R_CQ_LO = `BXM_RING_CQ_LO;
  localparam [7:0] R_CQ_HI = `BXM_RING_CQ_HI;
  localparam [7:0] R_INT_STATUS = `BXM_RING_INT_STATUS;
  localparam [7:0] R_INT_ENABLE = `BXM_RING_INT_ENABLE;

  integer                        ring;
  integer                        code;

  // ==========================================================================
  // AXI4-Lite channels
  // ==========================================================================
  // Channel state sees the pin reset only. The soft reset clears the
  // registers behind the slave but never drops a response in flight.
  reg                            aw_held_reg;
  reg                            w_held_reg;
  reg                            ar_held_reg;
  reg     [`BXM_LITE_ADDR_W-1:2] aw_addr_reg;
  reg     [`BXM_LITE_ADDR_W-1:2] ar_addr_reg;
  reg     [`BXM_LITE_DATA_W-1:0] w_data_reg;
  reg     [                 3:0] w_strb_reg;
  reg                            b_valid_reg;
  reg                            r_valid_reg;

  // Every ready and valid of the slave is low in every reset cycle. AW and W
  // wait while a write response is held, so an accepted write executes in the
  // cycle after both halves are held and no later read can pass it.
  assign s_awready = !rst && !aw_held_reg && !b_valid_reg;
  assign s_wready  = !rst && !w_held_reg && !b_valid_reg;
  assign s_arready = !rst && !ar_held_reg;
  assign s_bvalid  = !rst && b_valid_reg;
  assign s_rvalid  = !rst && r_valid_reg;
  assign s_bresp   = RESP_OKAY;
  assign s_rresp   = RESP_OKAY;

  // A read waits one cycle when a write executes, so it returns the new value
  wire write_fire = aw_held_reg && w_held_reg;
  wire read_fire = ar_held_reg && !r_valid_reg && !write_fire;

  always @(posedge clk) begin
    if (rst) begin
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      ar_held_reg <= 1'b0;
      b_valid_reg <= 1'b0;
      r_valid_reg <= 1'b0;
    end else begin
      if (s_awvalid && s_awready) begin
        aw_held_reg <= 1'b1;
      end else if (write_fire) begin
        aw_held_reg <= 1'b0;
      end

      if (s_wvalid && s_wready) begin
        w_held_reg <= 1'b1;
      end else if (write_fire) begin
        w_held_reg <= 1'b0;
      end

      if (s_arvalid && s_arready) begin
        ar_held_reg <= 1'b1;
      end else if (read_fire) begin
        ar_held_reg <= 1'b0;
      end

      if (write_fire) begin
        b_valid_reg <= 1'b1;
      end else if (s_bready) begin
        b_valid_reg <= 1'b0;
      end

      if (read_fire) begin
        r_valid_reg <= 1'b1;
      end else if (s_rready) begin
        r_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_awvalid && s_awready) begin
      aw_addr_reg <= s_awaddr[`BXM_LITE_ADDR_W-1:2];
    end
    if (s_wvalid && s_wready) begin
      w_data_reg <= s_wdata;
      w_strb_reg <= s_wstrb;
    end
    if (s_arvalid && s_arready) begin
      ar_addr_reg <= s_araddr[`BXM_LITE_ADDR_W-1:2];
    end
  end

  // ==========================================================================
  // Write decode
  // ==========================================================================
  wire [15:0] waddr = {aw_addr_reg[15:2], 2'b00};
  wire [31:0] wmask = {
    {8{w_strb_reg[3]}}, {8{w_strb_reg[2]}}, {8{w_strb_reg[1]}}, {8{w_strb_reg[0]}}
  };
  wire [31:0] wbits = w_data_reg & wmask;
  wire w_ring = write_fire && (aw_addr_reg[15:8] == A_RING_PAGE[15:8]);
  wire [1:0] w_ring_index = aw_addr_reg[7:6];
  wire [7:0] w_ring_reg = {2'b00, aw_addr_reg[5:2], 2'b00};

  function automatic hit;
    input [15:0] offset;
    begin
      hit = write_fire && (waddr == offset);
    end
  endfunction

  function automatic ring_hit;
    input [1:0] index;
    input [7:0] offset;
    begin
      ring_hit = w_ring && (w_ring_index == index) && (w_ring_reg == offset);
    end
  endfunction

  function [IDX_W-1:0] index_mask;
    input [LOG2_W-1:0] size_log2;
    begin
      index_mask = ~({IDX_W{1'b1}} << size_log2);
    end
  endfunction

  function [31:0] bump;
    input [31:0] value;
    input clear;
    input event_in;
    reg [31:0] base;
    begin
      base = clear ? 32'd0 : value;
      bump = (event_in && (base != COUNT_MAX)) ? base + 32'd1 : base;
    end
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================
  wire clear = rst || soft_clear;

  reg enable_reg;
  reg srst_reg;
  reg [31:0] watchdog_reg;
  reg [31:0] ntt_cycles_reg;
  reg [31:0] ntt_busy_reg;
  reg [31:0] ecc_corr_reg;
  reg [31:0] ecc_uncorr_reg;
  reg [31:0] err_reg[1:ERRS-1];
  reg [2:0] slot_index_reg;
  reg [39:6] slot_addr_reg;
  reg [39:6] ring_base_reg[0:RINGS-1];
  reg [LOG2_W-1:0] ring_size_reg[0:RINGS-1];
  reg [IDX_W-1:0] ring_tail_reg[0:RINGS-1];
  reg [39:4] ring_cq_reg[0:RINGS-1];
  reg [RINGS-1:0] int_status_reg;
  reg [RINGS-1:0] int_enable_reg;
  reg [31:0] ecc_ulog_reg;
  reg [31:0] ecc_clog_reg;

  wire load_busy;
  wire [3:0] load_result;
  wire load_start = hit(A_SLOT_CTRL) && wbits[0] && !load_busy && !srst_reg;

  // Control and soft reset
  always @(posedge clk) begin
    if (clear) begin
      enable_reg <= 1'b0;
      srst_reg   <= 1'b0;
      soft_clear <= 1'b0;
    end else begin
      if (hit(A_CTRL)) begin
        if (wmask[`BXM_CTRL_ENABLE]) begin
          enable_reg <= w_data_reg[`BXM_CTRL_ENABLE];
        end
        if (wbits[`BXM_CTRL_SOFT_RESET]) begin
          srst_reg <= 1'b1;
        end
      end
      soft_clear <= srst_reg && srst_quiet;
    end
  end

  // Configuration
  always @(posedge clk) begin
    if (clear) begin
      watchdog_reg   <= `BXM_WATCHDOG_RESET;
      slot_index_reg <= 3'd0;
      slot_addr_reg  <= 34'd0;
    end else begin
      if (hit(A_WATCHDOG)) begin
        watchdog_reg <= (watchdog_reg & ~wmask) | wbits;
      end
      if (hit(A_SLOT_INDEX)) begin
        slot_index_reg <= (slot_index_reg & ~wmask[2:0]) | wbits[2:0];
      end
      if (hit(A_SLOT_ADDR_LO)) begin
        slot_addr_reg[31:6] <= (slot_addr_reg[31:6] & ~wmask[31:6]) | wbits[31:6];
      end
      if (hit(A_SLOT_ADDR_HI)) begin
        slot_addr_reg[39:32] <= (slot_addr_reg[39:32] & ~wmask[7:0]) | wbits[7:0];
      end
    end
  end

  // Counters, an event in the cycle of a clearing write is kept
  always @(posedge clk) begin
    if (clear) begin
      ntt_cycles_reg <= 32'd0;
      ntt_busy_reg   <= 32'd0;
      ecc_corr_reg   <= 32'd0;
      ecc_uncorr_reg <= 32'd0;
      for (code = 1; code < ERRS; code = code + 1) begin
        err_reg[code] <= 32'd0;
      end
    end else begin
      ntt_cycles_reg <= bump(ntt_cycles_reg, hit(A_NTT_CYCLES), ntt_active);
      ntt_busy_reg   <= bump(ntt_busy_reg, hit(A_NTT_BUSY), ntt_fire);
      ecc_corr_reg   <= bump(ecc_corr_reg, hit(A_ECC_CORR), ecc_corr);
      ecc_uncorr_reg <= bump(ecc_uncorr_reg, hit(A_ECC_UNCORR), ecc_uncorr);
      for (code = 1; code < ERRS; code = code + 1) begin
        err_reg[code] <= bump(
            err_reg[code],
            hit(
                A_ERR_BASE + {code[13:0], 2'b00}
            ),
            err_count_valid && (err_count_code == code[7:0])
        );
      end
    end
  end

  // Scratchpad error log, a read logged in the cycle of a clearing write is kept
  wire ulog_clear = hit(A_ECC_ULOG) && wbits[`BXM_ECCLOG_VALID];
  wire clog_clear = hit(A_ECC_CLOG) && wbits[`BXM_ECCLOG_VALID];
  wire ulog_load = ecc_uncorr && (!ecc_ulog_reg[`BXM_ECCLOG_VALID] || ulog_clear);
  wire clog_load = ecc_corr && !ecc_uncorr && (!ecc_clog_reg[`BXM_ECCLOG_VALID] || clog_clear);
  reg [31:0] ecc_entry;

  always @(*) begin
    ecc_entry                    = 32'd0;
    ecc_entry[`BXM_ECCLOG_WORD]  = ecc_log_word;
    ecc_entry[`BXM_ECCLOG_BANK]  = ecc_log_bank;
    ecc_entry[`BXM_ECCLOG_REQ]   = ecc_log_req;
    ecc_entry[`BXM_ECCLOG_JOB]   = ecc_log_job;
    ecc_entry[`BXM_ECCLOG_VALID] = 1'b1;
  end

  always @(posedge clk) begin
    if (clear) begin
      ecc_ulog_reg <= 32'd0;
      ecc_clog_reg <= 32'd0;
    end else begin
      if (ulog_load) begin
        ecc_ulog_reg <= ecc_entry;
      end else if (ulog_clear) begin
        ecc_ulog_reg <= 32'd0;
      end
      if (clog_load) begin
        ecc_clog_reg <= ecc_entry;
      end else if (clog_clear) begin
        ecc_clog_reg <= 32'd0;
      end
    end
  end

  // A SIZE_LOG2 write also cuts TAIL to the new size
  wire [LOG2_W-1:0] w_size = (ring_size_reg[w_ring_index] & ~wmask[LOG2_W-1:0]) | wbits[LOG2_W-1:0];

  // Rings and interrupts, an engine set wins over a clearing write
  always @(posedge clk) begin
    if (clear) begin
      for (ring = 0; ring < RINGS; ring = ring + 1) begin
        ring_base_reg[ring] <= 34'd0;
        ring_size_reg[ring] <= {LOG2_W{1'b0}};
        ring_tail_reg[ring] <= {IDX_W{1'b0}};
        ring_cq_reg[ring]   <= 36'd0;
      end
      int_status_reg <= {RINGS{1'b0}};
      int_enable_reg <= {RINGS{1'b0}};
    end else begin
      for (ring = 0; ring < RINGS; ring = ring + 1) begin
        if (ring_hit(ring[1:0], R_BASE_LO)) begin
          ring_base_reg[ring][31:6] <= (ring_base_reg[ring][31:6] & ~wmask[31:6]) | wbits[31:6];
        end
        if (ring_hit(ring[1:0], R_BASE_HI)) begin
          ring_base_reg[ring][39:32] <= (ring_base_reg[ring][39:32] & ~wmask[7:0]) | wbits[7:0];
        end
        if (ring_hit(ring[1:0], R_SIZE_LOG2)) begin
          ring_size_reg[ring] <= w_size;
          ring_tail_reg[ring] <= ring_tail_reg[ring] & index_mask(w_size);
        end
        if (ring_hit(ring[1:0], R_TAIL)) begin
          ring_tail_reg[ring] <= ((ring_tail_reg[ring] & ~wmask[IDX_W-1:0]) | wbits[IDX_W-1:0]) &
                                 index_mask(ring_size_reg[ring]);
        end
        if (ring_hit(ring[1:0], R_CQ_LO)) begin
          ring_cq_reg[ring][31:4] <= (ring_cq_reg[ring][31:4] & ~wmask[31:4]) | wbits[31:4];
        end
        if (ring_hit(ring[1:0], R_CQ_HI)) begin
          ring_cq_reg[ring][39:32] <= (ring_cq_reg[ring][39:32] & ~wmask[7:0]) | wbits[7:0];
        end
        if (ring_hit(ring[1:0], R_INT_ENABLE)) begin
          if (wmask[0]) begin
            int_enable_reg[ring] <= w_data_reg[0];
          end
        end
        if ((ring_hit(
                ring[1:0], R_INT_STATUS
            ) && wbits[0]) || (cpl_valid && (cpl_ring == ring[1:0]))) begin
          int_status_reg[ring] <= cpl_valid && (cpl_ring == ring[1:0]);
        end
      end
    end
  end

  // ==========================================================================
  // Read mux
  // ==========================================================================
  wire [15:0] raddr = {ar_addr_reg[15:2], 2'b00};
  wire [1:0] r_ring = ar_addr_reg[7:6];
  wire [7:0] r_ring_reg = {2'b00, ar_addr_reg[5:2], 2'b00};
  wire [3:0] err_index = raddr[5:2];
  reg [31:0] read_value;
  reg [31:0] ring_value;

  // HEAD is read under the present size as well. bxm_cmd cuts its own copy
  // one cycle after a SIZE_LOG2 write, and a read can be answered in that cycle.
  wire [IDX_W-1:0] r_head = ring_head[r_ring*IDX_W+:IDX_W] & index_mask(ring_size_reg[r_ring]);

  always @(*) begin
    ring_value = 32'd0;
    case (r_ring_reg)
      R_BASE_LO:    ring_value = {ring_base_reg[r_ring][31:6], 6'd0};
      R_BASE_HI:    ring_value = {24'd0, ring_base_reg[r_ring][39:32]};
      R_SIZE_LOG2:  ring_value = {{(32 - LOG2_W) {1'b0}}, ring_size_reg[r_ring]};
      R_TAIL:       ring_value = {{(32 - IDX_W) {1'b0}}, ring_tail_reg[r_ring]};
      R_HEAD:       ring_value = {{(32 - IDX_W) {1'b0}}, r_head};
      R_CQ_LO:      ring_value = {ring_cq_reg[r_ring][31:4], 4'd0};
      R_CQ_HI:      ring_value = {24'd0, ring_cq_reg[r_ring][39:32]};
      R_INT_STATUS: ring_value = {31'd0, int_status_reg[r_ring]};
      R_INT_ENABLE: ring_value = {31'd0, int_enable_reg[r_ring]};
      default:      ring_value = 32'd0;
    endcase
  end

  always @(*) begin
    read_value = 32'd0;
    if (ar_addr_reg[15:8] == A_RING_PAGE[15:8]) begin
      read_value = ring_value;
    end else if ((raddr >= A_ERR_FIRST) && (raddr < A_ERR_END)) begin
      read_value = err_reg[err_index];
    end else begin
      case (raddr)
        A_ID:           read_value = `BXM_ID_VALUE;
        A_VERSION:      read_value = `BXM_VERSION_VALUE;
        A_BUILD:        read_value = BUILD_VALUE;
        A_BANK_DEPTH:   read_value = BANK_DEPTH_VALUE;
        A_CTRL:         read_value = {30'd0, srst_reg, enable_reg};
        A_STATUS:       read_value = {28'd0, load_busy, srst_reg, job_busy};
        A_WATCHDOG:     read_value = watchdog_reg;
        A_NTT_CYCLES:   read_value = ntt_cycles_reg;
        A_NTT_BUSY:     read_value = ntt_busy_reg;
        A_ECC_CORR:     read_value = ecc_corr_reg;
        A_ECC_UNCORR:   read_value = ecc_uncorr_reg;
        A_SLOT_INDEX:   read_value = {29'd0, slot_index_reg};
        A_SLOT_ADDR_LO: read_value = {slot_addr_reg[31:6], 6'd0};
        A_SLOT_ADDR_HI: read_value = {24'd0, slot_addr_reg[39:32]};
        A_SLOT_STATUS:  read_value = {16'd0, load_result, 3'd0, load_busy, slot_loaded};
        A_ECC_ULOG:     read_value = ecc_ulog_reg;
        A_ECC_CLOG:     read_value = ecc_clog_reg;
        default:        read_value = 32'd0;
      endcase
    end
  end

  always @(posedge clk) begin
    if (read_fire) begin
      s_rdata <= read_value;
    end
  end

  // ==========================================================================
  // Outputs to bxm_cmd
  // ==========================================================================
  genvar g;
  generate
    for (g = 0; g < RINGS; g = g + 1) begin : g_ring
      assign ring_base[g*`BXM_ADDR_W+:`BXM_ADDR_W] = {ring_base_reg[g], 6'd0};
      assign ring_size_log2[g*LOG2_W+:LOG2_W] = ring_size_reg[g];
      assign ring_tail[g*IDX_W+:IDX_W] = ring_tail_reg[g];
      assign ring_cq_base[g*`BXM_ADDR_W+:`BXM_ADDR_W] = {ring_cq_reg[g], 4'd0};
    end
  endgenerate

  assign irq            = int_status_reg & int_enable_reg;
  assign enable         = enable_reg;
  assign watchdog_limit = watchdog_reg;
  assign srst_req       = srst_reg;

  // ==========================================================================
  // Slot load and constant ports
  // ==========================================================================
  wire                      ld_en;
  wire                      ld_we;
  wire [`BXM_CP_ADDR_W-1:0] ld_addr;
  wire [        AXI_DW-1:0] ld_wdata;
  wire                      ld_rsp_valid;
  wire [   `BXM_WORD_W-1:0] ld_rsp_data;

  bxm_regs_load #(
      .AXI_DW  (AXI_DW),
      .LOGN_MAX(LOGN_MAX),
      .LMAX    (LMAX)
  ) u_load (
      .clk         (clk),
      .rst         (clear),
      .start       (load_start),
      .start_slot  (slot_index_reg),
      .start_addr  ({slot_addr_reg, 6'd0}),
      .abort       (srst_reg),
      .slot_busy   (slot_busy),
      .slot_block  (slot_block),
      .slot_loaded (slot_loaded),
      .busy        (load_busy),
      .result      (load_result),
      .sl_req_valid(sl_req_valid),
      .sl_req_ready(sl_req_ready),
      .sl_req_addr (sl_req_addr),
      .sl_req_bytes(sl_req_bytes),
      .sl_rsp_valid(sl_rsp_valid),
      .sl_rsp_data (sl_rsp_data),
      .sl_rsp_last (sl_rsp_last),
      .sl_rsp_err  (sl_rsp_err),
      .ld_en       (ld_en),
      .ld_we       (ld_we),
      .ld_addr     (ld_addr),
      .ld_wdata    (ld_wdata),
      .ld_rsp_valid(ld_rsp_valid),
      .ld_rsp_data (ld_rsp_data)
  );

  bxm_regs_const #(
      .AXI_DW (AXI_DW),
      .CLIENTS(CLIENTS)
  ) u_const (
      .clk         (clk),
      .rst         (clear),
      .ld_en       (ld_en),
      .ld_we       (ld_we),
      .ld_addr     (ld_addr),
      .ld_wdata    (ld_wdata),
      .ld_rsp_valid(ld_rsp_valid),
      .ld_rsp_data (ld_rsp_data),
      .c_req_valid (c_req_valid),
      .c_req_ready (c_req_ready),
      .c_req_addr  (c_req_addr),
      .c_rsp_valid (c_rsp_valid),
      .c_rsp_data  (c_rsp_data)
  );

endmodule
