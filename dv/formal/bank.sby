[options]
timeout 240
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -F ../../../../dv/formal/formal.f ../../../../dv/formal/cbp_formal_bank.sv --top cbp_formal_bank
prep -top cbp_formal_bank
flatten
# Table and data words carry no control, so they are cut free
cutpoint t:$mem_v2 r:MEMID=*u_bank_mgr* %i
cutpoint t:$mem_v2 r:MEMID=*u_cfg_loader* %i
cutpoint t:$mem_v2 r:MEMID=*buffer_q* %i
cutpoint w:u_core.u_egress.hd_q w:u_core.u_ingress.rows_q
cutpoint w:u_cfg_loader.commit_code
opt_clean

[files]
