# M05 sets the default of pick_killed to ones; with two threads every pick_tid
# value is covered by the loop that assigns it. The submodules are the same
# in both and are kept as black boxes, so their outputs are free inputs of
# the proof.
# The proof runs on the large build, where both thread values exist.
# Registers without reset are turned into an input for their present value
# and an output for their next value, which covers every value that the two
# copies share. Registers with reset start at zero in both copies and the
# reset input is free from the first cycle, so the runs include power-up at
# zero followed by a reset at any time. Only the sby strategies are used,
# because they can fail on a sequential partition.
[gold]
read_slang -I gold/large --top alp_rename --blackboxed-module alp_redir_act --blackboxed-module alp_rename_map --blackboxed-module alp_rename_ckmap --blackboxed-module alp_rename_dep --blackboxed-module alp_rename_ext --blackboxed-module alp_rename_assign --blackboxed-module alp_share --blackboxed-module alp_rename_rn1 --blackboxed-module alp_rename_rn2 gold/core/alp_rename.v gold/core/alp_rename_dep.v gold/core/alp_rename_ext.v gold/core/alp_rename_assign.v gold/core/alp_rename_map.v gold/core/alp_rename_ckmap.v gold/core/alp_share.v gold/core/alp_rename_rn1.v gold/core/alp_rename_rn2.v gold/core/alp_redir_act.v
prep -flatten -top alp_rename
memory_map
async2sync
dffunmap
expose -dff -evert-dff
setundef -zero -init

[gate]
read_slang -I gate/large --top alp_rename --blackboxed-module alp_redir_act --blackboxed-module alp_rename_map --blackboxed-module alp_rename_ckmap --blackboxed-module alp_rename_dep --blackboxed-module alp_rename_ext --blackboxed-module alp_rename_assign --blackboxed-module alp_share --blackboxed-module alp_rename_rn1 --blackboxed-module alp_rename_rn2 gate/core/alp_rename.v gate/core/alp_rename_dep.v gate/core/alp_rename_ext.v gate/core/alp_rename_assign.v gate/core/alp_rename_map.v gate/core/alp_rename_ckmap.v gate/core/alp_share.v gate/core/alp_rename_rn1.v gate/core/alp_rename_rn2.v gate/core/alp_redir_act.v
prep -flatten -top alp_rename
memory_map
async2sync
dffunmap
expose -dff -evert-dff
setundef -zero -init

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
