// Binds the intake checker into cbp_window_intake
bind cbp_window_intake cbp_window_intake_chk u_intake_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_rnd_tvalid(s_rnd_tvalid),
    .s_rnd_tready(s_rnd_tready),
    .s_rnd_tdata(s_rnd_tdata),
    .s_rnd_tlast(s_rnd_tlast),
    .s_rnd_tuser(s_rnd_tuser),
    .enabled(cfg.enabled),
    .geom(cfg.geom),
    .experiment_open(cfg.experiment_open),
    .ev_round_length(cfg.ev_round_length),
    .admitted(progress.admitted),
    .rounds(progress.rounds),
    .room(progress.room),
    .final_valid(progress.final_valid),
    .final_round(progress.final_round),
    .write_en(write_port.en),
    .write_type(write_port.win_type),
    .write_round(write_port.round),
    .write_row(write_port.row),
    .write_data(write_port.data)
);
