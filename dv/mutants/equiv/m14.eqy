[gold]
read_slang gold.sv
prep -top m14

[gate]
read_slang gate.sv
prep -top m14

# The command struct carries the map rule, so it must not become a cut point
[match *]
gold-nomatch cmd
gate-nomatch cmd

[strategy sby]
use sby
depth 1
engine smtbmc yices
