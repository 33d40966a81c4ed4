`verilator_config

// package constants are shared by all units and no single build uses every one
lint_off -rule UNUSEDPARAM -file "*rtl/il_pkg.sv"

// readout and monitoring are not in this build, so their strobes, bus fields,
// sizes and the stream ready have no reader yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_slot_if.sv" -match "*'resync'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_slot_if.sv" -match "*'accept'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_slot_if.sv" -match "*'test_pulse'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_reg_if.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/il_l1calo.sv" -match "*'PIPE_DEPTH'*"
lint_off -rule UNUSEDPARAM -file "*rtl/il_l1calo.sv" -match "*'DERAND_EVENTS'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/il_l1calo.sv" -match "*'m_axis_tready'*"
