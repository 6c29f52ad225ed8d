# M22 sets the default of store_slot to ones. The row of a checkpoint is
# rewritten before it selects the stored map whenever the checkpoint is
# written, and the map of a checkpoint that is not written is not stored.
# The write enable, the slot select and the map it picks are left unmatched,
# so each stored map is proved together with the condition that writes it.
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

# write enable, slot select and selected map
[match alp_ckpt]
gold-nomatch store_we
gate-nomatch store_we
gold-nomatch b_store_write.*
gate-nomatch b_store_write.*
gold-nomatch *store_slot*
gate-nomatch *store_slot*
gold-nomatch *store_data*
gate-nomatch *store_data*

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
