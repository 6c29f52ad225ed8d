# M38 marks every answered shortfall as served, also one for which no bank
# was found. The flag differs from the design only after a shortfall that
# found no bank gating, gated, retained or closing for retention. Gating and
# retention are not decided while a shortfall waits, so in the next cycle no
# bank is of those kinds either, and the flag only masks wake requests that
# have no bank to act on. Both flags are then low again.
# The proof is a miter of the design and the mutant on the integer file.
# Every register has a reset, so none is cut. Every register starts at zero
# in both copies and the reset input is free from the first cycle, so the
# runs include power-up at zero followed by a reset at any time. abc pdr
# finds the relation itself (both copies in the same state but the flag, and
# a flag that differs only while no bank is of a wake kind).
# The miter compares every output bit both ways. It is built without
# -ignore_gold_x, because setundef would turn the undefined constant of each
# ignore term into zero, and the assertion would then check only the output
# bits that are one in the design. M38_large.sby and M38_large_fp.sby prove
# the large build by induction over the relation.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I gold/small --top alp_pwrmgr_file gold/core/alp_pwrmgr_file.v gold/core/alp_pwrmgr_bank.v gold/core/alp_sync.v
prep -flatten -top alp_pwrmgr_file
rename alp_pwrmgr_file gold
design -stash gold
read_slang -I gate/small --top alp_pwrmgr_file gate/core/alp_pwrmgr_file.v gate/core/alp_pwrmgr_bank.v gate/core/alp_sync.v
prep -flatten -top alp_pwrmgr_file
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
prep -top miter

[files]
gold
gate
