// ============================================================================
// bxm_dma_pool.v : shared read IDs and reorder buffer for ingest and keys
// ============================================================================
module bxm_dma_pool #(
    parameter DW    = 512,
    parameter IDS   = 28,
    parameter SHARE = 14,
    parameter FLOOR = 6
) (
    input  wire          clk,
    input  wire          rst,
    input  wire [   1:0] discard_job,
    // Allocation, client 0 is ingest and client 1 the key stream
    input  wire [   1:0] pending,
    output reg  [   1:0] alloc_ready,
    output wire [   4:0] alloc_id,
    input  wire [   1:0] alloc_valid,
    input  wire [   4:0] alloc_granted_id,
    input  wire [   3:0] alloc_len,
    input  wire          alloc_job,
    input  wire          alloc_user,
    // Read data, one beat per cycle
    input  wire          wr_valid,
    input  wire [   4:0] wr_id,
    input  wire [DW-1:0] wr_data,
    input  wire          wr_err,
    // Ingest beats in request order
    output wire          ing_valid,
    input  wire          ing_ready,
    output wire [DW-1:0] ing_data,
    output wire          ing_err,
    output wire          ing_last,
    output wire          ing_job,
    output wire          ing_user,
    // Key beats in request order
    output wire          key_valid,
    input  wire          key_ready,
    output wire [DW-1:0] key_data,
    output wire          key_err,
    output wire          key_last,
    output wire          key_job,
    output wire          key_user,
    // Status
    output reg  [   1:0] job_busy,
    output reg           idle
);

  localparam integer CLIENTS = 2;
  localparam integer BEATS = 16;
  localparam integer DEPTH = IDS * BEATS;
  localparam integer AW = $clog2(DEPTH);
  localparam integer RAM_W = DW + 1;
  localparam integer ORDER = 32;
  localparam integer QUEUE = 4;
  localparam integer ENTRY_W = DW + 4;
  localparam integer COUNT_W = 6;
  localparam [COUNT_W-1:0] CAP_SHARED = SHARE;
  localparam [COUNT_W-1:0] CAP_ALONE = IDS - FLOOR;

  // ==========================================================================
  // ID state
  // ==========================================================================
  reg  [    IDS-1:0] busy_reg;
  reg  [    IDS-1:0] drained_reg;
  reg  [    IDS-1:0] client_reg;
  reg  [    IDS-1:0] job_reg;
  reg  [    IDS-1:0] user_reg;
  reg  [        3:0] len_reg                                          [    0:IDS-1];
  reg  [        4:0] arrived_reg                                      [    0:IDS-1];

  reg  [        4:0] free_id_reg;
  reg  [COUNT_W-1:0] count_reg                                        [0:CLIENTS-1];

  // Heads of the two orders
  wire [        1:0] head_done;
  wire [        4:0] head_id                                          [0:CLIENTS-1];

  // ==========================================================================
  // Allocation and shares
  // ==========================================================================
  // A client may hold SHARE IDs while the other has a burst waiting, and all
  // but FLOOR IDs while the other is quiet. The other client therefore always
  // finds FLOOR IDs and their buffer space, and gets its share back as soon
  // as the larger holder drains.
  wire [COUNT_W-1:0] cap_ingest = pending[1] ? CAP_SHARED : CAP_ALONE;
  wire [COUNT_W-1:0] cap_key = pending[0] ? CAP_SHARED : CAP_ALONE;

  assign alloc_id = free_id_reg;

  wire alloc_fire = alloc_valid != 2'b00;
  wire alloc_client = alloc_valid[1];

  // An ID returns when its beats have all arrived and drained. A head that is
  // read to its end or skipped with every beat in returns at once, and a
  // skipped head still short of beats returns with its last beat.
  wire [4:0] wr_beat = arrived_reg[wr_id];
  wire wr_take = wr_valid && busy_reg[wr_id];
  wire wr_final = wr_take && (wr_beat == {1'b0, len_reg[wr_id]});
  wire late_free = wr_final && drained_reg[wr_id];
  wire [1:0] head_free;
  wire [IDS-1:0] freeing = ({IDS{head_free[0]}} & ({{(IDS - 1) {1'b0}}, 1'b1} << head_id[0]))
      | ({IDS{head_free[1]}} & ({{(IDS - 1) {1'b0}}, 1'b1} << head_id[1]))
      | ({IDS{late_free}} & ({{(IDS - 1) {1'b0}}, 1'b1} << wr_id));
  wire late_key = client_reg[wr_id];
  wire [1:0] freed_ingest = {1'b0, head_free[0]} + {1'b0, late_free && !late_key};
  wire [1:0] freed_key = {1'b0, head_free[1]} + {1'b0, late_free && late_key};

  // The parent registers its grant, so the granted ID comes back with it.
  // No pool grant is made in the cycle after one, so free_id_reg never
  // names an ID whose grant is still in flight.
  wire [IDS-1:0] alloc_onehot = alloc_fire ? ({{(IDS - 1) {1'b0}}, 1'b1} << alloc_granted_id) : {IDS{1'b0}};

  // Lowest free ID for the next grant
  wire [IDS-1:0] free_next = ~((busy_reg & ~freeing) | alloc_onehot);
  reg [4:0] free_id_next;
  integer candidate;
  always @(*) begin
    free_id_next = 5'd0;
    for (candidate = IDS - 1; candidate >= 0; candidate = candidate - 1) begin
      if (free_next[candidate]) begin
        free_id_next = candidate[4:0];
      end
    end
  end

  wire [COUNT_W-1:0] count_ingest_next = count_reg[0] + {{(COUNT_W - 1) {1'b0}}, alloc_valid[0]}
      - {{(COUNT_W - 2) {1'b0}}, freed_ingest};
  wire [COUNT_W-1:0] count_key_next = count_reg[1] + {{(COUNT_W - 1) {1'b0}}, alloc_valid[1]}
      - {{(COUNT_W - 2) {1'b0}}, freed_key};
  wire free_any_next = (free_next != {IDS{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      busy_reg     <= {IDS{1'b0}};
      drained_reg  <= {IDS{1'b0}};
      free_id_reg  <= 5'd0;
      count_reg[0] <= {COUNT_W{1'b0}};
      count_reg[1] <= {COUNT_W{1'b0}};
      alloc_ready  <= 2'b00;
    end else begin
      busy_reg       <= (busy_reg & ~freeing) | alloc_onehot;
      free_id_reg    <= free_id_next;
      count_reg[0]   <= count_ingest_next;
      count_reg[1]   <= count_key_next;
      alloc_ready[0] <= free_any_next && (count_ingest_next < cap_ingest);
      alloc_ready[1] <= free_any_next && (count_key_next < cap_key);
      if (alloc_fire) begin
        drained_reg[alloc_granted_id] <= 1'b0;
      end
      if (head_done[0]) begin
        drained_reg[head_id[0]] <= 1'b1;
      end
      if (head_done[1]) begin
        drained_reg[head_id[1]] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Arrival
  // ==========================================================================
  always @(posedge clk) begin
    if (alloc_fire) begin
      client_reg[alloc_granted_id]  <= alloc_client;
      job_reg[alloc_granted_id]     <= alloc_job;
      user_reg[alloc_granted_id]    <= alloc_user;
      len_reg[alloc_granted_id]     <= alloc_len;
      arrived_reg[alloc_granted_id] <= 5'd0;
    end
    if (wr_take) begin
      arrived_reg[wr_id] <= wr_beat + 5'd1;
    end
  end

  // ==========================================================================
  // Order of each client, IDs in grant order
  // ==========================================================================
  reg  [4:0] order_reg      [0:CLIENTS*ORDER-1];
  reg  [4:0] order_wr_reg   [      0:CLIENTS-1];
  reg  [4:0] order_rd_reg   [      0:CLIENTS-1];
  reg  [5:0] order_count_reg[      0:CLIENTS-1];
  reg  [3:0] beat_reg       [      0:CLIENTS-1];

  wire [1:0] head_valid;
  wire [1:0] head_skip;
  wire [1:0] can_read;
  wire [1:0] read;
  wire [1:0] read_last;
  wire [2:0] queue_room     [      0:CLIENTS-1];
  reg        turn_reg;

  genvar client;
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_head
      localparam [0:0] SIDE = client;
      wire [4:0] arrived = arrived_reg[head_id[client]];
      wire [3:0] len = len_reg[head_id[client]];

      assign head_valid[client] = (order_count_reg[client] != 6'd0);
      assign head_id[client] = order_reg[{SIDE, order_rd_reg[client]}];
      assign head_skip[client] = head_valid[client] && discard_job[job_reg[head_id[client]]];
      assign can_read[client] = head_valid[client] && !head_skip[client] && ({1'b0, beat_reg[client]} < arrived)
          && (queue_room[client] != 3'd0);
      assign read_last[client] = read[client] && (beat_reg[client] == len);
      assign head_done[client] = read_last[client] || head_skip[client];
      assign head_free[client] = read_last[client]
          || (head_skip[client] && ((arrived == {1'b0, len} + 5'd1) || (wr_final && (wr_id == head_id[client]))));
    end
  endgenerate

  // One RAM read per cycle, alternating when both heads have a beat
  assign read[0] = can_read[0] && (!can_read[1] || !turn_reg);
  assign read[1] = can_read[1] && !read[0];

  integer index;
  always @(posedge clk) begin
    if (rst) begin
      turn_reg <= 1'b0;
      for (index = 0; index < CLIENTS; index = index + 1) begin
        order_wr_reg[index]    <= 5'd0;
        order_rd_reg[index]    <= 5'd0;
        order_count_reg[index] <= 6'd0;
        beat_reg[index]        <= 4'd0;
      end
    end else begin
      if (read != 2'b00) begin
        turn_reg <= read[0];
      end
      for (index = 0; index < CLIENTS; index = index + 1) begin
        if (alloc_valid[index]) begin
          order_wr_reg[index] <= order_wr_reg[index] + 5'd1;
        end
        if (head_done[index]) begin
          order_rd_reg[index] <= order_rd_reg[index] + 5'd1;
          beat_reg[index]     <= 4'd0;
        end else if (read[index]) begin
          beat_reg[index] <= beat_reg[index] + 4'd1;
        end
        order_count_reg[index] <= order_count_reg[index] + {5'd0, alloc_valid[index]} - {5'd0, head_done[index]};
      end
    end
  end

  integer order_index;
  always @(posedge clk) begin
    for (order_index = 0; order_index < CLIENTS; order_index = order_index + 1) begin
      if (alloc_valid[order_index]) begin
        order_reg[{order_index[0], order_wr_reg[order_index]}] <= alloc_granted_id;
      end
    end
  end

  // ==========================================================================
  // Beat storage, one write and one read port
  // ==========================================================================
  // A beat is read at the earliest one cycle after its write, so the
  // register-file macros never see a read of the address being written.
  wire [      4:0] read_id = read[1] ? head_id[1] : head_id[0];
  wire [      3:0] read_beat = read[1] ? beat_reg[1] : beat_reg[0];
  wire [   AW-1:0] ram_wr_addr = {wr_id, wr_beat[3:0]};
  wire [   AW-1:0] ram_rd_addr = {read_id, read_beat};
  wire [RAM_W-1:0] ram_rd_data;

  bxm_ram_tp #(
      .WIDTH(RAM_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_take),
      .wr_addr(ram_wr_addr),
      .wr_data({wr_err, wr_data}),
      .rd_en  (read != 2'b00),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // Sideband taken with the read
  reg fetch_valid_reg;
  reg fetch_client_reg;
  reg fetch_last_reg;
  reg fetch_job_reg;
  reg fetch_user_reg;

  always @(posedge clk) begin
    if (rst) begin
      fetch_valid_reg <= 1'b0;
    end else begin
      fetch_valid_reg <= (read != 2'b00);
    end
  end

  always @(posedge clk) begin
    fetch_client_reg <= read[1];
    fetch_last_reg   <= read_last != 2'b00;
    fetch_job_reg    <= job_reg[read_id];
    fetch_user_reg   <= user_reg[read_id];
  end

  wire [ENTRY_W-1:0] fetch_entry = {fetch_user_reg, fetch_job_reg, fetch_last_reg, ram_rd_data};

  // ==========================================================================
  // Output queues, one per client
  // ==========================================================================
  reg [QUEUE-1:0] queue_job_reg[0:CLIENTS-1];
  reg [1:0] queue_rd_reg[0:CLIENTS-1];
  reg [1:0] queue_wr_reg[0:CLIENTS-1];
  reg [2:0] queue_count_reg[0:CLIENTS-1];
  wire [1:0] queue_push;
  wire [1:0] queue_pop;
  wire [ENTRY_W-1:0] queue_head[0:CLIENTS-1];

  assign queue_push[0] = fetch_valid_reg && !fetch_client_reg;
  assign queue_push[1] = fetch_valid_reg && fetch_client_reg;

  // A beat leaves the queue for the output register when that is empty or
  // taken in this cycle
  reg [1:0] out_valid_reg;
  reg [ENTRY_W-1:0] out_entry_reg[0:CLIENTS-1];
  wire [1:0] out_taken = out_valid_reg & {key_ready, ing_ready};
  wire [1:0] queue_have = {queue_count_reg[1] != 3'd0, queue_count_reg[0] != 3'd0};

  assign queue_pop = queue_have & (~out_valid_reg | out_taken);

  // Each client's queue is its own array, written by its own push
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_queue
      reg [ENTRY_W-1:0] entry_reg[0:QUEUE-1];

      always @(posedge clk) begin
        if (queue_push[client]) begin
          entry_reg[queue_wr_reg[client]] <= fetch_entry;
        end
      end

      assign queue_room[client] = QUEUE[2:0] - queue_count_reg[client] - {2'd0, queue_push[client]};
      assign queue_head[client] = entry_reg[queue_rd_reg[client]];
    end
  endgenerate

  integer queue_index;
  always @(posedge clk) begin
    if (rst) begin
      for (queue_index = 0; queue_index < CLIENTS; queue_index = queue_index + 1) begin
        queue_rd_reg[queue_index]    <= 2'd0;
        queue_wr_reg[queue_index]    <= 2'd0;
        queue_count_reg[queue_index] <= 3'd0;
        queue_job_reg[queue_index]   <= {QUEUE{1'b0}};
      end
    end else begin
      for (queue_index = 0; queue_index < CLIENTS; queue_index = queue_index + 1) begin
        if (queue_push[queue_index]) begin
          queue_job_reg[queue_index][queue_wr_reg[queue_index]] <= fetch_job_reg;
        end
        queue_wr_reg[queue_index] <= queue_wr_reg[queue_index] + {1'b0, queue_push[queue_index]};
        queue_rd_reg[queue_index] <= queue_rd_reg[queue_index] + {1'b0, queue_pop[queue_index]};
        queue_count_reg[queue_index] <= queue_count_reg[queue_index] + {2'd0, queue_push[queue_index]} - {2'd0, queue_pop[queue_index]};
      end
    end
  end

  // Output registers
  integer out_index;
  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 2'b00;
    end else begin
      out_valid_reg <= queue_pop | (out_valid_reg & ~out_taken);
    end
  end

  always @(posedge clk) begin
    for (out_index = 0; out_index < CLIENTS; out_index = out_index + 1) begin
      if (queue_pop[out_index]) begin
        out_entry_reg[out_index] <= queue_head[out_index];
      end
    end
  end

  assign ing_valid = out_valid_reg[0];
  assign ing_data  = out_entry_reg[0][DW-1:0];
  assign ing_err   = out_entry_reg[0][DW];
  assign ing_last  = out_entry_reg[0][DW+1];
  assign ing_job   = out_entry_reg[0][DW+2];
  assign ing_user  = out_entry_reg[0][DW+3];

  assign key_valid = out_valid_reg[1];
  assign key_data  = out_entry_reg[1][DW-1:0];
  assign key_err   = out_entry_reg[1][DW];
  assign key_last  = out_entry_reg[1][DW+1];
  assign key_job   = out_entry_reg[1][DW+2];
  assign key_user  = out_entry_reg[1][DW+3];

  // ==========================================================================
  // Job and idle status
  // ==========================================================================
  reg [1:0] id_job_busy;
  reg [1:0] queue_job_busy;
  integer busy_id;
  integer queue;
  integer slot;
  always @(*) begin
    id_job_busy = 2'b00;
    for (busy_id = 0; busy_id < IDS; busy_id = busy_id + 1) begin
      if (busy_reg[busy_id]) begin
        id_job_busy[job_reg[busy_id]] = 1'b1;
      end
    end
    queue_job_busy = 2'b00;
    for (queue = 0; queue < CLIENTS; queue = queue + 1) begin
      for (slot = 0; slot < QUEUE; slot = slot + 1) begin
        if (((slot[1:0] - queue_rd_reg[queue]) < queue_count_reg[queue][1:0]) || (queue_count_reg[queue] == 3'd4)) begin
          queue_job_busy[queue_job_reg[queue][slot]] = 1'b1;
        end
      end
    end
    if (fetch_valid_reg) begin
      queue_job_busy[fetch_job_reg] = 1'b1;
    end
    for (queue = 0; queue < CLIENTS; queue = queue + 1) begin
      if (out_valid_reg[queue]) begin
        queue_job_busy[out_entry_reg[queue][DW+2]] = 1'b1;
      end
    end
  end

  // Status out of registers, with the IDs taken this cycle added to the jobs
  wire [1:0] busy_new = {alloc_fire && alloc_job, alloc_fire && !alloc_job};

  always @(posedge clk) begin
    if (rst) begin
      job_busy <= 2'b00;
      idle     <= 1'b1;
    end else begin
      job_busy <= id_job_busy | queue_job_busy | busy_new;
      idle     <= (((busy_reg & ~freeing) | alloc_onehot) == {IDS{1'b0}});
    end
  end

endmodule
