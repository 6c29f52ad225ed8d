# M12 sets the default of ex_root_ready to ones. A root that is outside the
# group always has a select bit, and the ready of a root is used only for
# such roots. The root nets from the chain walk in RN1 through the RN2
# registers to the destination ready are left unmatched, so they are proved
# as sequential partitions. The bits of every other net are joined into one
# partition per net, which keeps the partition count in the hundreds.
# The map and checkpoint map tables are the same in both and are kept as
# black boxes, so their outputs are free inputs of the proof.
# The proof runs on the small build.
# Every register starts at zero in both copies and the reset input is free
# from the first cycle, so the runs include power-up at zero followed by a
# reset at any time. Only the sby strategies are used, because they can fail
# on a sequential partition.
[gold]
read_slang -I gold/small --top alp_rename --blackboxed-module alp_rename_map --blackboxed-module alp_rename_ckmap gold/core/alp_rename.v gold/core/alp_rename_dep.v gold/core/alp_rename_ext.v gold/core/alp_rename_assign.v gold/core/alp_rename_map.v gold/core/alp_rename_ckmap.v gold/core/alp_share.v gold/core/alp_rename_rn1.v gold/core/alp_rename_rn2.v gold/core/alp_redir_act.v
prep -flatten -top alp_rename
memory_map
setundef -zero -init

[gate]
read_slang -I gate/small --top alp_rename --blackboxed-module alp_rename_map --blackboxed-module alp_rename_ckmap gate/core/alp_rename.v gate/core/alp_rename_dep.v gate/core/alp_rename_ext.v gate/core/alp_rename_assign.v gate/core/alp_rename_map.v gate/core/alp_rename_ckmap.v gate/core/alp_share.v gate/core/alp_rename_rn1.v gate/core/alp_rename_rn2.v gate/core/alp_redir_act.v
prep -flatten -top alp_rename
memory_map
setundef -zero -init

# chain roots, RN1 and RN2, and the destination ready
[match alp_rename]
gold-nomatch *root_ext*
gate-nomatch *root_ext*
gold-nomatch *root_sel*
gate-nomatch *root_sel*
gold-nomatch *root_ready*
gate-nomatch *root_ready*
gold-nomatch u_rn1.u_dep.producer
gate-nomatch u_rn1.u_dep.producer
gold-nomatch u_rn2.u_assign.dst_ready
gate-nomatch u_rn2.u_assign.dst_ready

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
timeout 1200

[strategy induction]
use sby
engine smtbmc
depth 3
timeout 600
