// Binds the prior read checker into every cbp_bank_mgr
bind cbp_bank_mgr cbp_prior_read_chk u_prior_read_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rd_valid(prior.rd_valid),
    .rd_bank(prior.rd_bank),
    .rd_slot(prior.rd_slot),
    .read_bank(rd_bank_q),
    .prior_we(|prior_we_q),
    .prior_bank(prior_addr_q[cbp_pkg::TBL_PRIOR_ADDR_W-1]),
    .str_we(RELAY && |str_we_q),
    .str_bank(str_addr_q[cbp_pkg::TBL_STR_ADDR_W-1])
);
