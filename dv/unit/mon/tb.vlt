`verilator_config

// package constants are shared by every unit, and one unit testbench reads few of them
lint_off -rule UNUSEDPARAM -file "*rtl/il_pkg.sv"

// the testbench model is one process that owns its state and updates it with blocking assignments
lint_off -rule BLKSEQ -file "*dv/unit/mon/*"
