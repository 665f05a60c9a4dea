../../rtl/common/cbp_pkg.sv
../../syn/models/fakeregfile_64x64.sv
../../rtl/common/cbp_ram_1r1w.sv
../../rtl/msg/cbp_rotator.sv
../../rtl/window/cbp_window_pkg.sv
../../rtl/window/if/cbp_window_cfg_if.sv
../../rtl/window/if/cbp_window_progress_if.sv
../../rtl/window/if/cbp_window_row_if.sv
../../rtl/window/if/cbp_window_flight_if.sv
../../rtl/window/if/cbp_window_table_if.sv
../../rtl/window/if/cbp_window_packet_if.sv
../../rtl/window/cbp_window_csr.sv
../../rtl/window/cbp_window_intake.sv
../../rtl/window/cbp_window_ring.sv
../../rtl/window/cbp_window_emit.sv
../../rtl/window/cbp_window_commit_store.sv
../../rtl/window/cbp_window_commit_walk.sv
../../rtl/window/cbp_window_commit.sv
../../rtl/window/cbp_window_egress.sv
../../rtl/window/cbp_window_top.sv
