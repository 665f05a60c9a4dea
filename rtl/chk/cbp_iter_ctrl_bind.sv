// Binds the controller assertions
bind cbp_iter_ctrl cbp_iter_ctrl_chk u_iter_ctrl_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .syn  (syn),
    .cmd  (cmd),
    .check(check),
    .sel  (sel)
);
