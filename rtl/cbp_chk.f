rtl/chk/cbp_bank_mgr_chk.sv
rtl/chk/cbp_cn_array_chk.sv
rtl/chk/cbp_colmap_chk.sv
rtl/chk/cbp_prior_read_chk.sv
rtl/chk/cbp_csr_chk.sv
rtl/chk/cbp_egress_chk.sv
rtl/chk/cbp_ingress_chk.sv
rtl/chk/cbp_iter_ctrl_chk.sv
rtl/chk/cbp_msg_store_chk.sv
rtl/chk/cbp_relay_sel_chk.sv
rtl/chk/cbp_sched_fetch_chk.sv
rtl/chk/cbp_vn_array_chk.sv
rtl/chk/cbp_vn_bank_chk.sv
rtl/chk/cbp_top_chk.sv
rtl/chk/cbp_bank_mgr_bind.sv
rtl/chk/cbp_cn_array_bind.sv
rtl/chk/cbp_colmap_bind.sv
rtl/chk/cbp_prior_read_bind.sv
rtl/chk/cbp_csr_bind.sv
rtl/chk/cbp_egress_bind.sv
rtl/chk/cbp_ingress_bind.sv
rtl/chk/cbp_iter_ctrl_bind.sv
rtl/chk/cbp_msg_store_bind.sv
rtl/chk/cbp_relay_sel_bind.sv
rtl/chk/cbp_sched_fetch_bind.sv
rtl/chk/cbp_vn_array_bind.sv
rtl/chk/cbp_top_bind.sv
