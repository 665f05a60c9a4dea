rtl/common/cbp_pkg.sv
rtl/common/cbp_ram_1p.sv
rtl/common/cbp_ram_1r1w.sv
rtl/if/cbp_c2v_if.sv
rtl/if/cbp_check_if.sv
rtl/if/cbp_cmd_if.sv
rtl/if/cbp_csr_if.sv
rtl/if/cbp_load_if.sv
rtl/if/cbp_export_if.sv
rtl/if/cbp_post_if.sv
rtl/if/cbp_prior_if.sv
rtl/if/cbp_result_if.sv
rtl/if/cbp_sel_if.sv
rtl/if/cbp_sum_if.sv
rtl/if/cbp_syn_if.sv
rtl/if/cbp_tbl_if.sv
rtl/if/cbp_trace_if.sv
rtl/if/cbp_v2c_if.sv
rtl/if/cbp_var_if.sv
rtl/csr/cbp_bank_mgr.sv
rtl/csr/cbp_cfg_loader.sv
rtl/csr/cbp_crc32.sv
rtl/csr/cbp_csr.sv
rtl/csr/cbp_sched_builder.sv
rtl/ingress/cbp_ingress.sv
rtl/msg/cbp_msg_store.sv
rtl/msg/cbp_rotator.sv
rtl/cn/cbp_cn_array.sv
rtl/cn/cbp_cn_c2v.sv
rtl/cn/cbp_cn_min_merge.sv
rtl/cn/cbp_cn_popcount.sv
rtl/cn/cbp_cn_quad_tree.sv
rtl/cn/cbp_cn_row_state.sv
rtl/cn/cbp_cn_sign_store.sv
rtl/cn/cbp_cn_unsat.sv
rtl/vn/cbp_vn_array.sv
rtl/vn/cbp_vn_bank.sv
rtl/vn/cbp_vn_update.sv
rtl/ctrl/cbp_deadline.sv
rtl/ctrl/cbp_iter_ctrl.sv
rtl/ctrl/cbp_sched_fetch.sv
rtl/sel/cbp_relay_sel.sv
rtl/egress/cbp_egress.sv
rtl/egress/cbp_export_buf.sv
rtl/top/cbp_top.sv
