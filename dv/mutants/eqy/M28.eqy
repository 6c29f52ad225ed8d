# M28 sets the producers of a source without a valid bit to ones. The
# output masks such sources, and a move always has a valid first source.
# The nets from the dependency compare through the RN2 registers to the
# outside values are left unmatched and proved as sequential partitions
# that start in reset.
# The map and checkpoint map tables are the same in both and are kept as
# black boxes, so their outputs are free inputs of the proof.
[gold]
read_slang -I gold/large --top alp_rename --blackboxed-module alp_rename_map --blackboxed-module alp_rename_ckmap gold/core/alp_rename.v gold/core/alp_rename_dep.v gold/core/alp_rename_ext.v gold/core/alp_rename_assign.v gold/core/alp_rename_map.v gold/core/alp_rename_ckmap.v gold/core/alp_share.v gold/core/alp_rename_rn1.v gold/core/alp_rename_rn2.v
prep -flatten -top alp_rename
memory_map
fminit -seq rst_n 0,1'bz -posedge clk

[gate]
read_slang -I gate/large --top alp_rename --blackboxed-module alp_rename_map --blackboxed-module alp_rename_ckmap gate/core/alp_rename.v gate/core/alp_rename_dep.v gate/core/alp_rename_ext.v gate/core/alp_rename_assign.v gate/core/alp_rename_map.v gate/core/alp_rename_ckmap.v gate/core/alp_share.v gate/core/alp_rename_rn1.v gate/core/alp_rename_rn2.v
prep -flatten -top alp_rename
memory_map
fminit -seq rst_n 0,1'bz -posedge clk

# dependency and outside-value nets, RN1 and RN2
[match alp_rename]
gold-nomatch u_rn1.u_dep.*
gate-nomatch u_rn1.u_dep.*
gold-nomatch u_rn2.u_ext.*
gate-nomatch u_rn2.u_ext.*
gold-nomatch *src_fwd*
gate-nomatch *src_fwd*
gold-nomatch *src_prod*
gate-nomatch *src_prod*
gold-nomatch *root_ext*
gate-nomatch *root_ext*
gold-nomatch *root_sel*
gate-nomatch *root_sel*
gold-nomatch *root_ready*
gate-nomatch *root_ready*
gold-nomatch *head_tag*
gate-nomatch *head_tag*
gold-nomatch *src_ext_tag*
gate-nomatch *src_ext_tag*
gold-nomatch *src_ext_ready*
gate-nomatch *src_ext_ready*

[strategy sat]
use sat
depth 5
timeout 120

[strategy pdr]
use sby
engine abc pdr
timeout 2400
