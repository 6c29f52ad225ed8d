# M10 resets ra_port_sel_r1_q to ones. The select reads it only under
# ra_from_bank_r1_q, which resets to zero and loads on the same edges. Both
# registers, their names inside the select and the select's index variable
# are left unmatched, so they are proved as one sequential partition that
# starts in reset.
# The proof runs on the small build.
# Registers without reset are turned into an input for their present value
# and an output for their next value, which covers every value that the two
# copies share. Registers with reset start at zero in both copies and the
# reset input is free from the first cycle, so the runs include power-up at
# zero followed by a reset at any time. Only the sby strategies are used,
# because they can fail on a sequential partition.
[gold]
read_slang -I gold/small --top alp_rdarb gold/core/alp_rdarb.v gold/core/alp_rdarb_grant.v gold/core/alp_rdarb_select.v
prep -flatten -top alp_rdarb
memory_map
async2sync
dffunmap
expose -dff -evert-dff
setundef -zero -init

[gate]
read_slang -I gate/small --top alp_rdarb gate/core/alp_rdarb.v gate/core/alp_rdarb_grant.v gate/core/alp_rdarb_select.v
prep -flatten -top alp_rdarb
memory_map
async2sync
dffunmap
expose -dff -evert-dff
setundef -zero -init

[match alp_rdarb]
gold-nomatch *ra_port_sel_r1*
gate-nomatch *ra_port_sel_r1*
gold-nomatch *ra_from_bank_r1*
gate-nomatch *ra_from_bank_r1*
gold-nomatch *b_select.sel*
gate-nomatch *b_select.sel*

[collect *]
join *

[strategy induction]
use sby
engine smtbmc
depth 3
timeout 600

[strategy pdr]
use sby
engine abc pdr
timeout 1200
