# M36 sets the write permission of an unmapped word. Such a word is answered
# with an error whatever its permission, and the counter clear needs a mapped
# word, so the permission of an unmapped word is never used. The permission
# and mapped nets are left unmatched, so they are proved together with the
# error and clear registers that read them.
# Registers without reset are turned into an input for their present value
# and an output for their next value, which covers every value that the two
# copies share. Registers with reset start at zero in both copies and the
# reset input is free from the first cycle, so the runs include power-up at
# zero followed by a reset at any time. Only the sby strategies are used,
# because they can fail on a sequential partition.
[gold]
read_slang -I gold/large --top alp_csr gold/core/alp_csr.v
prep -flatten -top alp_csr
memory_map
async2sync
dffunmap
expose -dff -evert-dff
setundef -zero -init

[gate]
read_slang -I gate/large --top alp_csr gate/core/alp_csr.v
prep -flatten -top alp_csr
memory_map
async2sync
dffunmap
expose -dff -evert-dff
setundef -zero -init

[match alp_csr]
gold-nomatch writable
gate-nomatch writable
gold-nomatch mapped
gate-nomatch mapped
gold-nomatch b_decode.*
gate-nomatch b_decode.*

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
