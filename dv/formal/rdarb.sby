[tasks]
int
fp

[options]
mode prove

[engines]
abc pdr

[script]
int: read_slang -I . -G IS_FP=0 --top alp_rdarb_formal alp_rdarb_grant.v alp_rdarb_select.v alp_redir_act.v alp_rdarb.v alp_rdarb_formal.sv
fp: read_slang -I . -G IS_FP=1 --top alp_rdarb_formal alp_rdarb_grant.v alp_rdarb_select.v alp_redir_act.v alp_rdarb.v alp_rdarb_formal.sv
prep -top alp_rdarb_formal
async2sync
flatten
techmap
setundef -undriven -anyseq
setundef -anyseq

[files]
alp_cfg.vh $FORMAL_CFG/alp_cfg.vh
../../rtl/core/alp_rdarb_grant.v
../../rtl/core/alp_rdarb_select.v
../../rtl/core/alp_redir_act.v
../../rtl/core/alp_rdarb.v
rdarb/alp_rdarb_formal.sv
