// Assertions on the schedule prefetch queue, bound into cbp_sched_fetch
module cbp_sched_fetch_chk #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned CNT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             sched_req,
    input logic             push,
    input logic             pop,
    input logic [CNT_W-1:0] count,
    input logic [CNT_W-1:0] committed
);

  // Occupancy, with the requests in flight counted
  a_committed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) committed <= CNT_W'(DEPTH));

  a_no_request_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) committed == CNT_W'(DEPTH) |-> !sched_req);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) !flush && count == CNT_W'(DEPTH) |-> !push);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !pop);

  // Antecedents
  a_no_request_when_full_armed :
  cover property (@(posedge clk) disable iff (!rst_n) committed == CNT_W'(DEPTH));
  a_no_push_when_full_armed :
  cover property (@(posedge clk) disable iff (!rst_n) !flush && count == CNT_W'(DEPTH));
  a_no_pop_when_empty_armed :
  cover property (@(posedge clk) disable iff (!rst_n) count == '0);

endmodule
