// Binds the column map checker into the selector, which holds the map of the decode in flight
bind cbp_relay_sel cbp_colmap_chk u_colmap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .colmap(cmd.colmap),
    .nb(cmd.ctx.code.nb),
    .read_valid(post.rd_valid),
    .read_word(post.rd_word)
);
