# M22 sets the default of store_slot to ones. The slot select of a
# checkpoint is cleared before its one bit is set whenever the checkpoint is
# written, and the map of a checkpoint that is not written is not stored, so
# the next state and the outputs are the same for every present state.
# Every register of both copies is cut into an input for its present value
# and an output for its next value, registers with reset included, and the
# reset input is free. The miter is then combinational and one SAT call over
# all inputs decides it. The line is outside every reset branch, so the reset
# values of the two copies are the same.
# The miter compares every output bit both ways. It is built without
# -ignore_gold_x, because sat reads the undefined constant of each ignore
# term as zero, and the proof would then check only the output bits that
# are one in the design.
# The proof runs on the small build.
read_slang -I gold/small --top alp_ckpt gold/core/alp_ckpt.v gold/core/alp_redir_act.v
prep -flatten -top alp_ckpt
async2sync
dffunmap
opt_clean
autoname t:$dff %co:+[Q] t:$dff %d
expose -dff -evert-dff
opt_clean
rename alp_ckpt gold
design -stash gold

read_slang -I gate/small --top alp_ckpt gate/core/alp_ckpt.v gate/core/alp_redir_act.v
prep -flatten -top alp_ckpt
async2sync
dffunmap
opt_clean
autoname t:$dff %co:+[Q] t:$dff %d
expose -dff -evert-dff
opt_clean
rename alp_ckpt gate
design -stash gate

# combinational miter
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten gold gate miter
hierarchy -top miter
opt_clean
select -assert-none miter/t:$dff miter/t:$adff miter/t:$aldff miter/t:$dffe
sat -verify -prove trigger 0 miter
