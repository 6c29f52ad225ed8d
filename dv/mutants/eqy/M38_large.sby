# M38 on the integer file at the large build, by induction over a relation
# between the design and the mutant. The served flag of the mutant differs
# only after a shortfall that found no bank gating, gated, retained or
# closing for retention. Gating and retention are not decided while a
# shortfall waits, so no bank is of those kinds in the next cycle either,
# and the flag then only masks wake requests that have no bank to act on.
# Each copy has every register but short_served_q made an output before the
# miter, so the miter asserts those registers equal as well as the ports,
# and the script stops if a register was left out. M38_large.sv adds that
# the two served flags differ only while no bank is of a wake kind.
# Together these assertions are inductive, so smtbmc proves them by
# induction. The base case starts with every register at zero in both
# copies and the reset input free from the first cycle. Its depth of 6
# reaches the variant V38L (the served flag set whenever a bank is of a wake
# kind), whose flags first differ with a bank gating at step 4.
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I gold/large --top alp_pwrmgr_file gold/core/alp_pwrmgr_file.v gold/core/alp_pwrmgr_bank.v gold/core/alp_sync.v
prep -flatten -top alp_pwrmgr_file
expose t:$aldff %x:+[Q] t:$aldff %d w:short_served_q %d
select -assert-none t:$aldff %x:+[Q] t:$aldff %d o:* %d w:short_served_q %d
rename alp_pwrmgr_file gold
design -stash gold
read_slang -I gate/large --top alp_pwrmgr_file gate/core/alp_pwrmgr_file.v gate/core/alp_pwrmgr_bank.v gate/core/alp_sync.v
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
