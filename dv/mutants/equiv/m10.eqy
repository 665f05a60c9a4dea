[gold]
read_slang gold.sv
prep -top m10

[gate]
read_slang gate.sv
prep -top m10

[strategy sby]
use sby
depth 1
engine smtbmc yices
