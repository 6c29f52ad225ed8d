# M26 forwards from every slot of the group ahead when a source already has
# a producer in its own group. The own producer overrides the tag and ready
# of such a source in RN2, and the first source of a move root never has
# one, so neither the root tag of the count read nor the ready of a root
# sees the difference.
# The proof is a miter of the design and the mutant. The source producer and
# forward selects and the root selects of RN2 are kept as registers, which
# start at zero in both copies. Every other register, with or without reset,
# is cut into an input for its present value and an output for its next
# value, and the map and checkpoint map tables are the same in both and are
# cut at their ports the same way. Reset is free.
# The proof runs on the small build with 2-bit tags. Tags pass through the
# selects unchanged, so their width plays no part in the argument.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I gold/reduced --top alp_rename --blackboxed-module alp_rename_map --blackboxed-module alp_rename_ckmap gold/core/alp_rename.v gold/core/alp_rename_dep.v gold/core/alp_rename_ext.v gold/core/alp_rename_assign.v gold/core/alp_rename_map.v gold/core/alp_rename_ckmap.v gold/core/alp_share.v
prep -flatten -top alp_rename
memory_map
async2sync
dffunmap
opt_clean
autoname t:$dff %co:+[Q] t:$dff %d
expose -evert t:alp_rename_map t:alp_rename_ckmap %u
expose -dff -evert-dff * w:rn2_src_prod_q w:rn2_src_fwd_q w:rn2_root_ext_q w:rn2_root_sel_q %u %u %u %ci1 %d
opt_clean
rename alp_rename gold
design -stash gold
read_slang -I gate/reduced --top alp_rename --blackboxed-module alp_rename_map --blackboxed-module alp_rename_ckmap gate/core/alp_rename.v gate/core/alp_rename_dep.v gate/core/alp_rename_ext.v gate/core/alp_rename_assign.v gate/core/alp_rename_map.v gate/core/alp_rename_ckmap.v gate/core/alp_share.v
prep -flatten -top alp_rename
memory_map
async2sync
dffunmap
opt_clean
autoname t:$dff %co:+[Q] t:$dff %d
expose -evert t:alp_rename_map t:alp_rename_ckmap %u
expose -dff -evert-dff * w:rn2_src_prod_q w:rn2_src_fwd_q w:rn2_root_ext_q w:rn2_root_sel_q %u %u %u %ci1 %d
opt_clean
rename alp_rename gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
select -assert-none gold/t:alp_rename_map gold/t:alp_rename_ckmap gate/t:alp_rename_map gate/t:alp_rename_ckmap
miter -equiv -flatten -make_assert -ignore_gold_x gold gate miter
hierarchy -top miter
opt_clean
select -assert-count 8 miter/t:$dff
techmap
opt_clean
setundef -zero
setundef -zero -init
prep -top miter

[files]
gold
gate
