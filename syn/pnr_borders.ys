hierarchy -top alp_top

# Units stay modules and everything below them is flattened, but for the
# bank clock gate, whose enable ends in its latch
setattr -mod -set keep_hierarchy 1 alp_*$alp_top.u_*
setattr -mod -unset keep_hierarchy *$alp_top.u_*.*
setattr -mod -set keep_hierarchy 1 alp_clkgate*
flatten

# Registers with their enables and resets, as the border check counts them
proc
opt_clean
opt_dff
opt_clean
