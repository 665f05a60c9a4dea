// Binds the message store checker
bind cbp_msg_store cbp_msg_store_chk u_msg_store_chk (
    .clk(clk),
    .rst_n(rst_n),
    .issue_cmd(issue_cmd),
    .current_epoch(current_epoch),
    .code_z(code_z),
    .var_cmd_in(var_in.cmd),
    .c2v_cmd_in(c2v.cmd),
    .read_req(read_req),
    .write_req(write_req),
    .ram_rdata(ram_rdata),
    .v2c_cmd(v2c_cmd),
    .v2c_msg(v2c.v2c),
    .v2c_hd(v2c.hd),
    .sum_cmd(sum_cmd),
    .sum_msg(sum.c2v)
);
