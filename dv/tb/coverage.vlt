`verilator_config
// ============================================================================
// coverage.vlt : files counted from their unit benches only
// ============================================================================
// Counters on these lane and loop bodies doubled the top-level run time,
// and their unit benches drive every line of them.
coverage_off -file "*rtl/common/bxm_barrett.v"
coverage_off -file "*rtl/common/bxm_mul.v"
coverage_off -file "*rtl/common/bxm_modadd.v"
coverage_off -file "*rtl/common/bxm_modsub.v"
coverage_off -file "*rtl/common/bxm_mulred.v"
coverage_off -file "*rtl/include/bxm_ntt_defs.vh"
coverage_off -file "*rtl/ntt/bxm_ntt_bfly.v"
coverage_off -file "*rtl/bconv/bxm_bconv_lane.v"
coverage_off -file "*rtl/mmul/bxm_mmul_lane.v"
coverage_off -file "*rtl/ksw/bxm_ksw_lane.v"
coverage_off -file "*rtl/cmd/bxm_cmd_set.v"

// The include's functions are counted in the module that includes them,
// whatever their own file, so the NTT lanes that call them every cycle
// are excluded as a whole
coverage_off -file "*rtl/ntt/bxm_ntt_lanes.v"

// Testbench code, which no report reads and which holds no cover point
coverage_off -file "*dv/tb/bxm_tb.sv"
coverage_off -file "*dv/tb/bxm_axi_mem.sv"
coverage_off -file "*dv/tb/bxm_axil_master.sv"
coverage_off -file "*dv/sva/bxm_axil_checker.sv"
coverage_off -file "*dv/sva/bxm_top_sva.sv"
