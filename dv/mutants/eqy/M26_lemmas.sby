# The relation between the kept RN2 registers of the design and of the M26
# mutant that M26.sby assumes (M26_lemmas.sv), proved by induction
# from a free start that is the same in both copies. The miter is built as in
# M26.sby, without its output check.
[options]
mode prove
depth 2

[engines]
smtbmc yices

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
miter -equiv -flatten gold gate miter
hierarchy -top miter
opt_clean
select -assert-count 14 miter/t:$dff
expose w:gold.u_rn2.rn2_src_prod_q w:gold.u_rn2.rn2_src_fwd_q w:gold.u_rn2.rn2_root_ext w:gold.u_rn2.rn2_root_sel_q w:gold.u_rn2.head_fwd_q w:gold.u_rn2.fwd_start_q w:gold.u_rn2.ahead_inc_q w:gate.u_rn2.rn2_src_prod_q w:gate.u_rn2.rn2_src_fwd_q w:gate.u_rn2.rn2_root_ext w:gate.u_rn2.rn2_root_sel_q w:gate.u_rn2.head_fwd_q w:gate.u_rn2.fwd_start_q w:gate.u_rn2.ahead_inc_q
read_verilog -formal -sv -I gold/reduced M26_lemmas.sv
hierarchy -top m26_lemmas
proc
flatten
setundef -undriven -anyseq
prep -top m26_lemmas


[files]
gold
gate
M26_lemmas.sv
