// ============================================================================
// bxm_ntt_sva.sv : handshake and batch-order checks for bxm_ntt
// ============================================================================
module bxm_ntt_sva #(
    parameter integer SW = 4,
    parameter integer LOGN_MAX = 14
) (
    input logic       clk,
    input logic       rst,
    input logic       uop_valid,
    input logic       uop_ready,
    input logic [1:0] uop_logn,
    input logic       uop_done,
    input logic       kill_valid,
    input logic       req_valid,
    input logic       req_ready,
    input logic       req_write,
    input logic       req_mode,
    input logic [8:0] req_lp,
    input logic [9:0] req_row,
    input logic       c_req_valid,
    input logic       c_req_ready,
    input logic [14:0] c_req_addr,
    input logic       ntt_active,
    input logic       ntt_fire,
    input logic [1:0] ctx_valid_reg,
    input logic [1:0] ctx_job_reg,
    input logic       in_empty_reg,
    input logic       kill_hit,
    input logic       head_reg,
    input logic       retire,
    input logic       port_ctx_reg,
    input logic       flush_reg,
    input logic [SW-1:0] load_seq_reg,
    input logic [SW-1:0] load_done_reg,
    input logic [SW-1:0] compute_seq_reg,
    input logic [SW-1:0] compute_done_reg,
    input logic [SW-1:0] store_done_reg,
    input logic       clear_reg,
    input logic       compute_start,
    input logic       start_buffer,
    input logic       load_valid,
    input logic       load_buffer,
    input logic [4:0] load_row,
    input logic       store_valid,
    input logic       store_buffer,
    input logic       store_copy,
    input logic [4:0] store_row,
    input logic       read_valid,
    input logic       read_two,
    input logic       read_buffer,
    input logic       read_copy,
    input logic [4:0] read_row_a,
    input logic [4:0] read_row_b,
    input logic       write_valid,
    input logic       write_two,
    input logic       write_buffer,
    input logic       write_copy,
    input logic [4:0] write_row_a,
    input logic [4:0] write_row_b,
    input logic       pass_pick,
    input logic       pick_ctx,
    input logic [1:0] older_pass,
    input logic       older_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Request held until granted
  a_req_stable: assert property (req_valid && !req_ready |=>
      req_valid && $stable(req_write) && $stable(req_mode) && $stable(req_lp) && $stable(req_row));
  a_c_req_stable: assert property (c_req_valid && !c_req_ready |=> c_req_valid && $stable(c_req_addr));

  // Batches move through load, compute and store in order, two buffers deep
  a_load_ahead: assert property (SW'(load_seq_reg - store_done_reg) <= SW'(2));
  a_compute_after_load: assert property (SW'(load_done_reg - compute_seq_reg) <= SW'(2));
  a_compute_order: assert property (SW'(compute_seq_reg - compute_done_reg) <= SW'(1));
  a_store_after_compute: assert property (SW'(compute_done_reg - store_done_reg) <= SW'(2));

  // The buffer and batch counters are sized for N up to 2^LOGN_MAX
  a_logn_supported: assert property (uop_valid && uop_ready |-> 32'(uop_logn) + 12 <= LOGN_MAX);

  // Bookkeeping
  a_fire_active: assert property (ntt_fire |-> ntt_active);
  a_active_held: assert property (ntt_active == ((ctx_valid_reg != 2'b00) || flush_reg));
  a_retire_oldest: assert property (retire |-> ctx_valid_reg[head_reg] && (port_ctx_reg == head_reg));
  a_done_after_retire: assert property (retire && !kill_hit && !flush_reg |=> uop_done);
  a_no_done_killed: assert property (kill_hit || flush_reg |=> !uop_done);
  a_one_job_held: assert property (ctx_valid_reg == 2'b11 |-> ctx_job_reg[0] == ctx_job_reg[1]);

  // --------------------------------------------------------------------------
  // Buffer rows against the early batch start and store start
  // --------------------------------------------------------------------------
  // A batch starts on the last load grant and its store on the last operand
  // read, so both rely on fixed latencies. A store read sets a flag per row
  // and copy, which the next load of that row clears, and the loads of each
  // row are counted against the batch starts on its buffer.
  logic [31:0] stored_reg [0:3];
  int unsigned loads_reg  [0:1][0:31];
  int unsigned starts_reg [0:1];

  always @(posedge clk) begin
    if (rst || clear_reg) begin
      for (int copy = 0; copy < 4; copy++) stored_reg[copy] <= '0;
      for (int buffer = 0; buffer < 2; buffer++) begin
        starts_reg[buffer] <= 0;
        for (int row = 0; row < 32; row++) loads_reg[buffer][row] <= 0;
      end
    end else begin
      if (store_valid) stored_reg[{store_buffer, store_copy}][store_row] <= 1'b1;
      if (load_valid) begin
        stored_reg[{load_buffer, 1'b0}][load_row] <= 1'b0;
        stored_reg[{load_buffer, 1'b1}][load_row] <= 1'b0;
        loads_reg[load_buffer][load_row] <= loads_reg[load_buffer][load_row] + 1;
      end
      if (compute_start) starts_reg[start_buffer] <= starts_reg[start_buffer] + 1;
    end
  end

  // No butterfly write of a row already stored
  a_store_final: assert property (write_valid |->
      !stored_reg[{write_buffer, write_copy}][write_row_a] &&
      !(write_two && stored_reg[{write_buffer, write_copy}][write_row_b]));

  // No operand read of a row whose load has not landed
  a_read_loaded: assert property (read_valid && !read_copy |->
      (loads_reg[read_buffer][read_row_a] >= starts_reg[read_buffer]) &&
      (!read_two || (loads_reg[read_buffer][read_row_b] >= starts_reg[read_buffer])));

  c_kill_while_active: cover property (kill_valid && ntt_active);
  c_first_ahead: cover property (pass_pick && (pick_ctx != head_reg) && (older_pass == 2'd0) &&
                                 !older_ready);
  c_two_held: cover property (ctx_valid_reg == 2'b11);
  c_third_waits: cover property (!in_empty_reg && ctx_valid_reg == 2'b11);

endmodule

bind bxm_ntt bxm_ntt_sva #(
    .SW      (SW),
    .LOGN_MAX(LOGN_MAX)
) u_bxm_ntt_sva (
    .clk             (clk),
    .rst             (rst),
    .uop_valid       (uop_valid),
    .uop_ready       (uop_ready),
    .uop_logn        (uop[`BXM_UOP_LOGN]),
    .uop_done        (uop_done),
    .kill_valid      (kill_valid),
    .req_valid       (req_valid),
    .req_ready       (req_ready),
    .req_write       (req_write),
    .req_mode        (req_mode),
    .req_lp          (req_lp),
    .req_row         (req_row),
    .c_req_valid     (c_req_valid),
    .c_req_ready     (c_req_ready),
    .c_req_addr      (c_req_addr),
    .ntt_active      (ntt_active),
    .ntt_fire        (ntt_fire),
    .ctx_valid_reg   (ctx_valid_reg),
    .ctx_job_reg     (ctx_job_reg),
    .in_empty_reg    (in_empty_reg),
    .kill_hit        (kill_hit),
    .head_reg        (head_reg),
    .retire          (retire),
    .port_ctx_reg    (port_ctx),
    .flush_reg       (flush_reg),
    .load_seq_reg    (load_seq),
    .load_done_reg   (load_done),
    .compute_seq_reg (compute_seq),
    .compute_done_reg(compute_done),
    .store_done_reg  (store_done),
    .clear_reg       (clear_reg),
    .compute_start   (u_compute.compute_start),
    .start_buffer    (compute_seq[0]),
    .load_valid      (load_enable),
    .load_buffer     (load_buffer),
    .load_row        (load_row),
    .store_valid     (store_enable),
    .store_buffer    (store_buffer),
    .store_copy      (store_copy),
    .store_row       (store_row),
    .read_valid      (read_enable),
    .read_two        (read_two),
    .read_buffer     (read_buffer),
    .read_copy       (read_copy),
    .read_row_a      (read_row_a),
    .read_row_b      (read_row_b),
    .write_valid     (write_valid),
    .write_two       (write_two),
    .write_buffer    (write_buffer),
    .write_copy      (write_copy),
    .write_row_a     (write_row_a),
    .write_row_b     (write_row_b),
    .pass_pick       (pass_pick),
    .pick_ctx        (pick_ctx),
    .older_pass      (older_pass),
    .older_ready     (ctx_first_ready[head_reg])
);

bind bxm_ntt bxm_uop_port_sva #(
    .UOP_W   (`BXM_UOP_W),
    .OPEN_MAX(3)
) u_bxm_uop_port_sva (
    .clk       (clk),
    .rst       (rst),
    .uop_valid (uop_valid),
    .uop_ready (uop_ready),
    .uop       (uop),
    .uop_job   (uop[`BXM_UOP_JOB]),
    .uop_done  (uop_done),
    .kill_valid(kill_valid),
    .kill_job  (kill_job),
    .kill_ack  (kill_ack)
);

// ----------------------------------------------------------------------------
// Batch buffer: one read and one write per bank, never of the same row
// ----------------------------------------------------------------------------
module bxm_ntt_buffer_sva (
    input logic       clk,
    input logic       load_valid,
    input logic       load_buffer,
    input logic [4:0] load_row,
    input logic [1:0] load_logc,
    input logic       store_valid,
    input logic       store_buffer,
    input logic       store_copy,
    input logic [4:0] store_row,
    input logic       read_valid,
    input logic       read_two,
    input logic       read_buffer,
    input logic       read_copy,
    input logic [1:0] read_logc,
    input logic [4:0] read_row_a,
    input logic [4:0] read_row_b,
    input logic       write_valid,
    input logic       write_two,
    input logic       write_buffer,
    input logic       write_copy,
    input logic [1:0] write_logc,
    input logic [4:0] write_row_a,
    input logic [4:0] write_row_b
);

  // Bank of a row, written out again so that each row is checked on its own
  function automatic logic bank_of;
    input logic [4:0] row;
    input logic [1:0] logc;
    bank_of = row[0] ^ ((logc == 2'd2) ? row[2] : (logc == 2'd1) ? row[1] : 1'b0);
  endfunction

  // Rows of a beat in both banks
  a_read_banks: assert property (@(posedge clk)
    read_valid && read_two |-> bank_of(read_row_a, read_logc) != bank_of(read_row_b, read_logc));
  a_write_banks: assert property (@(posedge clk)
    write_valid && write_two |-> bank_of(write_row_a, write_logc) != bank_of(write_row_b, write_logc));

  // The port and the butterflies work on different buffers
  a_one_writer: assert property (@(posedge clk)
    !(load_valid && write_valid && (load_buffer == write_buffer)));
  a_one_reader: assert property (@(posedge clk)
    !(store_valid && read_valid && (store_buffer == read_buffer)));

  // No row is read in the cycle it is written
  logic [6:0] read_a;
  logic [6:0] read_b;
  logic [6:0] write_a;
  logic [6:0] write_b;

  assign read_a  = {read_buffer, read_copy, read_row_a};
  assign read_b  = {read_buffer, read_copy, read_row_b};
  assign write_a = {write_buffer, write_copy, write_row_a};
  assign write_b = {write_buffer, write_copy, write_row_b};

  a_read_not_written: assert property (@(posedge clk)
    read_valid && write_valid |->
      (read_a != write_a) && !(write_two && (read_a == write_b)) &&
      !(read_two && ((read_b == write_a) || (write_two && (read_b == write_b)))));
  a_store_not_written: assert property (@(posedge clk)
    store_valid && load_valid |-> {store_buffer, store_copy, store_row} != {load_buffer, 1'b0, load_row});

  // A store starts while the final stage of its batch is still written back
  logic [6:0] store_at;

  assign store_at = {store_buffer, store_copy, store_row};

  a_store_not_result: assert property (@(posedge clk)
    store_valid && write_valid |-> (store_at != write_a) && !(write_two && (store_at == write_b)));

endmodule

bind bxm_ntt_buffer bxm_ntt_buffer_sva u_bxm_ntt_buffer_sva (
    .clk         (clk),
    .load_valid  (load_valid),
    .load_buffer (load_buffer),
    .load_row    (load_row),
    .load_logc   (load_logc),
    .store_valid (store_valid),
    .store_buffer(store_buffer),
    .store_copy  (store_copy),
    .store_row   (store_row),
    .read_valid  (read_valid),
    .read_two    (read_two),
    .read_buffer (read_buffer),
    .read_copy   (read_copy),
    .read_logc   (read_logc),
    .read_row_a  (read_row_a),
    .read_row_b  (read_row_b),
    .write_valid (write_valid),
    .write_two   (write_two),
    .write_buffer(write_buffer),
    .write_copy  (write_copy),
    .write_logc  (write_logc),
    .write_row_a (write_row_a),
    .write_row_b (write_row_b)
);

// ----------------------------------------------------------------------------
// Group-scale RAMs: one write per bank, no read of a row being written
// ----------------------------------------------------------------------------
module bxm_ntt_table_sva #(
    parameter integer AW = 7
) (
    input logic          clk,
    input logic          rst,
    input logic [   1:0] seed_write,
    input logic [   1:0] low_write,
    input logic [   1:0] high_write,
    input logic [   1:0] write_en,
    input logic [AW-1:0] write_addr_0,
    input logic [AW-1:0] write_addr_1,
    input logic          read,
    input logic [AW-1:0] read_addr,
    input logic          step,
    input logic          build_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  a_bank0_one_writer: assert property ($onehot0({seed_write[0], low_write[0], high_write[0]}));
  a_bank1_one_writer: assert property ($onehot0({seed_write[1], low_write[1], high_write[1]}));

  // The RAM returns undefined data for a row read in the cycle it is written
  a_bank0_no_collision: assert property (read && write_en[0] |-> read_addr != write_addr_0);
  a_bank1_no_collision: assert property (read && write_en[1] |-> read_addr != write_addr_1);

  // A step enters the scalar multipliers straight at its issue, a build
  // operand one cycle later, so the two never meet
  a_step_not_in_build: assert property (!(step && build_valid));

endmodule

bind bxm_ntt_table bxm_ntt_table_sva #(
    .AW(BANK_AW)
) u_bxm_ntt_table_sva (
    .clk         (clk),
    .rst         (rst),
    .seed_write  ({g_bank[1].from_seed, g_bank[0].from_seed}),
    .low_write   ({g_bank[1].from_low, g_bank[0].from_low}),
    .high_write  ({g_bank[1].from_high, g_bank[0].from_high}),
    .write_en    ({g_bank[1].write_en, g_bank[0].write_en}),
    .write_addr_0(g_bank[0].write_addr),
    .write_addr_1(g_bank[1].write_addr),
    .read        (group_read),
    .read_addr   (read_addr),
    .step        (group_step),
    .build_valid (g_scalar[0].valid_reg || g_scalar[1].valid_reg)
);

// ----------------------------------------------------------------------------
// Store rows: none overwritten before it is taken, one request a cycle
// ----------------------------------------------------------------------------
module bxm_ntt_port_sva (
    input logic clk,
    input logic rst,
    input logic flush,
    input logic req_valid,
    input logic req_ready,
    input logic req_write,
    input logic req_last,
    input logic offer,
    input logic take,
    input logic port_store,
    input logic fetch,
    input logic ram_valid,
    input logic advance,
    input logic stage_valid,
    input logic skid_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  logic store_pop;
  logic stage_pop;

  assign store_pop = take && port_store;
  assign stage_pop = store_pop && !skid_valid;

  // A read replaces the buffer output only once its row is in the store
  // register, and a load replaces the register only once its row is taken
  // or in a free skid row
  a_ram_row_kept: assert property (fetch && ram_valid |-> advance);
  a_stage_row_kept: assert property (advance && stage_valid && !stage_pop |-> !skid_valid || store_pop);
  a_advance_has_row: assert property (advance |-> ram_valid);

  // The request registers take a row only when empty or granted
  a_take_free: assert property (take |-> offer && (!req_valid || req_ready));

  // Once a store has started, its rows go out back to back
  a_store_back_to_back: assert property (req_valid && req_write && !(req_ready && req_last) |=>
      req_valid || flush);

  c_store_skid: cover property (advance && stage_valid && !stage_pop);
  c_store_stall_full: cover property (skid_valid && stage_valid && ram_valid && !store_pop);
  c_offer_held: cover property (offer && req_valid && !req_ready);

endmodule

bind bxm_ntt_port bxm_ntt_port_sva u_bxm_ntt_port_sva (
    .clk        (clk),
    .rst        (rst),
    .flush      (flush),
    .req_valid  (req_valid_reg),
    .req_ready  (req_ready),
    .req_write  (req_write_reg),
    .req_last   (req_last_reg),
    .offer      (offer),
    .take       (take),
    .port_store (port_store_reg),
    .fetch      (fetch_reg),
    .ram_valid  (ram_valid_reg),
    .advance    (advance_reg),
    .stage_valid(stage_valid_reg),
    .skid_valid (skid_valid_reg)
);
