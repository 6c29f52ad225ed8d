[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
bmc: mode bmc
bmc: depth 9

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
bmc: abc bmc3

[script]
read_slang -I . --top alp_count_formal alp_rename_dep.v alp_rename_ext.v alp_rename_assign.v alp_rename_map.v alp_rename_ckmap.v alp_share.v alp_rename_rn1.v alp_rename_rn2.v alp_redir_act.v alp_rename.v alp_rename_count_sva.sv alp_count_formal.sv
hierarchy -top alp_count_formal
flatten
# The held groups are one-word memories, mapped to flops and renamed so
# that their names read as whole wires
memory_map
opt_clean
cd alp_count_formal
rename u_rename.rn1_group_q[0] u_rename.rn1_group_word
rename u_rename.skid_group_q[0] u_rename.skid_group_word
cd ..
# Probes of the unit's RN2 registers and map read
connect -set probe_rn2_valid u_rename.rn2_valid_q
connect -set probe_rn2_move u_rename.rn2_move_q
connect -set probe_rn2_root_ext u_rename.rn2_root_ext_q
connect -set probe_rn2_dst_fp u_rename.rn2_dst_fp_q
connect -set probe_rn2_root_tag u_rename.u_rn2.rn2_root_tag
connect -set probe_rn2_base u_rename.u_rn2.rn2_base
connect -set probe_read_index u_rename.rn1_read_index
connect -set probe_map_tag u_rename.rn1_map_tag
connect -set probe_rn1_valid u_rename.rn1_valid_q
connect -set probe_skid_valid u_rename.skid_valid_q
connect -set probe_rn1_group u_rename.rn1_group_word
connect -set probe_skid_group u_rename.skid_group_word
# The tracked register and class are constants of the run
setundef -undriven -anyconst w:track_tag w:track_fp
prep -top alp_count_formal
async2sync
setundef -undriven -anyseq
# Out-of-range bits of the mapped shifts are undefined, which the AIGER
# writer of the bounded run rejects, so they are made free inputs
bmc: techmap -map +/techmap.v t:$shiftx
bmc: opt -fast
setundef -anyseq

[files]
alp_cfg.vh $RENAME_CFG/alp_cfg.vh
../../rtl/core/alp_rename_dep.v
../../rtl/core/alp_rename_ext.v
../../rtl/core/alp_rename_assign.v
../../rtl/core/alp_rename_map.v
../../rtl/core/alp_rename_ckmap.v
../../rtl/core/alp_share.v
../../rtl/core/alp_rename_rn1.v
../../rtl/core/alp_rename_rn2.v
../../rtl/core/alp_redir_act.v
../../rtl/core/alp_rename.v
../../rtl/sva/alp_rename_count_sva.sv
count/alp_count_formal.sv
