`verilator_config

// Inputs of the bank power manager, which is not built yet: the long-miss
// stall, policy and thresholds, wake requests, occupancy and offered banks
lint_off -rule UNUSEDSIGNAL -file "*/alp_top.v" -match "*'lm_stall'*"
lint_off -rule UNUSEDSIGNAL -file "*/alp_top.v" -match "*'cs_gate_en'*"
lint_off -rule UNUSEDSIGNAL -file "*/alp_top.v" -match "*'cs_ret_en'*"
lint_off -rule UNUSEDSIGNAL -file "*/alp_top.v" -match "*'cs_gate_headroom'*"
lint_off -rule UNUSEDSIGNAL -file "*/alp_top.v" -match "*'cs_gate_delay'*"
lint_off -rule UNUSEDSIGNAL -file "*/alp_top.v" -match "*'cs_ret_idle'*"
lint_off -rule UNUSEDSIGNAL -file "*/alp_top.v" -match "*'al_*_wake_req'*"
lint_off -rule UNUSEDSIGNAL -file "*/alp_top.v" -match "*'al_*_bank_live'*"
lint_off -rule UNUSEDSIGNAL -file "*/alp_top.v" -match "*'al_*_offer_bank'*"
lint_off -rule UNUSEDSIGNAL -file "*/alp_top.v" -match "*'wb_*_bank_req'*"
lint_off -rule UNUSEDSIGNAL -file "*/alp_top.v" -match "*'ra_*_bank_req'*"
