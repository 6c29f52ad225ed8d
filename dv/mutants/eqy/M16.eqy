# M16 sets the default of sh_on_root to ones; every slot is assigned after it
[gold]
read_slang -I gold/large --top alp_share gold/core/alp_share.v
prep -top alp_share

[gate]
read_slang -I gate/large --top alp_share gate/core/alp_share.v
prep -top alp_share

[strategy sat]
use sat
depth 1
