[tasks]
int int_class banks2 prove
fp fp_class banks2 prove
int_banks4 int_class banks4 prove
fp_banks4 fp_class banks4 prove
int_cover int_class banks2 cover
fp_cover fp_class banks2 cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
# The built-in front end reads the count module. Through read_slang the
# locals of its static population count function get one driver per call.
read_verilog -formal -sv -I . alp_alloc_therm.v alp_alloc_count.v alp_alloc_occ.v alp_alloc_pick.v alp_redir_act.v alp_alloc.v alp_alloc_formal.sv
int_class: chparam -set IS_FP 0 alp_alloc_formal
fp_class: chparam -set IS_FP 1 alp_alloc_formal
prep -top alp_alloc_formal
async2sync
flatten
# Probes of the wrapper's strengthening invariants
connect -set probe_inc_valid u_alloc.u_count.al_pend_inc_valid_q
connect -set probe_inc_tag u_alloc.u_count.al_pend_inc_tag_q
connect -set probe_dec_valid u_alloc.u_count.al_pend_dec_valid_q
connect -set probe_dec_tag u_alloc.u_count.al_pend_dec_tag_q
connect -set probe_rel_count u_alloc.u_count.al_rel_count_q
connect -set probe_rel_dec u_alloc.u_count.al_rel_dec_q
connect -set probe_rel_first u_alloc.u_count.al_rel_first_q
connect -set probe_held_valid u_alloc.al_held_valid_q
connect -set probe_held_tag u_alloc.al_held_tag_q
setundef -undriven -anyseq
setundef -anyseq

[files]
banks2: alloc/alp_cfg.vh
banks4: alp_cfg.vh $FORMAL_CFG/alp_cfg.vh
../../rtl/include/alp_therm_add.vh
../../rtl/core/alp_alloc_therm.v
../../rtl/core/alp_alloc_count.v
../../rtl/core/alp_alloc_occ.v
../../rtl/core/alp_alloc_pick.v
../../rtl/core/alp_redir_act.v
../../rtl/core/alp_alloc.v
alloc/alp_alloc_formal.sv
