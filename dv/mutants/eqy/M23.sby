# M23 resets the checkpoint age matrix to ones. An age bit is read only for
# two live checkpoints of one thread, on a mispredict, and the row and column
# of a checkpoint are both rewritten when it is reserved, so every bit that is
# read was written after reset.
# The proof is a miter of the design and the mutant. The checkpoint store,
# which has no reset, is cut into an input for its present value and an
# output for its next value. Every other register starts at zero in both
# copies and the reset input is free from the first cycle, so the runs
# include power-up at zero followed by a reset at any time.
# It runs on the small build with 2-bit tags. Tags only pass through the
# commit maps and the checkpoint store, which play no part in the age logic.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I gold/reduced --top alp_ckpt gold/core/alp_ckpt.v
prep -flatten -top alp_ckpt
rename alp_ckpt gold
design -stash gold
read_slang -I gate/reduced --top alp_ckpt gate/core/alp_ckpt.v
prep -flatten -top alp_ckpt
rename alp_ckpt gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
dffunmap
expose -dff -evert-dff
miter -equiv -flatten -make_assert -ignore_gold_x gold gate miter
hierarchy -top miter
opt_clean
techmap
opt_clean
setundef -zero
setundef -zero -init
prep -top miter

[files]
gold
gate
