// Binds the check-node array checker into every cbp_cn_array
bind cbp_cn_array cbp_cn_array_chk u_cn_array_chk (
    .clk(clk),
    .rst_n(rst_n),
    .issue_cmd(cmd.cmd),
    .epoch(cmd.epoch),
    .alpha(cmd.ctx.settings.alpha),
    .arrive_cmd(v2c.cmd),
    .arrive_v2c(v2c.v2c),
    .row_ready(check.row_ready),
    .check_valid(check.valid),
    .state_min1(u_row_state.min1_q),
    .state_min2(u_row_state.min2_q)
);
