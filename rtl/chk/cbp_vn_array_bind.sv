// Checker bindings of the variable-node array
bind cbp_vn_array cbp_vn_array_chk u_vn_array_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_cmd(cmd.cmd),
    .cmd_sweep(cmd.sweep),
    .cmd_epoch(cmd.epoch),
    .code_z(cmd.ctx.code.z),
    .sum_cmd(sum.cmd),
    .sum_c2v(sum.c2v),
    .var_cmd(var_out.cmd),
    .var_total(var_out.total),
    .var_hd(var_out.hd),
    .sweep_request(sweep_request),
    .request(request_q),
    .a_sum(a_sum),
    .a_fin(a_fin),
    .a_sweep(a_sweep),
    .a_word(a_word),
    .b_fin_write(b_fin_write),
    .b_sweep_write(b_sweep_q),
    .b_word(b_word_q),
    .b_epoch(b_epoch_q),
    .b_post(b_post)
);

bind cbp_vn_bank cbp_vn_bank_chk u_vn_bank_chk (
    .clk(clk),
    .rst_n(rst_n),
    .a_sum(a_sum),
    .a_sweep(a_sweep),
    .b_fin_write(b_fin_write),
    .b_sweep_write(b_sweep_write),
    .b_mu(b_mu),
    .b_total(b_total),
    .sigma_mem(sigma_mem),
    .post_mem(post_mem),
    .mu_mem(mu_mem),
    .total_mem(total_mem)
);
