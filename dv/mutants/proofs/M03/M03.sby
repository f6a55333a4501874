[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I include gold.v gold_crc.v --top bxm_regs_load -G AXI_DW=256 -G LOGN_MAX=13 -G LMAX=4
hierarchy -top bxm_regs_load
flatten
rename bxm_regs_load load_gold
design -stash gold
read_slang -I include gate.v gate_crc.v --top bxm_regs_load -G AXI_DW=256 -G LOGN_MAX=13 -G LMAX=4
hierarchy -top bxm_regs_load
flatten
rename bxm_regs_load load_gate
design -stash gate
read_verilog -formal -I include miter.sv
design -copy-from gold -as load_gold load_gold
design -copy-from gate -as load_gate load_gate
prep -top miter
flatten
connect -set gold_state_reg u_gold.state_reg
connect -set gate_state_reg u_gate.state_reg
connect -set gold_vstep_reg u_gold.vstep_reg
connect -set gate_vstep_reg u_gate.vstep_reg
connect -set gold_slot_reg u_gold.slot_reg
connect -set gate_slot_reg u_gate.slot_reg
connect -set gold_addr_reg u_gold.addr_reg
connect -set gate_addr_reg u_gate.addr_reg
connect -set gold_beat_valid_reg u_gold.beat_valid_reg
connect -set gate_beat_valid_reg u_gate.beat_valid_reg
connect -set gold_beat_last_reg u_gold.beat_last_reg
connect -set gate_beat_last_reg u_gate.beat_last_reg
connect -set gold_beat_data_reg u_gold.beat_data_reg
connect -set gate_beat_data_reg u_gate.beat_data_reg
connect -set gold_beat_count_reg u_gold.beat_count_reg
connect -set gate_beat_count_reg u_gate.beat_count_reg
connect -set gold_header_reg u_gold.header_reg
connect -set gate_header_reg u_gate.header_reg
connect -set gold_crc_reg u_gold.crc_reg
connect -set gate_crc_reg u_gate.crc_reg
connect -set gold_bus_error_reg u_gold.bus_error_reg
connect -set gate_bus_error_reg u_gate.bus_error_reg
connect -set gold_field_error_reg u_gold.field_error_reg
connect -set gate_field_error_reg u_gate.field_error_reg
connect -set gold_barrett_error_reg u_gold.barrett_error_reg
connect -set gate_barrett_error_reg u_gate.barrett_error_reg
connect -set gold_limbs_reg u_gold.limbs_reg
connect -set gate_limbs_reg u_gate.limbs_reg
connect -set gold_nb_reg u_gold.nb_reg
connect -set gate_nb_reg u_gate.nb_reg
connect -set gold_root_mask_reg u_gold.root_mask_reg
connect -set gate_root_mask_reg u_gate.root_mask_reg
connect -set gold_item_reg u_gold.item_reg
connect -set gate_item_reg u_gate.item_reg
connect -set gold_p_reg u_gold.p_reg
connect -set gate_p_reg u_gate.p_reg
connect -set gold_mu_reg u_gold.mu_reg
connect -set gate_mu_reg u_gate.mu_reg
connect -set gold_mul_acc_reg u_gold.mul_acc_reg
connect -set gate_mul_acc_reg u_gate.mul_acc_reg
connect -set gold_mul_low_reg u_gold.mul_low_reg
connect -set gate_mul_low_reg u_gate.mul_low_reg
connect -set gold_mul_count_reg u_gold.mul_count_reg
connect -set gate_mul_count_reg u_gate.mul_count_reg
connect -set gold_slot_block u_gold.slot_block
connect -set gate_slot_block u_gate.slot_block
connect -set gold_slot_loaded u_gold.slot_loaded
connect -set gate_slot_loaded u_gate.slot_loaded
connect -set gold_result u_gold.result
connect -set gate_result u_gate.result
connect -set gold_sl_req_valid u_gold.sl_req_valid
connect -set gate_sl_req_valid u_gate.sl_req_valid
connect -set gold_ld_en u_gold.ld_en
connect -set gate_ld_en u_gate.ld_en
connect -set gold_ld_we u_gold.ld_we
connect -set gate_ld_we u_gate.ld_we
connect -set gold_ld_addr u_gold.ld_addr
connect -set gate_ld_addr u_gate.ld_addr
connect -set gold_ld_wdata u_gold.ld_wdata
connect -set gate_ld_wdata u_gate.ld_wdata
setundef -zero

[files]
include gold/rtl/include
gold.v gold/rtl/regs/bxm_regs_load.v
gold_crc.v gold/rtl/common/bxm_crc32c_step.v
gate.v gate/rtl/regs/bxm_regs_load.v
gate_crc.v gate/rtl/common/bxm_crc32c_step.v
miter.sv gold/dv/mutants/proofs/regs_load_miter.sv
