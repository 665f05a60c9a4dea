[gold]
read_slang gold.sv
prep -top w06

[gate]
read_slang gate.sv
prep -top w06

[strategy sby]
use sby
depth 1
engine smtbmc yices
