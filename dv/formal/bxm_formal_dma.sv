// ============================================================================
// bxm_formal_dma.sv : shared read IDs of bxm_dma with free responses
// ============================================================================
module bxm_formal_dma #(
    parameter IDS   = 4,
    parameter SHARE = 2,
    parameter FLOOR = 1,
    parameter DW    = 8
) (
    input wire          clk,
    input wire          rst_in,
    input wire [   1:0] discard_job,
    input wire [   1:0] pending,
    input wire [   1:0] grant,
    input wire [   3:0] grant_len,
    input wire          grant_job,
    input wire          grant_user,
    input wire          wr_valid,
    input wire [   4:0] wr_id,
    input wire [DW-1:0] wr_data,
    input wire          wr_err,
    input wire          ing_ready,
    input wire          key_ready
);

  localparam integer IX = $clog2(IDS);

  // ==========================================================================
  // Reset, first cycle and then free
  // ==========================================================================
  reg  init_reg = 1'b1;
  wire rst = init_reg || rst_in;

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  // ==========================================================================
  // Pool, with its beat storage cut, so the proof covers where each beat is
  // written and read rather than the RAM
  // ==========================================================================
  wire [   1:0] alloc_ready;
  wire [   4:0] alloc_id;

  // Grant registers, as bxm_dma holds them toward the pool
  reg  [   1:0] alloc_valid;
  reg  [   4:0] alloc_granted_id;
  reg  [   3:0] alloc_len;
  reg           alloc_job;
  reg           alloc_user;

  always @(posedge clk) begin
    if (rst) begin
      alloc_valid <= 2'b00;
    end else begin
      alloc_valid <= grant;
    end
  end

  always @(posedge clk) begin
    if (grant != 2'b00) begin
      alloc_granted_id <= alloc_id;
      alloc_len        <= grant_len;
      alloc_job        <= grant_job;
      alloc_user       <= grant_user;
    end
  end
  wire          ing_valid;
  wire [DW-1:0] ing_data;
  wire          ing_err;
  wire          ing_last;
  wire          ing_job;
  wire          ing_user;
  wire          key_valid;
  wire [DW-1:0] key_data;
  wire          key_err;
  wire          key_last;
  wire          key_job;
  wire          key_user;
  wire [   1:0] job_busy;
  wire          idle;

  bxm_dma_pool #(
      .DW   (DW),
      .IDS  (IDS),
      .SHARE(SHARE),
      .FLOOR(FLOOR)
  ) u_pool (
      .clk             (clk),
      .rst             (rst),
      .discard_job     (discard_job),
      .pending         (pending),
      .alloc_ready     (alloc_ready),
      .alloc_id        (alloc_id),
      .alloc_valid     (alloc_valid),
      .alloc_granted_id(alloc_granted_id),
      .alloc_len       (alloc_len),
      .alloc_job       (alloc_job),
      .alloc_user      (alloc_user),
      .wr_valid        (wr_valid),
      .wr_id           (wr_id),
      .wr_data         (wr_data),
      .wr_err          (wr_err),
      .ing_valid       (ing_valid),
      .ing_ready       (ing_ready),
      .ing_data        (ing_data),
      .ing_err         (ing_err),
      .ing_last        (ing_last),
      .ing_job         (ing_job),
      .ing_user        (ing_user),
      .key_valid       (key_valid),
      .key_ready       (key_ready),
      .key_data        (key_data),
      .key_err         (key_err),
      .key_last        (key_last),
      .key_job         (key_job),
      .key_user        (key_user),
      .job_busy        (job_busy),
      .idle            (idle)
  );

  wire    [    1:0] pool_read = u_pool.read;
  wire    [    4:0] pool_read_id = u_pool.read_id;
  wire    [    3:0] pool_read_beat = u_pool.read_beat;
  wire    [    1:0] pool_head_done = u_pool.head_done;
  wire    [ IX+3:0] pool_wr_addr = u_pool.ram_wr_addr;

  // ==========================================================================
  // Bursts by ID: open on the bus, then held until read out or skipped
  // ==========================================================================
  wire              alloc_fire = (alloc_valid != 2'b00);
  wire              alloc_client = alloc_valid[1];
  wire    [ IX-1:0] alloc_index = alloc_granted_id[IX-1:0];
  wire    [ IX-1:0] wr_index = wr_id[IX-1:0];

  reg     [IDS-1:0] open_reg;
  reg     [IDS-1:0] held_reg;
  reg     [IDS-1:0] used_reg;
  reg     [IDS-1:0] client_reg;
  reg     [IDS-1:0] job_reg;
  reg     [    3:0] len_reg                                                 [0:IDS-1];
  reg     [    4:0] arrived_reg                                             [0:IDS-1];

  wire    [    4:0] wr_arrived = arrived_reg[wr_index];
  wire    [    3:0] wr_len = len_reg[wr_index];

  // ==========================================================================
  // Order of each client, IDs in allocation order
  // ==========================================================================
  reg     [ IX-1:0] order_reg                                               [    0:1] [0:IDS-1];
  reg     [    2:0] count_reg                                               [    0:1];
  reg     [    3:0] beat_reg                                                [    0:1];

  wire    [ IX-1:0] head_ing = order_reg[0][0];
  wire    [ IX-1:0] head_key = order_reg[1][0];
  wire    [ IX-1:0] read_head = pool_read[1] ? head_key : head_ing;
  wire    [    3:0] read_expect = pool_read[1] ? beat_reg[1] : beat_reg[0];
  wire    [    2:0] read_count = pool_read[1] ? count_reg[1] : count_reg[0];
  wire    [    4:0] head_arrived = arrived_reg[read_head];
  wire    [    3:0] head_len = len_reg[read_head];

  reg     [    2:0] held_count;
  integer           h;

  always @(*) begin
    held_count = 3'd0;
    for (h = 0; h < IDS; h = h + 1) begin
      held_count = held_count + {2'd0, held_reg[h]};
    end
  end

  wire [2:0] count_ing = count_reg[0];
  wire [2:0] count_key = count_reg[1];
  wire [3:0] beat_ing = beat_reg[0];

  // A head leaves its order when its last beat is read or when it is skipped
  wire [1:0] leave;
  assign leave[0] = (pool_read[0] && (pool_read_beat == len_reg[head_ing])) ||
                    (pool_head_done[0] && !pool_read[0]);
  assign leave[1] = (pool_read[1] && (pool_read_beat == len_reg[head_key])) ||
                    (pool_head_done[1] && !pool_read[1]);

  integer i;
  integer c;

  always @(posedge clk) begin
    if (rst) begin
      open_reg     <= {IDS{1'b0}};
      held_reg     <= {IDS{1'b0}};
      used_reg     <= {IDS{1'b0}};
      count_reg[0] <= 3'd0;
      count_reg[1] <= 3'd0;
      beat_reg[0]  <= 4'd0;
      beat_reg[1]  <= 4'd0;
    end else begin
      if (wr_valid) begin
        arrived_reg[wr_index] <= wr_arrived + 5'd1;
        if (wr_arrived == {1'b0, wr_len}) begin
          open_reg[wr_index] <= 1'b0;
        end
      end

      for (c = 0; c < 2; c = c + 1) begin
        if (leave[c]) begin
          held_reg[order_reg[c][0]] <= 1'b0;
          for (i = 0; i < IDS - 1; i = i + 1) begin
            order_reg[c][i] <= order_reg[c][i+1];
          end
          beat_reg[c] <= 4'd0;
        end else if (pool_read[c]) begin
          beat_reg[c] <= beat_reg[c] + 4'd1;
        end
      end

      if (alloc_fire) begin
        open_reg[alloc_index] <= 1'b1;
        used_reg[alloc_index] <= 1'b1;
        held_reg[alloc_index] <= 1'b1;
        client_reg[alloc_index] <= alloc_client;
        job_reg[alloc_index] <= alloc_job;
        len_reg[alloc_index] <= alloc_len;
        arrived_reg[alloc_index] <= 5'd0;
        order_reg[alloc_client][count_reg[alloc_client]-{2'd0, leave[alloc_client]}] <= alloc_index;
      end
      count_reg[0] <= count_reg[0] + {2'd0, alloc_valid[0]} - {2'd0, leave[0]};
      count_reg[1] <= count_reg[1] + {2'd0, alloc_valid[1]} - {2'd0, leave[1]};
    end
  end

  // ==========================================================================
  // Address side and bus, as bxm_dma and AXI4 drive them
  // ==========================================================================
  // One grant at a time, to a client with room and never in the cycle after
  // another, and read data only for an open burst, in order within its ID.
  always @(*) begin
    if (!rst) begin
      assume (grant != 2'b11);
      assume ((grant & ~alloc_ready) == 2'b00);
      assume ((grant == 2'b00) || (alloc_valid == 2'b00));
      assume (!wr_valid || ((wr_id < IDS) && open_reg[wr_index]));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // An ID is granted only when no burst on it is open or unread
  a_id_free :
  assert property (@(posedge clk) rst || !alloc_fire ||
      ((alloc_granted_id < IDS) && !open_reg[alloc_index] && !held_reg[alloc_index]));

  // Each beat is stored at its ID and beat number
  a_beat_stored :
  assert property (@(posedge clk) rst || !wr_valid || (pool_wr_addr == {wr_index, wr_arrived[3:0]}));

  // Each read takes the next beat of the oldest burst of the client that
  // requested it, once that beat has arrived
  a_read_owner :
  assert property (@(posedge clk) rst || (pool_read == 2'b00) ||
      ((read_count != 3'd0) && (pool_read_id == read_head) && (pool_read_beat == read_expect) &&
       ({1'b0, pool_read_beat} < head_arrived) && (pool_read_beat <= head_len)));

  a_one_read :
  assert property (@(posedge clk) rst || (pool_read != 2'b11));

  // A burst is skipped only for a discarded job
  a_skip_discarded :
  assert property (@(posedge clk) rst ||
      !(pool_head_done[0] && !pool_read[0]) || ((count_ing != 3'd0) && discard_job[job_reg[head_ing]]));

  a_skip_discarded_key :
  assert property (@(posedge clk) rst ||
      !(pool_head_done[1] && !pool_read[1]) || ((count_key != 3'd0) && discard_job[job_reg[head_key]]));

  // ==========================================================================
  // Pool state against the model, which makes the proof inductive
  // ==========================================================================
  wire    [IDS-1:0] pool_busy = u_pool.busy_reg[IDS-1:0];
  wire    [IDS-1:0] pool_drained = u_pool.drained_reg[IDS-1:0];
  wire    [IDS-1:0] pool_client = u_pool.client_reg[IDS-1:0];
  wire    [IDS-1:0] pool_job = u_pool.job_reg[IDS-1:0];
  wire    [    5:0] pool_count_ing = u_pool.count_reg[0];
  wire    [    5:0] pool_count_key = u_pool.count_reg[1];
  wire    [    5:0] order_count_ing = u_pool.order_count_reg[0];
  wire    [    5:0] order_count_key = u_pool.order_count_reg[1];
  wire    [    4:0] order_rd_ing = u_pool.order_rd_reg[0];
  wire    [    4:0] order_rd_key = u_pool.order_rd_reg[1];
  wire    [    4:0] order_wr_ing = u_pool.order_wr_reg[0];
  wire    [    4:0] order_wr_key = u_pool.order_wr_reg[1];
  wire    [    3:0] pool_beat_ing = u_pool.beat_reg[0];
  wire    [    3:0] pool_beat_key = u_pool.beat_reg[1];
  wire    [    4:0] pool_free_id = u_pool.free_id_reg;
  wire              pool_full = (pool_busy == {IDS{1'b1}});
  wire    [    3:0] beat_key = beat_reg[1];

  reg     [    2:0] busy_ing;
  reg     [    2:0] busy_key;
  reg     [    4:0] lowest_free;
  reg               id_match;
  integer           k;

  always @(*) begin
    busy_ing    = 3'd0;
    busy_key    = 3'd0;
    lowest_free = 5'd0;
    for (k = IDS - 1; k >= 0; k = k - 1) begin
      if (!pool_busy[k]) begin
        lowest_free = k[4:0];
      end
    end
    for (k = 0; k < IDS; k = k + 1) begin
      if (pool_busy[k] && !pool_client[k]) begin
        busy_ing = busy_ing + 3'd1;
      end
      if (pool_busy[k] && pool_client[k]) begin
        busy_key = busy_key + 3'd1;
      end
    end
  end

  generate
    genvar id;
    for (id = 0; id < IDS; id = id + 1) begin : g_id
      wire [4:0] pool_arrived = u_pool.arrived_reg[id];
      wire [3:0] pool_len = u_pool.len_reg[id];
      wire [4:0] model_arrived = arrived_reg[id];
      wire [3:0] model_len = len_reg[id];

      a_state_id :
      assert property (@(posedge clk) rst ||
          ((pool_busy[id] == (open_reg[id] || held_reg[id])) &&
           (!pool_busy[id] || ((pool_arrived == model_arrived) && (pool_len == model_len) &&
                               (pool_client[id] == client_reg[id]) && (pool_job[id] == job_reg[id]) &&
                               (pool_drained[id] == !held_reg[id]) &&
                               (open_reg[id] == (model_arrived <= {1'b0, model_len})) &&
                               (model_arrived <= {1'b0, model_len} + 5'd1)))));
    end

    genvar slot;
    for (slot = 0; slot < IDS; slot = slot + 1) begin : g_order
      wire [4:0] pool_ing = u_pool.order_reg[(order_rd_ing+slot)&31];
      wire [4:0] pool_key = u_pool.order_reg[32+((order_rd_key+slot)&31)];
      wire [IX-1:0] model_ing = order_reg[0][slot];
      wire [IX-1:0] model_key = order_reg[1][slot];

      a_state_order :
      assert property (@(posedge clk) rst ||
          (((slot >= count_ing) || ((pool_ing == model_ing) && held_reg[model_ing] && !client_reg[model_ing])) &&
           ((slot >= count_key) || ((pool_key == model_key) && held_reg[model_key] && client_reg[model_key]))));
    end
  endgenerate

  reg order_unique;
  integer a;
  integer b;

  always @(*) begin
    order_unique = 1'b1;
    for (a = 0; a < IDS; a = a + 1) begin
      for (b = a + 1; b < IDS; b = b + 1) begin
        if ((b < count_ing) && (order_reg[0][a] == order_reg[0][b])) begin
          order_unique = 1'b0;
        end
        if ((b < count_key) && (order_reg[1][a] == order_reg[1][b])) begin
          order_unique = 1'b0;
        end
      end
    end
  end

  a_state_counts :
  assert property (@(posedge clk) rst ||
      ((pool_count_ing == {3'd0, busy_ing}) && (pool_count_key == {3'd0, busy_key}) &&
       (order_count_ing == {3'd0, count_ing}) && (order_count_key == {3'd0, count_key}) &&
       (order_wr_ing == order_rd_ing + count_ing) && (order_wr_key == order_rd_key + count_key) &&
       (count_ing <= IDS) && (count_key <= IDS) && order_unique &&
       ({1'b0, count_ing} + {1'b0, count_key} == {1'b0, held_count}) &&
       (pool_beat_ing == beat_ing) && (pool_beat_key == beat_key) &&
       (pool_full || (pool_free_id == lowest_free)) && (!pool_full || (alloc_ready == 2'b00))));

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_ids_full :
  cover property (@(posedge clk) !rst && (held_reg == {IDS{1'b1}}));

  c_reuse :
  cover property (@(posedge clk) !rst && alloc_fire && used_reg[alloc_index] && (client_reg[alloc_index] != alloc_client));

  c_both_read :
  cover property (@(posedge clk) !rst && pool_read[1] && (beat_ing != 4'd0) && (count_ing != 3'd0));

  c_skip :
  cover property (@(posedge clk) !rst && pool_head_done[1] && !pool_read[1] && open_reg[head_key]);

  wire unused_pool = ^{ing_valid, ing_data, ing_err, ing_last, ing_job, ing_user, key_valid, key_data,
                       key_err, key_last, key_job, key_user, job_busy, idle, client_reg};

endmodule
