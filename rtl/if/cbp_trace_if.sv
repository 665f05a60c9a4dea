// Observation points for the testbench monitors, left unconnected in synthesis
interface cbp_trace_if;
  import cbp_pkg::*;

  // Only the testbench monitors read these, through the trace_bus instance in cbp_top.
  // verilator lint_off UNUSEDSIGNAL
  logic [ SLOTS-1:0]                        fin_valid;
  logic [ SLOTS-1:0][COL_W-1:0]             fin_col;
  logic [ITER_W-1:0]                        fin_iter;
  logic [ SLOTS-1:0][ ZMAX-1:0]             fin_hd;
  logic [ SLOTS-1:0][ ZMAX-1:0][POST_W-1:0] fin_post;

  logic                                     dec_start;
  logic [ SEQ_W-1:0]                        dec_seq;
  logic                                     pass_start;
  logic                                     pass_kind;
  logic [PASS_W-1:0]                        pass_iter;
  logic                                     dec_stop;
  // verilator lint_on UNUSEDSIGNAL

  modport vn(output fin_valid, output fin_col, output fin_iter, output fin_hd, output fin_post);
  modport ctrl(
      output dec_start,
      output dec_seq,
      output pass_start,
      output pass_kind,
      output pass_iter,
      output dec_stop
  );
  modport mon(
      input fin_valid,
      input fin_col,
      input fin_iter,
      input fin_hd,
      input fin_post,
      input dec_start,
      input dec_seq,
      input pass_start,
      input pass_kind,
      input pass_iter,
      input dec_stop
  );
endinterface
