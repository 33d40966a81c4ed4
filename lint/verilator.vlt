`verilator_config

// package constants are shared by all units and no single build uses every one
lint_off -rule UNUSEDPARAM -file "*rtl/il_pkg.sv"

// the readout is not in this build, so the accept strobe, its sizes and the
// stream ready have no reader yet, and no unit reads the resync strobe
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_slot_if.sv" -match "*'resync'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_slot_if.sv" -match "*'accept'*"
lint_off -rule UNUSEDPARAM -file "*rtl/il_l1calo.sv" -match "*'PIPE_DEPTH'*"
lint_off -rule UNUSEDPARAM -file "*rtl/il_l1calo.sv" -match "*'DERAND_EVENTS'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/il_l1calo.sv" -match "*'m_axis_tready'*"
