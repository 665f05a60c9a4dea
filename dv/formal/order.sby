[options]
timeout 240
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -F ../../../../dv/formal/formal.f ../../../../dv/formal/cbp_formal_order.sv --top cbp_formal_order
prep -top cbp_formal_order
flatten
# Syndrome, solution and correction words carry no control, so they are cut free
cutpoint w:u_core.u_egress.hd_q w:u_core.u_ingress.rows_q
cutpoint t:$mem_v2 r:MEMID=*buffer_q* %i
cutpoint t:$mem_v2 r:MEMID=*sched_fetch.entries* %i
# Any decode length and any deadline decision: pass, leg and convergence counts and the
# deadline are cut free, and ages and weights only feed status fields
cutpoint w:u_core.u_iter_ctrl.next_open_ok w:u_core.u_iter_ctrl.next_iter_ok w:u_core.u_iter_ctrl.now_iter_ok
cutpoint w:u_core.u_iter_ctrl.pass_num_q w:u_core.u_iter_ctrl.leg_iters_q w:u_core.u_iter_ctrl.cur_num_q w:u_core.u_iter_ctrl.pend_num_q
cutpoint w:u_core.u_iter_ctrl.conv_count_q w:u_core.u_iter_ctrl.legs_cand_q
cutpoint w:u_core.u_ingress.age_q w:u_core.u_relay_sel.age_q w:u_core.u_egress.age_q
cutpoint w:u_core.u_relay_sel.best_w_q w:u_core.u_relay_sel.cand_w_q w:u_core.u_relay_sel.w_value_q
opt_clean

[files]
