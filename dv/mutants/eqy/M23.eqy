# M23 resets the checkpoint age matrix to ones. An age bit is read only for
# two live checkpoints of one thread, on a mispredict, and the row and column
# of a checkpoint are both rewritten when it is reserved, so every bit that is
# read was written after reset. The age and live state and the nets between
# them are left unmatched, so the matrix is proved in a sequential partition
# that starts in reset.
# The proof runs on the small build.
# Registers without reset are turned into an input for their present value
# and an output for their next value, which covers every value that the two
# copies share. Registers with reset start at zero in both copies and the
# reset input is free from the first cycle, so the runs include power-up at
# zero followed by a reset at any time. Only the sby strategies are used,
# because they can fail on a sequential partition.
[gold]
read_slang -I gold/small --top alp_ckpt gold/core/alp_ckpt.v
prep -flatten -top alp_ckpt
memory_map
async2sync
dffunmap
expose -dff -evert-dff
setundef -zero -init

[gate]
read_slang -I gate/small --top alp_ckpt gate/core/alp_ckpt.v
prep -flatten -top alp_ckpt
memory_map
async2sync
dffunmap
expose -dff -evert-dff
setundef -zero -init

# age and live state, redirect and offer nets
[match alp_ckpt]
gold-nomatch ck_older_q
gate-nomatch ck_older_q
gold-nomatch older_next
gate-nomatch older_next
gold-nomatch ck_live_q
gate-nomatch ck_live_q
gold-nomatch live_next
gate-nomatch live_next
gold-nomatch free_mask
gate-nomatch free_mask
gold-nomatch owner_match
gate-nomatch owner_match
gold-nomatch br_free
gate-nomatch br_free
gold-nomatch b_redirect.*
gate-nomatch b_redirect.*
gold-nomatch b_age.*
gate-nomatch b_age.*
gold-nomatch b_resolve.*
gate-nomatch b_resolve.*
gold-nomatch b_offer_cases.*
gate-nomatch b_offer_cases.*
gold-nomatch offer_of.*
gate-nomatch offer_of.*
gold-nomatch offer_case*
gate-nomatch offer_case*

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
