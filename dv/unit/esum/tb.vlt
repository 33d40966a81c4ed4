`verilator_config

// the monitor keeps its bookkeeping in blocking variables updated on the clock
lint_off -rule BLKSEQ -file "*dv/unit/esum/*"

// counters and flags start from a declared value and are then updated by the stimulus
lint_off -rule PROCASSINIT -file "*dv/unit/esum/*"

// reference functions take whole ints and return flags that some callers do not read
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/esum/*"

// the e/gamma fields of the tower stream are driven as noise and nothing in this bench reads them
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/il_twr_if.sv"
