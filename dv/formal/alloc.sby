[tasks]
int int_class prove
fp fp_class prove
int_cover int_class cover
fp_cover fp_class cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_verilog -formal -sv -I . alp_alloc_count.v alp_alloc_occ.v alp_alloc_pick.v alp_alloc.v alp_alloc_formal.sv
int_class: chparam -set IS_FP 0 alp_alloc_formal
fp_class: chparam -set IS_FP 1 alp_alloc_formal
prep -top alp_alloc_formal
async2sync
flatten
setundef -undriven -anyseq
setundef -anyseq

[files]
alloc/alp_cfg.vh
../../rtl/core/alp_alloc_count.v
../../rtl/core/alp_alloc_occ.v
../../rtl/core/alp_alloc_pick.v
../../rtl/core/alp_alloc.v
alloc/alp_alloc_formal.sv
