// Binds the selector assertions
bind cbp_relay_sel cbp_relay_sel_chk u_relay_sel_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sel(sel),
    .post(post),
    .result(result),
    .exp(exp),
    .weight_found(w_hit)
);
