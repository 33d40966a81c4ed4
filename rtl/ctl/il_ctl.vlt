`verilator_config

// The slot, configuration and register-bus interfaces are read by the other
// units, which are absent when ctl is linted or simulated on its own.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_slot_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_cfg_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_reg_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/il_reg_if.sv"
