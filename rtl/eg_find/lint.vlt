`verilator_config

// the tower stream also carries tower ET and link flags for jet_find and esum
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_twr_if.sv"
