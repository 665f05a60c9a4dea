[gold]
read_slang gold.sv
prep -top w08

[gate]
read_slang gate.sv
prep -top w08

# The queue state carries the issue rule, so none of it may become a cut point
[match *]
gold-nomatch queue_q
gold-nomatch count_q
gold-nomatch pend_valid_q
gold-nomatch accept
gold-nomatch issue
gate-nomatch queue_q
gate-nomatch count_q
gate-nomatch pend_valid_q
gate-nomatch accept
gate-nomatch issue

# The valid output feeds the queue, so its logic is copied into every partition that reads it
[partition *]
amend m_syn_tvalid

[strategy sby]
use sby
engine abc pdr
