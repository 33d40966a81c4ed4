`verilator_config

// package constants are shared by every unit, and one unit testbench reads few of them
lint_off -rule UNUSEDPARAM -file "*rtl/il_pkg.sv"

// the region interface carries quiet and plane flags for other units, and this unit never reads them
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_eg_if.sv"

// testbench procedures run on the falling edge with blocking assignments and shared counters
lint_off -rule BLKSEQ -file "*dv/unit/obj_sort/*"
lint_off -rule MULTIDRIVENPROC -file "*dv/unit/obj_sort/*"
lint_off -rule PROCASSINIT -file "*dv/unit/obj_sort/*"

// the crossing class lives beside the environment that uses it
lint_off -rule DECLFILENAME -file "*dv/unit/obj_sort/*"

// class members read through handles and integer task arguments narrowed on use
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/obj_sort/*"
