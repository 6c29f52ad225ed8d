`verilator_config

// The allocators' offer tags are left open at the top level, because rename
// reads the held copy a cycle later (al_held_tag). The allocator's unit
// testbench and checker read the offer on its own port.
lint_off -rule PINCONNECTEMPTY -file "*rtl/core/alp_top.v" -match "*'al_cand_tag'*"
