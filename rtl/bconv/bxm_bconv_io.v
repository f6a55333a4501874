// ============================================================================
// bxm_bconv_io.v : scratchpad reads, input buffer and result writes
// ============================================================================
`include "bxm_defs.vh"

module bxm_bconv_io #(
    parameter LANES     = 64,
    parameter MAC_LANES = 64,
    parameter MW        = 36,
    parameter SLOTS     = 8,
    parameter XROWS     = 8,
    parameter XAW       = 6
) (
    input  wire                     clk,
    input  wire                     rst,
    // Micro-op setup
    input  wire                     start,
    input  wire                     flush,
    input  wire                     job,
    input  wire [              1:0] logn,
    input  wire [    `BXM_LP_W-1:0] rd_base_a,
    input  wire [              4:0] rd_count_a,
    input  wire [    `BXM_LP_W-1:0] rd_base_b,
    input  wire [              4:0] rd_count_b,
    input  wire [              4:0] rd_index_b,
    input  wire [    `BXM_LP_W-1:0] wr_base,
    input  wire [              4:0] wr_count,
    // Input buffer
    output wire                     x_full,
    input  wire                     x_release,
    input  wire                     x_rd_en,
    input  wire [          XAW-1:0] x_rd_addr,
    output wire [ MAC_LANES*MW-1:0] x_rd_data,
    // Results
    input  wire                     out_reserve,
    output wire                     out_room,
    input  wire                     out_valid,
    input  wire [ MAC_LANES*MW-1:0] out_data,
    output wire                     wr_last,
    output wire                     idle,
    // Scratchpad
    output wire                     req_valid,
    input  wire                     req_ready,
    output wire                     req_write,
    output wire                     req_mode,
    output wire                     req_job,
    output wire [    `BXM_LP_W-1:0] req_lp,
    output wire [              9:0] req_row,
    output wire [              1:0] req_logn,
    output wire [LANES*`BXM_MW-1:0] req_wdata,
    input  wire                     rd_valid,
    input  wire [LANES*`BXM_MW-1:0] rd_data
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam integer SW = `BXM_MW;
  localparam integer LPW = `BXM_LP_W;
  localparam integer UP = (MAC_LANES > LANES) ? MAC_LANES / LANES : 1;
  localparam integer DOWN = (LANES > MAC_LANES) ? LANES / MAC_LANES : 1;
  localparam integer ELANES = LANES * UP;
  localparam integer ENTRIES = SLOTS / DOWN;
  localparam integer BATCH_ROWS = ENTRIES * UP;
  localparam integer ROW_W = LANES * SW;
  localparam integer MROW_W = MAC_LANES * MW;
  localparam integer E_W = ELANES * SW;
  localparam integer RQ_DEPTH = 8;
  localparam integer WQ_DEPTH = 8;
  localparam integer RCW = $clog2(RQ_DEPTH) + 1;
  localparam integer WCW = $clog2(WQ_DEPTH) + 1;
  localparam integer CREDITS = WQ_DEPTH * DOWN;
  localparam integer LOG_BATCH = $clog2(SLOTS * MAC_LANES);
  localparam integer HW = (UP > 1) ? $clog2(UP) : 1;
  localparam integer DW = (DOWN > 1) ? $clog2(DOWN) : 1;
  localparam integer EW = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;

  localparam integer H_LAST_I = UP - 1;
  localparam integer D_LAST_I = DOWN - 1;
  localparam integer E_LAST_I = ENTRIES - 1;
  localparam [HW-1:0] H_LAST = H_LAST_I[HW-1:0];
  localparam [DW-1:0] D_LAST = D_LAST_I[DW-1:0];
  localparam [EW-1:0] E_LAST = E_LAST_I[EW-1:0];
  localparam [9:0] BATCH_ROWS_V = BATCH_ROWS[9:0];
  localparam [9:0] UP_V = UP[9:0];
  localparam [XAW-1:0] SLOTS_X = SLOTS[XAW-1:0];
  localparam [XAW-1:0] DOWN_X = DOWN[XAW-1:0];
  localparam [4:0] RQ_LIMIT = RQ_DEPTH[4:0];
  localparam [5:0] CREDITS_V = CREDITS[5:0];
  localparam [5:0] DOWN_C = DOWN[5:0];

  // --------------------------------------------------------------------------
  // Micro-op registers
  // --------------------------------------------------------------------------
  reg            hold_reg;
  reg            hold_write_reg;
  reg            job_reg;
  reg  [    1:0] logn_reg;
  reg  [LPW-1:0] base_a_reg;
  reg  [    4:0] count_a_reg;
  reg  [LPW-1:0] base_b_reg;
  reg  [    4:0] index_b_reg;
  reg  [    4:0] lp_last_reg;
  reg  [LPW-1:0] wr_base_reg;
  reg  [    9:0] batch_last_reg;

  wire [   15:0] coefs = 16'd4096 << logn;
  wire [   15:0] batches = coefs >> LOG_BATCH;

  always @(posedge clk) begin
    if (start) begin
      job_reg        <= job;
      logn_reg       <= logn;
      base_a_reg     <= rd_base_a;
      count_a_reg    <= rd_count_a;
      base_b_reg     <= rd_base_b;
      index_b_reg    <= rd_index_b;
      lp_last_reg    <= rd_count_a + rd_count_b - 5'd1;
      wr_base_reg    <= wr_base;
      batch_last_reg <= batches[9:0] - 10'd1;
    end
  end

  // --------------------------------------------------------------------------
  // Read walk
  // --------------------------------------------------------------------------
  reg [9:0] rd_batch_reg;
  reg [EW-1:0] rd_entry_reg;
  reg [4:0] rd_lp_reg;
  reg [HW-1:0] rd_piece_reg;
  reg rd_finished_reg;
  reg [4:0] rd_inflight_reg;

  wire rd_lp_b = (rd_lp_reg >= count_a_reg);
  wire [4:0] rd_lp_off = rd_lp_b ? rd_lp_reg - count_a_reg : rd_lp_reg;
  wire [LPW-1:0] rd_lp = (rd_lp_b ? base_b_reg : base_a_reg) + {{(LPW - 5) {1'b0}}, rd_lp_off};
  wire [   9:0] rd_row = rd_batch_reg * BATCH_ROWS_V + {{(10 - EW) {1'b0}}, rd_entry_reg} * UP_V +
                        {{(10 - HW) {1'b0}}, rd_piece_reg};
  wire          rd_last = (rd_batch_reg == batch_last_reg) && (rd_entry_reg == E_LAST) &&
                          (rd_lp_reg == lp_last_reg) && (rd_piece_reg == H_LAST);

  // --------------------------------------------------------------------------
  // Read data queue
  // --------------------------------------------------------------------------
  wire rq_valid;
  wire [ROW_W-1:0] rq_data;
  wire [RCW-1:0] rq_count;
  wire rq_pop;
  wire rq_in_ready;

  bxm_fifo_ram #(
      .WIDTH(ROW_W),
      .DEPTH(RQ_DEPTH)
  ) u_read_queue (
      .clk      (clk),
      .rst      (rst || (flush && (rd_inflight_reg == 5'd0))),
      .in_valid (rd_valid),
      .in_ready (rq_in_ready),
      .in_data  (rd_data),
      .out_valid(rq_valid),
      .out_ready(rq_pop),
      .out_data (rq_data),
      .count    (rq_count)
  );

  // --------------------------------------------------------------------------
  // Input buffer fill
  // --------------------------------------------------------------------------
  reg  [ EW-1:0] ld_entry_reg;
  reg  [    4:0] ld_lp_reg;
  reg  [ HW-1:0] ld_piece_reg;
  reg  [ DW-1:0] ld_part_reg;
  reg            x_full_reg;

  wire [E_W-1:0] entry_word;
  wire           ld_lp_b = (ld_lp_reg >= count_a_reg);
  wire [    7:0] ld_index = {3'd0, ld_lp_b ? ld_lp_reg - count_a_reg + index_b_reg : ld_lp_reg};
  wire           ld_active = rq_valid && !x_full_reg && !flush;
  wire           ld_whole = (ld_piece_reg == H_LAST);
  wire           ld_write = ld_active && ld_whole;
  wire           ld_part_last = (ld_part_reg == D_LAST);
  wire           ld_entry_done = ld_write && ld_part_last && (ld_lp_reg == lp_last_reg);
  wire           ld_batch_done = ld_entry_done && (ld_entry_reg == E_LAST);

  assign rq_pop = ld_active && (!ld_whole || ld_part_last);

  generate
    if (UP > 1) begin : g_gather
      reg [E_W-ROW_W-1:0] gather_reg;
      assign entry_word = {rq_data, gather_reg};
      always @(posedge clk) begin
        if (ld_active && !ld_whole) begin
          gather_reg[ld_piece_reg*ROW_W+:ROW_W] <= rq_data;
        end
      end
    end else begin : g_direct
      assign entry_word = rq_data;
    end
  endgenerate

  // Input buffer word, low MW bits of every residue
  reg [MROW_W-1:0] x_wr_data;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < MAC_LANES; lane = lane + 1) begin
      x_wr_data[lane*MW+:MW] = entry_word[(ld_part_reg*MAC_LANES+lane)*SW+:MW];
    end
  end

  wire [XAW-1:0] x_wr_addr = ld_index[XAW-1:0] * SLOTS_X + {{(XAW - EW) {1'b0}}, ld_entry_reg} * DOWN_X +
                            {{(XAW - DW) {1'b0}}, ld_part_reg};

  bxm_ram_sp #(
      .WIDTH(MROW_W),
      .DEPTH(XROWS * SLOTS),
      .AW   (XAW)
  ) u_x_ram (
      .clk  (clk),
      .en   (ld_write || x_rd_en),
      .we   (ld_write),
      .addr (ld_write ? x_wr_addr : x_rd_addr),
      .wdata(x_wr_data),
      .rdata(x_rd_data)
  );

  assign x_full = x_full_reg;

  // --------------------------------------------------------------------------
  // Result gather and write queue
  // --------------------------------------------------------------------------
  reg     [ DW-1:0] out_part_reg;
  reg     [    5:0] credit_reg;
  reg     [E_W-1:0] out_word;
  wire              out_push = out_valid && (out_part_reg == D_LAST) && !flush;
  integer           out_lane;

  generate
    if (DOWN > 1) begin : g_pack
      // The clocked loop has its own index, because one variable shared with
      // the combinational loop below would have two drivers in synthesis.
      reg     [E_W-1:0] out_gather_reg;
      integer           gather_lane;
      always @(posedge clk) begin
        if (out_valid) begin
          for (gather_lane = 0; gather_lane < MAC_LANES; gather_lane = gather_lane + 1) begin
            out_gather_reg[(out_part_reg*MAC_LANES+gather_lane)*SW+:SW] <= {
              {(SW - MW) {1'b0}}, out_data[gather_lane*MW+:MW]
            };
          end
        end
      end
      always @(*) begin
        out_word = out_gather_reg;
        for (out_lane = 0; out_lane < MAC_LANES; out_lane = out_lane + 1) begin
          out_word[((DOWN-1)*MAC_LANES+out_lane)*SW+:SW] = {
            {(SW - MW) {1'b0}}, out_data[out_lane*MW+:MW]
          };
        end
      end
    end else begin : g_pass
      always @(*) begin
        for (out_lane = 0; out_lane < MAC_LANES; out_lane = out_lane + 1) begin
          out_word[out_lane*SW+:SW] = {{(SW - MW) {1'b0}}, out_data[out_lane*MW+:MW]};
        end
      end
    end
  endgenerate

  wire           wq_valid;
  wire [E_W-1:0] wq_data;
  wire [WCW-1:0] wq_count;
  wire           wq_in_ready;
  wire           wq_pop;

  bxm_fifo_ram #(
      .WIDTH(E_W),
      .DEPTH(WQ_DEPTH)
  ) u_write_queue (
      .clk      (clk),
      .rst      (rst || (flush && !hold_reg)),
      .in_valid (out_push),
      .in_ready (wq_in_ready),
      .in_data  (out_word),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data (wq_data),
      .count    (wq_count)
  );

  assign out_room = (credit_reg != 6'd0);

  // --------------------------------------------------------------------------
  // Write walk
  // --------------------------------------------------------------------------
  reg [9:0] wr_batch_reg;
  reg [4:0] wr_lp_reg;
  reg [EW-1:0] wr_entry_reg;
  reg [HW-1:0] wr_piece_reg;

  wire [4:0] wr_lp_last = wr_count - 5'd1;
  wire [LPW-1:0] wr_lp = wr_base_reg + {{(LPW - 5) {1'b0}}, wr_lp_reg};
  wire [   9:0] wr_row = wr_batch_reg * BATCH_ROWS_V + {{(10 - EW) {1'b0}}, wr_entry_reg} * UP_V +
                        {{(10 - HW) {1'b0}}, wr_piece_reg};
  wire wr_entry_end = (wr_piece_reg == H_LAST);

  // --------------------------------------------------------------------------
  // Scratchpad requests, writes first
  // --------------------------------------------------------------------------

  wire [5:0] read_reserved = {{(6 - RCW) {1'b0}}, rq_count} + {1'b0, rd_inflight_reg};
  wire read_room = (read_reserved < {1'b0, RQ_LIMIT});
  wire want_write = wq_valid && !flush;
  wire want_read = !rd_finished_reg && read_room && !flush;
  wire pick_write = hold_reg ? hold_write_reg : want_write;

  assign req_valid = hold_reg || want_write || want_read;
  assign req_write = pick_write;
  assign req_mode  = `BXM_SPAD_ROW;
  assign req_job   = job_reg;
  assign req_lp    = pick_write ? wr_lp : rd_lp;
  assign req_row   = pick_write ? wr_row : rd_row;
  assign req_logn  = logn_reg;
  assign req_wdata = wq_data[wr_piece_reg*ROW_W+:ROW_W];

  wire read_grant = req_valid && req_ready && !pick_write;
  wire write_grant = req_valid && req_ready && pick_write;

  assign wq_pop = write_grant && wr_entry_end;
  assign wr_last = write_grant && wr_entry_end && (wr_batch_reg == batch_last_reg) &&
                   (wr_lp_reg == wr_lp_last) && (wr_entry_reg == E_LAST);
  assign idle = (rd_inflight_reg == 5'd0) && !hold_reg;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      rd_batch_reg    <= 10'd0;
      rd_entry_reg    <= {EW{1'b0}};
      rd_lp_reg       <= 5'd0;
      rd_piece_reg    <= {HW{1'b0}};
      rd_finished_reg <= 1'b1;
      rd_inflight_reg <= 5'd0;
      ld_entry_reg    <= {EW{1'b0}};
      ld_lp_reg       <= 5'd0;
      ld_piece_reg    <= {HW{1'b0}};
      ld_part_reg     <= {DW{1'b0}};
      x_full_reg      <= 1'b0;
      out_part_reg    <= {DW{1'b0}};
      credit_reg      <= CREDITS_V;
      wr_batch_reg    <= 10'd0;
      wr_lp_reg       <= 5'd0;
      wr_entry_reg    <= {EW{1'b0}};
      wr_piece_reg    <= {HW{1'b0}};
      hold_reg        <= 1'b0;
      hold_write_reg  <= 1'b0;
    end else begin
      hold_reg        <= req_valid && !req_ready;
      hold_write_reg  <= pick_write;
      rd_inflight_reg <= rd_inflight_reg + {4'd0, read_grant} - {4'd0, rd_valid};

      if (start) begin
        rd_batch_reg    <= 10'd0;
        rd_entry_reg    <= {EW{1'b0}};
        rd_lp_reg       <= 5'd0;
        rd_piece_reg    <= {HW{1'b0}};
        rd_finished_reg <= 1'b0;
        ld_entry_reg    <= {EW{1'b0}};
        ld_lp_reg       <= 5'd0;
        ld_piece_reg    <= {HW{1'b0}};
        ld_part_reg     <= {DW{1'b0}};
        x_full_reg      <= 1'b0;
        out_part_reg    <= {DW{1'b0}};
        credit_reg      <= CREDITS_V;
        wr_batch_reg    <= 10'd0;
        wr_lp_reg       <= 5'd0;
        wr_entry_reg    <= {EW{1'b0}};
        wr_piece_reg    <= {HW{1'b0}};
      end else begin
        // Read walk
        if (flush) begin
          rd_finished_reg <= 1'b1;
        end else if (read_grant) begin
          if (rd_last) rd_finished_reg <= 1'b1;
          if (rd_piece_reg != H_LAST) begin
            rd_piece_reg <= rd_piece_reg + 1'b1;
          end else begin
            rd_piece_reg <= {HW{1'b0}};
            if (rd_lp_reg != lp_last_reg) begin
              rd_lp_reg <= rd_lp_reg + 5'd1;
            end else begin
              rd_lp_reg <= 5'd0;
              if (rd_entry_reg != E_LAST) begin
                rd_entry_reg <= rd_entry_reg + 1'b1;
              end else begin
                rd_entry_reg <= {EW{1'b0}};
                rd_batch_reg <= rd_batch_reg + 10'd1;
              end
            end
          end
        end

        // Input buffer fill
        if (ld_active) begin
          if (!ld_whole) begin
            ld_piece_reg <= ld_piece_reg + 1'b1;
          end else if (!ld_part_last) begin
            ld_part_reg <= ld_part_reg + 1'b1;
          end else begin
            ld_piece_reg <= {HW{1'b0}};
            ld_part_reg  <= {DW{1'b0}};
            if (ld_lp_reg != lp_last_reg) begin
              ld_lp_reg <= ld_lp_reg + 5'd1;
            end else begin
              ld_lp_reg    <= 5'd0;
              ld_entry_reg <= (ld_entry_reg == E_LAST) ? {EW{1'b0}} : ld_entry_reg + 1'b1;
            end
          end
        end
        if (ld_batch_done) begin
          x_full_reg <= 1'b1;
        end else if (x_release) begin
          x_full_reg <= 1'b0;
        end

        // Result gather and credits
        if (out_valid) begin
          out_part_reg <= (out_part_reg == D_LAST) ? {DW{1'b0}} : out_part_reg + 1'b1;
        end
        credit_reg <= credit_reg - {5'd0, out_reserve} + (wq_pop ? DOWN_C : 6'd0);

        // Write walk
        if (write_grant) begin
          if (!wr_entry_end) begin
            wr_piece_reg <= wr_piece_reg + 1'b1;
          end else begin
            wr_piece_reg <= {HW{1'b0}};
            if (wr_entry_reg != E_LAST) begin
              wr_entry_reg <= wr_entry_reg + 1'b1;
            end else begin
              wr_entry_reg <= {EW{1'b0}};
              if (wr_lp_reg != wr_lp_last) begin
                wr_lp_reg <= wr_lp_reg + 5'd1;
              end else begin
                wr_lp_reg    <= 5'd0;
                wr_batch_reg <= wr_batch_reg + 10'd1;
              end
            end
          end
        end
      end
    end
  end

  // Ready flags that the credit scheme keeps high
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, rq_in_ready, wq_in_ready, wq_count, coefs, batches[15:10], ld_index};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
