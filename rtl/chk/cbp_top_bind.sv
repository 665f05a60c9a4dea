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
    .queued_plain(syn_bus.job.all_zero || syn_bus.job.rejected),
    .active_bank(tbl_bus.active_bank),
    .handoff(result_bus.valid && result_bus.ready),
    .load_commit(load_bus.commit),
    .table_write({load_bus.prior_we, load_bus.str_we, load_bus.sched_we, load_bus.commit}),
    .table_write_bank({
      load_bus.prior_addr[cbp_pkg::TBL_PRIOR_ADDR_W-1],
      load_bus.str_addr[cbp_pkg::TBL_STR_ADDR_W-1],
      load_bus.sched_addr[cbp_pkg::TBL_SCHED_ADDR_W-1],
      load_bus.load_bank
    })
);
