# M23 resets the checkpoint age matrix to ones. An age bit is read only for
# two live checkpoints of one thread, on a mispredict, and the row and column
# of a checkpoint are both rewritten in every cycle it is offered, the
# cycle of its reservation among them, so every bit that is read was
# written after reset.
# The proof is a miter of the design and the mutant, started from reset.
# Every register without reset (the checkpoint store and the write register
# ahead of it) is cut into an input for its present value and an output for
# its next value, so it is free in every cycle. Every register with reset
# starts at its reset value, taken from one simulated reset cycle of the
# miter, and the script stops if a register is left without a start value.
# The reset input is free from the first cycle.
# The miter compares every output bit both ways. It is built without
# -ignore_gold_x, because setundef would turn the undefined constant of each
# ignore term into zero, and the assertion would then check only the output
# bits that are one in the design.
# It runs on the small build with 2-bit tags. Tags only pass through the
# commit maps and the checkpoint store, which play no part in the age logic.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I gold/reduced --top alp_ckpt gold/core/alp_ckpt.v gold/core/alp_redir_act.v
prep -flatten -top alp_ckpt
rename alp_ckpt gold
design -stash gold
read_slang -I gate/reduced --top alp_ckpt gate/core/alp_ckpt.v gate/core/alp_redir_act.v
prep -flatten -top alp_ckpt
rename alp_ckpt gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
dffunmap
expose -dff -evert-dff
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
opt_clean
sim -clock in_clk -resetn in_rst_n -n 1 -rstlen 1 -w miter
select -assert-none t:$dff %co:+[Q] w:* %i a:init %d
techmap
opt_clean
setundef -zero
prep -top miter

[files]
gold
gate
