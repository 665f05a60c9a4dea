`verilator_config
// The unit build reads the whole shared package but uses only a few of its constants.
lint_off -rule UNUSEDPARAM -file "*rtl/common/cbp_pkg.sv"
