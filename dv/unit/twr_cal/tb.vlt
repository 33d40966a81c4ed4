`verilator_config

// the monitor keeps its bookkeeping in blocking variables updated on the clock
lint_off -rule BLKSEQ -file "*dv/unit/twr_cal/*"

// counters and flags start from a declared value and are then updated by the stimulus
lint_off -rule PROCASSINIT -file "*dv/unit/twr_cal/*"

// reference functions take whole ints and return flags that some callers do not read
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/twr_cal/*"
