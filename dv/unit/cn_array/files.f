dv/unit/cn_array/tb_cn_array.vlt
rtl/common/cbp_pkg.sv
rtl/if/cbp_cmd_if.sv
rtl/if/cbp_syn_if.sv
rtl/if/cbp_v2c_if.sv
rtl/if/cbp_c2v_if.sv
rtl/if/cbp_check_if.sv
rtl/cn/cbp_cn_min_merge.sv
rtl/cn/cbp_cn_quad_tree.sv
rtl/cn/cbp_cn_popcount.sv
rtl/cn/cbp_cn_sign_store.sv
rtl/cn/cbp_cn_row_state.sv
rtl/cn/cbp_cn_unsat.sv
rtl/cn/cbp_cn_c2v.sv
rtl/cn/cbp_cn_array.sv
rtl/chk/cbp_cn_array_chk.sv
rtl/chk/cbp_cn_array_bind.sv
dv/unit/cn_array/tb_cn_array.sv
