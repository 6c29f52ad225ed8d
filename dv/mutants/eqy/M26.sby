# M26 forwards from every slot of the group ahead when a source already has
# a producer in its own group. The own producer overrides the tag and ready
# of such a source in RN2, and the first source of a move root never has
# one, so neither the root tag of the count read nor the ready of a root
# sees the difference.
# The proof is a miter of the design and the mutant at the small build with
# 2-bit tags. Tags pass through the selects unchanged, so their width plays
# no part in the argument. The RN2 source producer and forward selects, the
# root selects, and the head forward flag, forwarded start count and ahead
# increment of the base count are kept as registers. The head forward flag
# has a reset, so its register is found through the reset mux in front of
# its name. Every other register, with or without reset, is cut into an
# input for its present value and an output for its next value, so it is
# free in every cycle, and the map and checkpoint map tables are cut at
# their ports the same way.
# The proof has two parts. M26_lemmas.sby proves that the kept registers of
# the two copies keep the relation of M26_lemmas.sv, from a free start that
# is the same in both copies. This file proves that every output and every
# cut register's next value are equal in any state that has the relation.
# Its first state is free apart from the relation and the check holds within
# one cycle, so a bounded check of that cycle covers every such state. The
# relation is proved by induction of depth 2, whose base case covers a load
# of the kept registers.
# The miter compares every output bit both ways. It is built without
# -ignore_gold_x, because a later step that reads the undefined constant of
# an ignore term as zero would leave a check of only the output bits that
# are one in the design.
# The gate mapping before the check leaves a few undefined bits, which the
# AIGER writer rejects, so they are made free inputs. That only adds runs.
[options]
mode bmc
depth 1

[engines]
abc bmc3

[script]
read_slang -I gold/reduced --top alp_rename --blackboxed-module alp_rename_map --blackboxed-module alp_rename_ckmap gold/core/alp_rename.v gold/core/alp_rename_dep.v gold/core/alp_rename_ext.v gold/core/alp_rename_assign.v gold/core/alp_rename_map.v gold/core/alp_rename_ckmap.v gold/core/alp_share.v gold/core/alp_rename_rn1.v gold/core/alp_rename_rn2.v gold/core/alp_redir_act.v
prep -flatten -top alp_rename
memory_map
async2sync
dffunmap
opt_clean
autoname t:$dff %co:+[Q] t:$dff %d
expose -evert t:alp_rename_map t:alp_rename_ckmap %u
expose -dff -evert-dff * w:u_rn2.rn2_src_prod_q w:u_rn2.rn2_src_fwd_q w:u_rn2.rn2_root_ext w:u_rn2.rn2_root_sel_q w:u_rn2.fwd_start_q w:u_rn2.ahead_inc_q %u %u %u %u %u %ci1 w:u_rn2.head_fwd_q %ci*:+[Y,A,B,Q] %u %d
opt_clean
rename alp_rename gold
design -stash gold
read_slang -I gate/reduced --top alp_rename --blackboxed-module alp_rename_map --blackboxed-module alp_rename_ckmap gate/core/alp_rename.v gate/core/alp_rename_dep.v gate/core/alp_rename_ext.v gate/core/alp_rename_assign.v gate/core/alp_rename_map.v gate/core/alp_rename_ckmap.v gate/core/alp_share.v gate/core/alp_rename_rn1.v gate/core/alp_rename_rn2.v gate/core/alp_redir_act.v
prep -flatten -top alp_rename
memory_map
async2sync
dffunmap
opt_clean
autoname t:$dff %co:+[Q] t:$dff %d
expose -evert t:alp_rename_map t:alp_rename_ckmap %u
expose -dff -evert-dff * w:u_rn2.rn2_src_prod_q w:u_rn2.rn2_src_fwd_q w:u_rn2.rn2_root_ext w:u_rn2.rn2_root_sel_q w:u_rn2.fwd_start_q w:u_rn2.ahead_inc_q %u %u %u %u %u %ci1 w:u_rn2.head_fwd_q %ci*:+[Y,A,B,Q] %u %d
opt_clean
rename alp_rename gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
select -assert-none gold/t:alp_rename_map gold/t:alp_rename_ckmap gate/t:alp_rename_map gate/t:alp_rename_ckmap
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
opt_clean
select -assert-count 14 miter/t:$dff
expose w:gold.u_rn2.rn2_src_prod_q w:gold.u_rn2.rn2_src_fwd_q w:gold.u_rn2.rn2_root_ext w:gold.u_rn2.rn2_root_sel_q w:gold.u_rn2.head_fwd_q w:gold.u_rn2.fwd_start_q w:gold.u_rn2.ahead_inc_q w:gate.u_rn2.rn2_src_prod_q w:gate.u_rn2.rn2_src_fwd_q w:gate.u_rn2.rn2_root_ext w:gate.u_rn2.rn2_root_sel_q w:gate.u_rn2.head_fwd_q w:gate.u_rn2.fwd_start_q w:gate.u_rn2.ahead_inc_q
read_verilog -formal -sv -I gold/reduced -DLEMMAS_ASSUMED M26_lemmas.sv
hierarchy -top m26_lemmas
proc
flatten
setundef -undriven -anyseq
prep -top m26_lemmas
techmap
opt -fast
setundef -anyseq


[files]
gold
gate
M26_lemmas.sv
