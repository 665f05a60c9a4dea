[options]
timeout 240
mode bmc
depth 64

[engines]
abc bmc3

[script]
read_slang -F ../../../../dv/formal/formal.f ../../../../dv/formal/cbp_formal_steps.sv --top cbp_formal_steps
prep -top cbp_formal_steps
flatten
# Deadline decisions are free here and proved against the ages in the cut-off proof. Pass, leg
# and convergence counts only choose between stop, restart and the next step, so they are free too.
cutpoint w:u_iter_ctrl.next_open_ok w:u_iter_ctrl.next_iter_ok w:u_iter_ctrl.now_iter_ok
cutpoint w:u_iter_ctrl.pass_num_q w:u_iter_ctrl.leg_iters_q w:u_iter_ctrl.leg_q
cutpoint w:u_iter_ctrl.conv_count_q w:u_iter_ctrl.legs_cand_q
opt_clean

[files]
