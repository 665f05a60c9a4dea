// Binds the egress checker into every cbp_egress
bind cbp_egress cbp_egress_chk #(
    .POSTERIOR_EXPORT(POSTERIOR_EXPORT)
) u_egress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_cor_tvalid(m_cor_tvalid),
    .m_cor_tready(m_cor_tready),
    .m_cor_tdata(m_cor_tdata),
    .m_cor_tlast(m_cor_tlast),
    .m_cor_tuser(m_cor_tuser),
    .m_post_tvalid(m_post_tvalid),
    .m_post_tready(m_post_tready),
    .m_post_tdata(m_post_tdata),
    .m_post_tlast(m_post_tlast),
    .m_post_tuser(m_post_tuser),
    .result_valid(result.valid),
    .result_ready(result.ready),
    .result_result(result.result),
    .result_age(result.age),
    .held_age(age_q),
    .exp_free(exp.free),
    .exp_wr_valid(exp.wr_valid),
    .exp_commit(exp.commit),
    .ev_correction(csr.ev_correction),
    .ev_converged(csr.ev_converged),
    .ev_rejected(csr.ev_rejected),
    .ev_late(csr.ev_late),
    .ev_export_skip(csr.ev_export_skip)
);
