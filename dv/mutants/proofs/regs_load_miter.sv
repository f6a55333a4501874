// ============================================================================
// regs_load_miter.sv : bxm_regs_load against a mutant copy
// ============================================================================
`include "bxm_defs.vh"

module miter #(
    parameter AXI_DW = 256,
    parameter BEAT_W = 11
) (
    input wire                   clk,
    input wire                   rst,
    input wire                   start,
    input wire [`BXM_SLOT_W-1:0] start_slot,
    input wire [`BXM_ADDR_W-1:0] start_addr,
    input wire                   abort,
    input wire [`BXM_NSLOTS-1:0] slot_busy,
    input wire                   sl_req_ready,
    input wire                   sl_rsp_valid,
    input wire [     AXI_DW-1:0] sl_rsp_data,
    input wire                   sl_rsp_last,
    input wire                   sl_rsp_err,
    input wire                   ld_rsp_valid,
    input wire [`BXM_WORD_W-1:0] ld_rsp_data
);

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_WAIT = 3'd1;

  // Register probes
  // The proof script connects each probe to the flattened register of the
  // same name, because the Yosys front end takes no hierarchical reference.
  wire [2:0]          gold_state_reg;
  wire [2:0]          gate_state_reg;
  wire [2:0]          gold_vstep_reg;
  wire [2:0]          gate_vstep_reg;
  wire [2:0]          gold_slot_reg;
  wire [2:0]          gate_slot_reg;
  wire [39:0]         gold_addr_reg;
  wire [39:0]         gate_addr_reg;
  wire                gold_beat_valid_reg;
  wire                gate_beat_valid_reg;
  wire                gold_beat_last_reg;
  wire                gate_beat_last_reg;
  wire [AXI_DW-1:0]   gold_beat_data_reg;
  wire [AXI_DW-1:0]   gate_beat_data_reg;
  wire [BEAT_W-1:0]   gold_beat_count_reg;
  wire [BEAT_W-1:0]   gate_beat_count_reg;
  wire [511:0]        gold_header_reg;
  wire [511:0]        gate_header_reg;
  wire [31:0]         gold_crc_reg;
  wire [31:0]         gate_crc_reg;
  wire                gold_bus_error_reg;
  wire                gate_bus_error_reg;
  wire                gold_field_error_reg;
  wire                gate_field_error_reg;
  wire                gold_barrett_error_reg;
  wire                gate_barrett_error_reg;
  wire [7:0]          gold_limbs_reg;
  wire [7:0]          gate_limbs_reg;
  wire [7:0]          gold_nb_reg;
  wire [7:0]          gate_nb_reg;
  wire [15:0]         gold_root_mask_reg;
  wire [15:0]         gate_root_mask_reg;
  wire [5:0]          gold_item_reg;
  wire [5:0]          gate_item_reg;
  wire [35:0]         gold_p_reg;
  wire [35:0]         gate_p_reg;
  wire [40:0]         gold_mu_reg;
  wire [40:0]         gate_mu_reg;
  wire [36:0]         gold_mul_acc_reg;
  wire [36:0]         gate_mul_acc_reg;
  wire [40:0]         gold_mul_low_reg;
  wire [40:0]         gate_mul_low_reg;
  wire [5:0]          gold_mul_count_reg;
  wire [5:0]          gate_mul_count_reg;
  wire [7:0]          gold_slot_block;
  wire [7:0]          gate_slot_block;
  wire [7:0]          gold_slot_loaded;
  wire [7:0]          gate_slot_loaded;
  wire [3:0]          gold_result;
  wire [3:0]          gate_result;
  wire                gold_sl_req_valid;
  wire                gate_sl_req_valid;
  wire                gold_ld_en;
  wire                gate_ld_en;
  wire                gold_ld_we;
  wire                gate_ld_we;
  wire [14:0]         gold_ld_addr;
  wire [14:0]         gate_ld_addr;
  wire [AXI_DW-1:0]   gold_ld_wdata;
  wire [AXI_DW-1:0]   gate_ld_wdata;

  // Combinational outputs
  wire        busy_gold;
  wire        busy_gate;
  wire [39:0] req_addr_gold;
  wire [39:0] req_addr_gate;
  wire [23:0] req_bytes_gold;
  wire [23:0] req_bytes_gate;

  load_gold u_gold (
      .clk         (clk),
      .rst         (rst),
      .start       (start),
      .start_slot  (start_slot),
      .start_addr  (start_addr),
      .abort       (abort),
      .slot_busy   (slot_busy),
      .slot_block  (),
      .slot_loaded (),
      .busy        (busy_gold),
      .result      (),
      .sl_req_valid(),
      .sl_req_ready(sl_req_ready),
      .sl_req_addr (req_addr_gold),
      .sl_req_bytes(req_bytes_gold),
      .sl_rsp_valid(sl_rsp_valid),
      .sl_rsp_data (sl_rsp_data),
      .sl_rsp_last (sl_rsp_last),
      .sl_rsp_err  (sl_rsp_err),
      .ld_en       (),
      .ld_we       (),
      .ld_addr     (),
      .ld_wdata    (),
      .ld_rsp_valid(ld_rsp_valid),
      .ld_rsp_data (ld_rsp_data)
  );

  load_gate u_gate (
      .clk         (clk),
      .rst         (rst),
      .start       (start),
      .start_slot  (start_slot),
      .start_addr  (start_addr),
      .abort       (abort),
      .slot_busy   (slot_busy),
      .slot_block  (),
      .slot_loaded (),
      .busy        (busy_gate),
      .result      (),
      .sl_req_valid(),
      .sl_req_ready(sl_req_ready),
      .sl_req_addr (req_addr_gate),
      .sl_req_bytes(req_bytes_gate),
      .sl_rsp_valid(sl_rsp_valid),
      .sl_rsp_data (sl_rsp_data),
      .sl_rsp_last (sl_rsp_last),
      .sl_rsp_err  (sl_rsp_err),
      .ld_en       (),
      .ld_we       (),
      .ld_addr     (),
      .ld_wdata    (),
      .ld_rsp_valid(ld_rsp_valid),
      .ld_rsp_data (ld_rsp_data)
  );

  // Reset first, from any state that both copies share
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;

  always @(*) begin
    if (init) begin
      assume (rst);
      assume (gold_state_reg == gate_state_reg);
      assume (gold_vstep_reg == gate_vstep_reg);
      assume (gold_slot_reg == gate_slot_reg);
      assume (gold_addr_reg == gate_addr_reg);
      assume (gold_beat_last_reg == gate_beat_last_reg);
      assume (gold_beat_data_reg == gate_beat_data_reg);
      assume (gold_beat_valid_reg == gate_beat_valid_reg);
      assume (gold_beat_count_reg == gate_beat_count_reg);
      assume (gold_header_reg == gate_header_reg);
      assume (gold_crc_reg == gate_crc_reg);
      assume (gold_bus_error_reg == gate_bus_error_reg);
      assume (gold_field_error_reg == gate_field_error_reg);
      assume (gold_barrett_error_reg == gate_barrett_error_reg);
      assume (gold_limbs_reg == gate_limbs_reg);
      assume (gold_nb_reg == gate_nb_reg);
      assume (gold_root_mask_reg == gate_root_mask_reg);
      assume (gold_item_reg == gate_item_reg);
      assume (gold_p_reg == gate_p_reg);
      assume (gold_mu_reg == gate_mu_reg);
      assume (gold_mul_acc_reg == gate_mul_acc_reg);
      assume (gold_mul_low_reg == gate_mul_low_reg);
      assume (gold_mul_count_reg == gate_mul_count_reg);
      assume (gold_slot_block == gate_slot_block);
      assume (gold_slot_loaded == gate_slot_loaded);
      assume (gold_result == gate_result);
      assume (gold_sl_req_valid == gate_sl_req_valid);
      assume (gold_ld_en == gate_ld_en);
      assume (gold_ld_we == gate_ld_we);
      assume (gold_ld_addr == gate_ld_addr);
      assume (gold_ld_wdata == gate_ld_wdata);
    end

    assert (busy_gold == busy_gate);
    assert (req_addr_gold == req_addr_gate);
    assert (req_bytes_gold == req_bytes_gate);
    assert (gold_state_reg == gate_state_reg);
    assert (gold_vstep_reg == gate_vstep_reg);
    assert (gold_slot_reg == gate_slot_reg);
    assert (gold_addr_reg == gate_addr_reg);
    assert (gold_beat_valid_reg == gate_beat_valid_reg || gold_state_reg == S_IDLE);
    assert (gold_beat_last_reg == gate_beat_last_reg);
    assert (gold_beat_data_reg == gate_beat_data_reg);
    assert (gold_beat_count_reg == gate_beat_count_reg);
    assert (gold_header_reg == gate_header_reg);
    assert (gold_crc_reg == gate_crc_reg);
    assert (gold_bus_error_reg == gate_bus_error_reg || gold_state_reg == S_IDLE || gold_state_reg == S_WAIT);
    assert (gold_field_error_reg == gate_field_error_reg);
    assert (gold_barrett_error_reg == gate_barrett_error_reg);
    assert (gold_limbs_reg == gate_limbs_reg);
    assert (gold_nb_reg == gate_nb_reg);
    assert (gold_root_mask_reg == gate_root_mask_reg);
    assert (gold_item_reg == gate_item_reg);
    assert (gold_p_reg == gate_p_reg);
    assert (gold_mu_reg == gate_mu_reg);
    assert (gold_mul_acc_reg == gate_mul_acc_reg);
    assert (gold_mul_low_reg == gate_mul_low_reg);
    assert (gold_mul_count_reg == gate_mul_count_reg);
    assert (gold_slot_block == gate_slot_block);
    assert (gold_slot_loaded == gate_slot_loaded);
    assert (gold_result == gate_result);
    assert (gold_sl_req_valid == gate_sl_req_valid);
    assert (gold_ld_en == gate_ld_en);
    assert (gold_ld_we == gate_ld_we);
    assert (gold_ld_addr == gate_ld_addr);
    assert (gold_ld_wdata == gate_ld_wdata);
  end

endmodule
