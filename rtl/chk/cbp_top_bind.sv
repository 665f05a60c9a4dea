// Binds the end-to-end checker into cbp_top
bind cbp_top cbp_top_chk u_top_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_syn_tvalid(s_syn_tvalid),
    .s_syn_tready(s_syn_tready),
    .s_syn_tlast(s_syn_tlast),
    .s_syn_seq(s_syn_tuser[cbp_pkg::SEQ_W-1:0]),
    .m_cor_tvalid(m_cor_tvalid),
    .m_cor_tready(m_cor_tready),
    .m_cor_status_seq(m_cor_tdata[cbp_pkg::ST_SEQ_LSB+:cbp_pkg::SEQ_W]),
    .m_cor_tlast(m_cor_tlast),
    .m_cor_tuser(m_cor_tuser),
    .s_cfg_tvalid(s_cfg_tvalid),
    .s_cfg_tready(s_cfg_tready),
    .s_cfg_tlast(s_cfg_tlast),
    .budget(csr_bus.settings.budget),
    .active_bank(tbl_bus.active_bank),
    .handoff(result_bus.valid && result_bus.ready),
    .load_commit(u_bank_mgr.commit),
    .load_bank(u_bank_mgr.load_bank),
    .table_write(u_bank_mgr.prior_we || u_bank_mgr.str_we || u_bank_mgr.sched_we
        || u_bank_mgr.commit)
);
