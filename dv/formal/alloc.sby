[tasks]
int
fp

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -formal -sv -I . alp_alloc_count.v alp_alloc_occ.v alp_alloc_pick.v alp_alloc.v alp_alloc_formal.sv
int: chparam -set IS_FP 0 alp_alloc_formal
fp: chparam -set IS_FP 1 alp_alloc_formal
prep -top alp_alloc_formal
async2sync
setundef -undriven -anyseq
setundef -anyseq

[files]
alp_cfg.vh $FORMAL_CFG/alp_cfg.vh
../../rtl/core/alp_alloc_count.v
../../rtl/core/alp_alloc_occ.v
../../rtl/core/alp_alloc_pick.v
../../rtl/core/alp_alloc.v
alloc/alp_alloc_formal.sv
