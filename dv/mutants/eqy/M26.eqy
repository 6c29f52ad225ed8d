# M26 forwards from every slot of the group ahead when a source already has
# a producer in its own group. The own producer overrides the tag and ready
# of such a source, and a move root never has one. The source producer and
# forward selects, the outside values built from them, and the chain root
# nets are left unmatched from RN1 through the RN2 registers, so they are
# proved as sequential partitions. The bits of every other net are joined
# into one partition per net, which keeps the partition count in the
# hundreds. The map and checkpoint map tables are the same in both and are
# kept as black boxes, so their outputs are free inputs of the proof.
# The proof runs on the small build.
# Every register starts at zero in both copies and the reset input is free
# from the first cycle, so the runs include power-up at zero followed by a
# reset at any time. Only the sby strategies are used, because they can fail
# on a sequential partition.
[gold]
read_slang -I gold/small --top alp_rename --blackboxed-module alp_rename_map --blackboxed-module alp_rename_ckmap gold/core/alp_rename.v gold/core/alp_rename_dep.v gold/core/alp_rename_ext.v gold/core/alp_rename_assign.v gold/core/alp_rename_map.v gold/core/alp_rename_ckmap.v gold/core/alp_share.v
prep -flatten -top alp_rename
memory_map
setundef -zero -init

[gate]
read_slang -I gate/small --top alp_rename --blackboxed-module alp_rename_map --blackboxed-module alp_rename_ckmap gate/core/alp_rename.v gate/core/alp_rename_dep.v gate/core/alp_rename_ext.v gate/core/alp_rename_assign.v gate/core/alp_rename_map.v gate/core/alp_rename_ckmap.v gate/core/alp_share.v
prep -flatten -top alp_rename
memory_map
setundef -zero -init

# source selects, outside values and chain roots, RN1 and RN2
[match alp_rename]
gold-nomatch *src_fwd*
gate-nomatch *src_fwd*
gold-nomatch *src_prod*
gate-nomatch *src_prod*
gold-nomatch u_dep.src_hit
gate-nomatch u_dep.src_hit
gold-nomatch u_dep.src_fwd_hit
gate-nomatch u_dep.src_fwd_hit
gold-nomatch *src_ext_tag*
gate-nomatch *src_ext_tag*
gold-nomatch *src_ext_ready*
gate-nomatch *src_ext_ready*
gold-nomatch u_ext.prior_new
gate-nomatch u_ext.prior_new
gold-nomatch u_ext.tag
gate-nomatch u_ext.tag
gold-nomatch u_ext.on_bus
gate-nomatch u_ext.on_bus
gold-nomatch *root_ext*
gate-nomatch *root_ext*
gold-nomatch *root_sel*
gate-nomatch *root_sel*
gold-nomatch *root_ready*
gate-nomatch *root_ready*
gold-nomatch u_dep.producer
gate-nomatch u_dep.producer
gold-nomatch u_assign.dst_ready
gate-nomatch u_assign.dst_ready
gold-nomatch head_tag
gate-nomatch head_tag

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
