`verilator_config

// the reference and scoreboard are classes declared inside the testbench module
lint_off -rule DECLFILENAME -file "*dv/unit/eg_find/tb_eg_find.sv"

// class members and integer loop variables read through handles are reported as unused
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/eg_find/tb_eg_find.sv"

// the monitor keeps its scoreboard with blocking assignments in a clocked process
lint_off -rule BLKSEQ -file "*dv/unit/eg_find/tb_eg_find.sv"

// testbench counters start from their declared value at time zero
lint_off -rule PROCASSINIT -file "*dv/unit/eg_find/tb_eg_find.sv"
