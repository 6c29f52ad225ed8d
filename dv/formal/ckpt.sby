[tasks]
small
large

[options]
mode prove
depth 6

[engines]
abc pdr

[script]
read_verilog -formal -sv -I . alp_redir_act.v alp_ckpt.v alp_ckpt_formal.sv
prep -top alp_ckpt_formal
async2sync
setundef -undriven -anyseq
setundef -anyseq

[files]
small: alp_cfg.vh ../../rtl/small/alp_cfg.vh
large: alp_cfg.vh ../../rtl/large/alp_cfg.vh
../../rtl/core/alp_redir_act.v
../../rtl/core/alp_ckpt.v
ckpt/alp_ckpt_formal.sv
