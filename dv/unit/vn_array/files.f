dv/unit/vn_array/tb_vn_array.vlt
rtl/common/cbp_pkg.sv
rtl/if/cbp_cmd_if.sv
rtl/if/cbp_prior_if.sv
rtl/if/cbp_var_if.sv
rtl/if/cbp_sum_if.sv
rtl/if/cbp_post_if.sv
rtl/if/cbp_trace_if.sv
rtl/vn/cbp_vn_update.sv
rtl/vn/cbp_vn_bank.sv
rtl/vn/cbp_vn_array.sv
rtl/chk/cbp_vn_array_chk.sv
rtl/chk/cbp_vn_bank_chk.sv
rtl/chk/cbp_vn_array_bind.sv
dv/unit/vn_array/tb_vn_array_env.sv
dv/unit/vn_array/tb_vn_array.sv
