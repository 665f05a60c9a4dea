// Binds the prefetch queue checker
bind cbp_sched_fetch cbp_sched_fetch_chk #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_sched_fetch_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .sched_req(sched_req),
    .push(push),
    .pop(pop),
    .count(count_q),
    .committed(committed)
);
