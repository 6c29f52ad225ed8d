# M16 sets the default of sh_on_root to ones; every slot is assigned after it.
# The share logic holds no register, so the proof is combinational.
[gold]
read_slang -I gold/large --top alp_share gold/core/alp_share.v
prep -top alp_share

[gate]
read_slang -I gate/large --top alp_share gate/core/alp_share.v
prep -top alp_share

[strategy induction]
use sby
engine smtbmc
depth 3
timeout 600

[strategy pdr]
use sby
engine abc pdr
timeout 1200
