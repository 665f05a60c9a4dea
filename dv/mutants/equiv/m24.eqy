[gold]
read_slang gold.sv
prep -top m24

[gate]
read_slang gate.sv
prep -top m24

[strategy sby]
use sby
depth 1
engine smtbmc yices
