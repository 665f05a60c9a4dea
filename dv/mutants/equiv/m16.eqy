[gold]
read_slang gold.sv
prep -top m16

[gate]
read_slang gate.sv
prep -top m16

# The place word carries the range rule, so it must not become a cut point
[match *]
gold-nomatch read_place
gate-nomatch read_place

[strategy sby]
use sby
depth 1
engine smtbmc yices
