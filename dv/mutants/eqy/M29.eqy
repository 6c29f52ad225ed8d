# M29 resets rc_tid_q to ones in the integer cache. The thread of an entry is
# read only while the entry is held, and a hold writes it. The hold and
# thread registers and the nets between them are left unmatched, so they are
# proved as one sequential partition that starts in reset. The use count
# table is the same in both and is kept as a black box, so its outputs are
# free inputs of the proof.
[gold]
read_slang -I gold/large --top alp_rcache --blackboxed-module alp_rcache_use -G IS_FP=0 gold/core/alp_rcache.v gold/core/alp_rcache_use.v gold/core/alp_rcache_victim.v gold/core/alp_rcache_lookup.v gold/core/alp_rcache_fill.v gold/core/alp_rcache_insert.v
prep -flatten -top alp_rcache
memory_map
fminit -seq rst_n 0,1'bz -posedge clk

[gate]
read_slang -I gate/large --top alp_rcache --blackboxed-module alp_rcache_use -G IS_FP=0 gate/core/alp_rcache.v gate/core/alp_rcache_use.v gate/core/alp_rcache_victim.v gate/core/alp_rcache_lookup.v gate/core/alp_rcache_fill.v gate/core/alp_rcache_insert.v
prep -flatten -top alp_rcache
memory_map
fminit -seq rst_n 0,1'bz -posedge clk

[match alp_rcache]
gold-nomatch *rc_tid*
gate-nomatch *rc_tid*
gold-nomatch *rc_held*
gate-nomatch *rc_held*
gold-nomatch *rc_hold_clear*
gate-nomatch *rc_hold_clear*

[strategy sat]
use sat
depth 5
timeout 120

[strategy pdr]
use sby
engine abc pdr
timeout 2400
