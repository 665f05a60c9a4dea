dv/tb/tb_pkg.sv
dv/tb/tb_clock_reset.sv
dv/tb/tb_host.sv
dv/tb/tb_readout.sv
dv/tb/tb_tracker.sv
dv/tb/tb_export_sink.sv
dv/tb/tb_trace_mon.sv
dv/tb/tb_port_chk.sv
dv/tb/tb_cover.sv
dv/tb/tb_cover_bind.sv
dv/tb/tb_top.sv
