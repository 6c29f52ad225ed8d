[tasks]
int
fp

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
int: read_slang -I . -G IS_FP=0 --top alp_wbuf_formal alp_wbuf_queue.v alp_wbuf.v alp_wbuf_formal.sv
fp: read_slang -I . -G IS_FP=1 --top alp_wbuf_formal alp_wbuf_queue.v alp_wbuf.v alp_wbuf_formal.sv
prep -top alp_wbuf_formal
async2sync

[files]
alp_cfg.vh $FORMAL_CFG/alp_cfg.vh
../../rtl/core/alp_wbuf_queue.v
../../rtl/core/alp_wbuf.v
wbuf/alp_wbuf_formal.sv
