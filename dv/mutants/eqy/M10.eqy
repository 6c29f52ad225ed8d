# M10 resets ra_port_sel_r1_q to ones. The select reads it only under
# ra_from_bank_r1_q, which resets to zero and loads on the same edges. Both
# registers, their names inside the select and the select's index variable
# are left unmatched, so they are proved as one sequential partition that
# starts in reset.
[gold]
read_slang -I gold/large --top alp_rdarb gold/core/alp_rdarb.v gold/core/alp_rdarb_grant.v gold/core/alp_rdarb_select.v
prep -flatten -top alp_rdarb
memory_map
fminit -seq rst_n 0,1'bz -posedge clk

[gate]
read_slang -I gate/large --top alp_rdarb gate/core/alp_rdarb.v gate/core/alp_rdarb_grant.v gate/core/alp_rdarb_select.v
prep -flatten -top alp_rdarb
memory_map
fminit -seq rst_n 0,1'bz -posedge clk

[match alp_rdarb]
gold-nomatch *ra_port_sel_r1*
gate-nomatch *ra_port_sel_r1*
gold-nomatch *ra_from_bank_r1*
gate-nomatch *ra_from_bank_r1*
gold-nomatch *b_select.sel*
gate-nomatch *b_select.sel*

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
