// Binds the ingress checker into every cbp_ingress
bind cbp_ingress cbp_ingress_chk u_ingress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_syn_tvalid(s_syn_tvalid),
    .s_syn_tready(s_syn_tready),
    .s_syn_tdata(s_syn_tdata),
    .s_syn_tlast(s_syn_tlast),
    .s_syn_tuser(s_syn_tuser),
    .syn_valid(syn.valid),
    .syn_take(syn.take),
    .syn_job(syn.job),
    .syn_age(syn.age),
    .active_bank(tbl.active_bank),
    .slot_valid(tbl.slot_valid),
    .code(tbl.code),
    .ing_ref_valid(tbl.ing_ref_valid),
    .ing_ref_bank(tbl.ing_ref_bank),
    .ev_syndrome(csr.ev_syndrome),
    .ev_tag(csr.ev_tag),
    .ev_tag_err(csr.ev_tag_err),
    .ev_seq_gap(csr.ev_seq_gap),
    .queued(csr.queued)
);
