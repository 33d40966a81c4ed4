`verilator_config

// The reference model updates its state in program order inside a clocked
// block, so blocking assignments are intended there.
lint_off -rule BLKSEQ -file "*dv/unit/ctl/*"

// Testbench checks compare narrow fields with integer expectations.
lint_off -rule WIDTHEXPAND -file "*dv/unit/ctl/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/ctl/*"

// Counters and the clock start from their declaration value.
lint_off -rule PROCASSINIT -file "*dv/unit/ctl/*"

// Tests take the whole sample or access result and look at part of it.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/ctl/*"

// The saturation test forces the commit counter close to its limit, and the
// force is reported as a second driver of that register.
lint_off -rule MULTIDRIVEN -file "*rtl/ctl/il_ctl_regs.sv" -match "*commit_count_q*"
