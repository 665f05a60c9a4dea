../../rtl/common/cbp_pkg.sv
../../syn/models/fakeregfile_32x46.sv
../../syn/models/fakeregfile_64x64.sv
../../rtl/common/cbp_ram_1r1w.sv
../../rtl/if/cbp_check_if.sv
../../rtl/if/cbp_cmd_if.sv
../../rtl/if/cbp_csr_if.sv
../../rtl/if/cbp_load_if.sv
../../rtl/if/cbp_export_if.sv
../../rtl/if/cbp_post_if.sv
../../rtl/if/cbp_prior_if.sv
../../rtl/if/cbp_result_if.sv
../../rtl/if/cbp_sel_if.sv
../../rtl/if/cbp_syn_if.sv
../../rtl/if/cbp_tbl_if.sv
../../rtl/if/cbp_trace_if.sv
../../rtl/csr/cbp_bank_mgr.sv
../../rtl/csr/cbp_cfg_loader.sv
../../rtl/csr/cbp_crc32.sv
../../rtl/csr/cbp_sched_builder.sv
../../rtl/ingress/cbp_ingress.sv
../../rtl/ctrl/cbp_deadline.sv
../../rtl/ctrl/cbp_iter_ctrl.sv
../../rtl/ctrl/cbp_sched_fetch.sv
../../rtl/sel/cbp_relay_sel.sv
../../rtl/egress/cbp_egress.sv
../../rtl/egress/cbp_export_buf.sv
cbp_formal_pkg.sv
cbp_formal_core.sv
