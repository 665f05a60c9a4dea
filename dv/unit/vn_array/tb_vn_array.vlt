`verilator_config
// The unit build reads the whole shared package but uses only some of its constants.
lint_off -rule UNUSEDPARAM -file "*rtl/common/cbp_pkg.sv"
// Interface members read by the other units have no reader here.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"
// Testbench ints index small arrays through their low bits only.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/vn_array/tb_vn_array_env.sv"
// The cycle process of the testbench works in blocking statements.
lint_off -rule BLKSEQ -file "*dv/unit/vn_array/tb_vn_array_env.sv"
