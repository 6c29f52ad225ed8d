# M38 on the FP file at the large build, whose banks are smaller and which
# has fewer writeback ports. The miter, the relation and the start are those
# of M38_large.sby. V38LF, the fault of V38L, fails the base case.
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I gold/large --top alp_pwrmgr_file -G IS_FP=1 gold/core/alp_pwrmgr_file.v gold/core/alp_pwrmgr_bank.v gold/core/alp_sync.v
prep -flatten -top alp_pwrmgr_file
expose t:$aldff %x:+[Q] t:$aldff %d w:short_served_q %d
select -assert-none t:$aldff %x:+[Q] t:$aldff %d o:* %d w:short_served_q %d
rename alp_pwrmgr_file gold
design -stash gold
read_slang -I gate/large --top alp_pwrmgr_file -G IS_FP=1 gate/core/alp_pwrmgr_file.v gate/core/alp_pwrmgr_bank.v gate/core/alp_sync.v
prep -flatten -top alp_pwrmgr_file
expose t:$aldff %x:+[Q] t:$aldff %d w:short_served_q %d
select -assert-none t:$aldff %x:+[Q] t:$aldff %d o:* %d w:short_served_q %d
rename alp_pwrmgr_file gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
memory_map
async2sync
dffunmap
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero -init
select -assert-none t:$dff %co:+[Q] w:* %i a:init %d
opt_clean
select -assert-count 6 w:gold.short_served_q w:gate.short_served_q w:gold.bank_gating w:gold.bank_gated w:gold.bank_retained w:gold.bank_ret_closing
expose w:gold.short_served_q w:gate.short_served_q w:gold.bank_gating w:gold.bank_gated w:gold.bank_retained w:gold.bank_ret_closing
read_verilog -formal -sv -I gold/large M38_large.sv
hierarchy -top m38_large
proc
flatten
setundef -undriven -anyseq
prep -top m38_large

[files]
gold
gate
M38_large.sv
