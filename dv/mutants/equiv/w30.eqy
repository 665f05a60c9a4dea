[gold]
read_slang gold.sv
prep -top w30

[gate]
read_slang gate.sv
prep -top w30

# Both registers carry the reset rule, so neither may become a cut point
[match *]
gold-nomatch quiet_q
gold-nomatch phase_q
gate-nomatch quiet_q
gate-nomatch phase_q

[strategy sby]
use sby
depth 2
engine smtbmc yices
