// Binds the egress checker into cbp_window_egress
bind cbp_window_egress cbp_window_egress_chk u_egress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_commit_tvalid(m_commit_tvalid),
    .m_commit_tready(m_commit_tready),
    .m_commit_tdata(m_commit_tdata),
    .m_commit_tlast(m_commit_tlast),
    .m_commit_tuser(m_commit_tuser),
    .packet_valid(packet.valid),
    .packet_ready(packet.ready),
    .packet_frame(packet.frame),
    .packet_status(packet.status),
    .ev_commit(cfg.ev_commit),
    .egress_busy(cfg.egress_busy)
);
