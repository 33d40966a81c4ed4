`verilator_config

// package constants are shared by every unit, and one unit testbench reads few of them
lint_off -rule UNUSEDPARAM -file "*rtl/il_pkg.sv"

// the tower interface carries the e/gamma fields too, and this unit never reads them
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_twr_if.sv"

// testbench procedures run on the falling edge with blocking assignments and shared counters
lint_off -rule BLKSEQ -file "*dv/unit/jet_find/*"
lint_off -rule MULTIDRIVENPROC -file "*dv/unit/jet_find/*"
lint_off -rule PROCASSINIT -file "*dv/unit/jet_find/*"

// the crossing class lives beside the environment that uses it
lint_off -rule DECLFILENAME -file "*dv/unit/jet_find/*"

// class members read through handles and integer task arguments narrowed on use
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/jet_find/*"
