# M22 sets the default of store_slot to ones. The row of a checkpoint is
# rewritten before it selects the stored map whenever the checkpoint is
# written, and the map of a checkpoint that is not written is not stored. The
# write enable, the slot select, the map it picks and the loop index of the
# select are left unmatched, so each stored map is proved together with the
# condition that writes it.
[gold]
read_slang -I gold/large --top alp_ckpt gold/core/alp_ckpt.v
prep -flatten -top alp_ckpt
memory_map
fminit -seq rst_n 0,1'bz -posedge clk

[gate]
read_slang -I gate/large --top alp_ckpt gate/core/alp_ckpt.v
prep -flatten -top alp_ckpt
memory_map
fminit -seq rst_n 0,1'bz -posedge clk

# write enable, slot select and selected map
[match alp_ckpt]
gold-nomatch store_we
gate-nomatch store_we
gold-nomatch b_store_write.*
gate-nomatch b_store_write.*
gold-nomatch *store_slot*
gate-nomatch *store_slot*
gold-nomatch *store_data*
gate-nomatch *store_data*

[strategy sat]
use sat
depth 2
timeout 300
