`verilator_config

// the lint wrapper drives every slot member, and resync, accept, test pulse and commit
// are read by other units at the top but not by il_lnk_rx
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_slot_if.sv" -match "*'resync'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_slot_if.sv" -match "*'accept'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_slot_if.sv" -match "*'test_pulse'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_slot_if.sv" -match "*'commit'*"
