`verilator_config

// resync, accept, test pulse and commit are driven as the control unit drives them,
// and il_lnk_rx does not read them
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_slot_if.sv" -match "*'resync'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_slot_if.sv" -match "*'accept'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_slot_if.sv" -match "*'test_pulse'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_slot_if.sv" -match "*'commit'*"

// class members are set and read through handles in tb_lnk_rx, which lint does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/lnk_rx/tb_lnk_rx_pkg.sv" -match "*not driven, nor used*"

// link and schedule indices are ints of which only the low bits select an array entry
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/lnk_rx/tb_lnk_rx.sv" -match "*Bits of function variable are not used*"

// the testbench model is one process that owns its state and updates it with blocking assignments
lint_off -rule BLKSEQ -file "*dv/unit/lnk_rx/tb_lnk_rx.sv"
