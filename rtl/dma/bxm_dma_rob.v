// ============================================================================
// bxm_dma_rob.v : per-client read reorder buffer and ID slots
// ============================================================================
module bxm_dma_rob #(
    parameter DW     = 512,
    parameter SLOTS  = 14,
    parameter USER_W = 1,
    parameter SLOT_W = (SLOTS <= 2) ? 1 : $clog2(SLOTS)
) (
    input  wire              clk,
    input  wire              rst,
    input  wire [       1:0] discard_job,
    output wire              alloc_ready,
    input  wire              alloc_valid,
    input  wire [       3:0] alloc_len,
    input  wire              alloc_job,
    input  wire [USER_W-1:0] alloc_user,
    output wire [SLOT_W-1:0] alloc_slot,
    input  wire              wr_valid,
    input  wire [SLOT_W-1:0] wr_slot,
    input  wire [    DW-1:0] wr_data,
    input  wire              wr_err,
    output wire              out_valid,
    input  wire              out_ready,
    output wire [    DW-1:0] out_data,
    output wire              out_err,
    output wire              out_last,
    output wire              out_job,
    output wire [USER_W-1:0] out_user,
    output wire [       1:0] job_busy,
    output wire              idle
);

  localparam integer BEATS = 16;
  localparam integer DEPTH = SLOTS * BEATS;
  localparam integer RAM_W = DW + 1;
  localparam integer QUEUE = 4;
  localparam integer ENTRY_W = DW + 3 + USER_W;
  localparam integer LAST_SLOT_I = SLOTS - 1;
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_SLOT_I[SLOT_W-1:0];

  // --------------------------------------------------------------------------
  // Slot state
  // --------------------------------------------------------------------------
  reg [  SLOTS-1:0] busy_reg;
  reg [  SLOTS-1:0] drained_reg;
  reg [  SLOTS-1:0] job_reg;
  reg [        3:0] len_reg         [0:SLOTS-1];
  reg [        4:0] arrived_reg     [0:SLOTS-1];
  reg [ USER_W-1:0] user_reg        [0:SLOTS-1];
  reg [ SLOT_W-1:0] alloc_ptr_reg;
  reg [ SLOT_W-1:0] head_reg;
  reg [        3:0] beat_reg;

  // Read pipeline and output queue
  reg               fetch_valid_reg;
  reg               fetch_last_reg;
  reg               fetch_job_reg;
  reg [ USER_W-1:0] fetch_user_reg;
  reg [ENTRY_W-1:0] queue_reg       [0:QUEUE-1];
  reg [  QUEUE-1:0] queue_job_reg;
  reg [        1:0] queue_rd_reg;
  reg [        1:0] queue_wr_reg;
  reg [        2:0] queue_count_reg;

  // --------------------------------------------------------------------------
  // Allocation
  // --------------------------------------------------------------------------
  assign alloc_ready = !busy_reg[alloc_ptr_reg];
  assign alloc_slot  = alloc_ptr_reg;

  // --------------------------------------------------------------------------
  // Arrival, one beat per cycle in order within a slot
  // --------------------------------------------------------------------------
  wire [4:0] wr_beat = arrived_reg[wr_slot];
  wire wr_take = wr_valid && busy_reg[wr_slot];

  // --------------------------------------------------------------------------
  // Drain, one beat per cycle in slot order
  // --------------------------------------------------------------------------
  // A slot of a killed job is skipped without reading.
  wire head_live = busy_reg[head_reg] && !drained_reg[head_reg];
  wire head_skip = head_live && discard_job[job_reg[head_reg]];
  wire [3:0] head_len = len_reg[head_reg];
  wire [4:0] head_arrived = arrived_reg[head_reg];
  wire [2:0] queue_room = QUEUE[2:0] - queue_count_reg - {2'd0, fetch_valid_reg};

  wire read = head_live && !head_skip && ({1'b0, beat_reg} < head_arrived) && (queue_room != 3'd0);
  wire head_done = (read && (beat_reg == head_len)) || head_skip;

  // Beats of all slots in one register file. A beat is read at the earliest
  // one cycle after its write, so the macros never see a read of the address
  // being written.
  wire [RAM_W-1:0] ram_rd_data;

  bxm_ram_tp #(
      .WIDTH(RAM_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_take),
      .wr_addr({wr_slot, wr_beat[3:0]}),
      .wr_data({wr_err, wr_data}),
      .rd_en  (read),
      .rd_addr({head_reg, beat_reg}),
      .rd_data(ram_rd_data)
  );

  // --------------------------------------------------------------------------
  // Slot updates
  // --------------------------------------------------------------------------
  // A slot is freed only when drained and fully arrived, so its ID is never
  // reissued while a beat of the old burst can still come back.
  integer slot;
  always @(posedge clk) begin
    if (rst) begin
      busy_reg      <= {SLOTS{1'b0}};
      drained_reg   <= {SLOTS{1'b0}};
      alloc_ptr_reg <= {SLOT_W{1'b0}};
      head_reg      <= {SLOT_W{1'b0}};
      beat_reg      <= 4'd0;
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (busy_reg[slot] && drained_reg[slot] && (arrived_reg[slot] == {1'b0, len_reg[slot]} + 5'd1)) begin
          busy_reg[slot] <= 1'b0;
        end
      end

      if (alloc_valid && alloc_ready) begin
        busy_reg[alloc_ptr_reg] <= 1'b1;
        drained_reg[alloc_ptr_reg] <= 1'b0;
        alloc_ptr_reg <= (alloc_ptr_reg == LAST_SLOT) ? {SLOT_W{1'b0}} : alloc_ptr_reg + 1'b1;
      end

      if (head_done) begin
        drained_reg[head_reg] <= 1'b1;
        head_reg              <= (head_reg == LAST_SLOT) ? {SLOT_W{1'b0}} : head_reg + 1'b1;
        beat_reg              <= 4'd0;
      end else if (read) begin
        beat_reg <= beat_reg + 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_valid && alloc_ready) begin
      len_reg[alloc_ptr_reg]     <= alloc_len;
      job_reg[alloc_ptr_reg]     <= alloc_job;
      user_reg[alloc_ptr_reg]    <= alloc_user;
      arrived_reg[alloc_ptr_reg] <= 5'd0;
    end
    if (wr_take) begin
      arrived_reg[wr_slot] <= wr_beat + 5'd1;
    end
  end

  // --------------------------------------------------------------------------
  // Read pipeline, sideband taken with the read
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      fetch_valid_reg <= 1'b0;
    end else begin
      fetch_valid_reg <= read;
    end
  end

  always @(posedge clk) begin
    fetch_last_reg <= read && (beat_reg == head_len);
    fetch_job_reg  <= job_reg[head_reg];
    fetch_user_reg <= user_reg[head_reg];
  end

  wire [ENTRY_W-1:0] fetch_entry = {fetch_user_reg, fetch_job_reg, fetch_last_reg, ram_rd_data};

  // --------------------------------------------------------------------------
  // Output queue
  // --------------------------------------------------------------------------
  wire queue_pop = out_valid && out_ready;

  always @(posedge clk) begin
    if (rst) begin
      queue_rd_reg    <= 2'd0;
      queue_wr_reg    <= 2'd0;
      queue_count_reg <= 3'd0;
      queue_job_reg   <= {QUEUE{1'b0}};
    end else begin
      if (fetch_valid_reg) begin
        queue_job_reg[queue_wr_reg] <= fetch_job_reg;
      end
      queue_wr_reg <= queue_wr_reg + {1'b0, fetch_valid_reg};
      queue_rd_reg <= queue_rd_reg + {1'b0, queue_pop};
      queue_count_reg <= queue_count_reg + {2'd0, fetch_valid_reg} - {2'd0, queue_pop};
    end
  end

  always @(posedge clk) begin
    if (fetch_valid_reg) begin
      queue_reg[queue_wr_reg] <= fetch_entry;
    end
  end

  wire [ENTRY_W-1:0] queue_head = queue_reg[queue_rd_reg];

  assign out_valid = (queue_count_reg != 3'd0);
  assign out_data  = queue_head[DW-1:0];
  assign out_err   = queue_head[DW];
  assign out_last  = queue_head[DW+1];
  assign out_job   = queue_head[DW+2];
  assign out_user  = queue_head[ENTRY_W-1:DW+3];

  // --------------------------------------------------------------------------
  // Job and idle status
  // --------------------------------------------------------------------------
  reg [1:0] slot_job_busy;
  reg [1:0] queue_job_busy;
  integer index;
  always @(*) begin
    slot_job_busy = 2'b00;
    for (index = 0; index < SLOTS; index = index + 1) begin
      if (busy_reg[index]) begin
        slot_job_busy[job_reg[index]] = 1'b1;
      end
    end
    queue_job_busy = 2'b00;
    for (index = 0; index < QUEUE; index = index + 1) begin
      if (((index[1:0] - queue_rd_reg) < queue_count_reg[1:0]) || (queue_count_reg == 3'd4)) begin
        queue_job_busy[queue_job_reg[index]] = 1'b1;
      end
    end
    if (fetch_valid_reg) begin
      queue_job_busy[fetch_job_reg] = 1'b1;
    end
  end

  assign job_busy = slot_job_busy | queue_job_busy;
  assign idle     = (busy_reg == {SLOTS{1'b0}});

endmodule
