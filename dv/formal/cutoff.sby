[options]
timeout 240
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -F ../../../../dv/formal/formal.f ../../../../dv/formal/cbp_formal_cutoff.sv --top cbp_formal_cutoff
prep -top cbp_formal_cutoff

[files]
