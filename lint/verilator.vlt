`verilator_config

// package constants are shared by all units and no single build uses every one
lint_off -rule UNUSEDPARAM -file "*rtl/il_pkg.sv"

// no unit reads the resync strobe
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_slot_if.sv" -match "*'resync'*"
