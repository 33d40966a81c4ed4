# run by scripts/mutants.py from a folder where gold is the repository and gate the mutated copy
# The pipeline is read at a size with two banks of 256 rows of 16 bits, where the bank select
# is generated as in the full build. With one bank the mutated line does not elaborate. The RAM
# clock gate is replaced by the ungated stand-in of the proofs on both sides.

[gold]
read_slang gold/rtl/il_pkg.sv gold/rtl/if/il_col_if.sv gold/dv/formal/il_ro_buf_clock_gate.sv gold/rtl/lib/il_ram_1p.sv gold/rtl/ro_buf/il_ro_buf_pkg.sv gold/rtl/ro_buf/il_ro_buf_pipe.sv -G ROWS=6 -G COLS=6 -G HALO=2 -G PIPE_DEPTH=128 --allow-toplevel-iface-ports --top il_ro_buf_pipe

[gate]
read_slang gate/rtl/il_pkg.sv gate/rtl/if/il_col_if.sv gate/dv/formal/il_ro_buf_clock_gate.sv gate/rtl/lib/il_ram_1p.sv gate/rtl/ro_buf/il_ro_buf_pkg.sv gate/rtl/ro_buf/il_ro_buf_pipe.sv -G ROWS=6 -G COLS=6 -G HALO=2 -G PIPE_DEPTH=128 --allow-toplevel-iface-ports --top il_ro_buf_pipe

# flip-flop outputs and ports are the only match points, and whole vectors are proven together
[script]
prep -top il_ro_buf_pipe
select -set points t:*dff* %co1:+[Q] w:* %i x:* %u
rename -hide w:* @points %d

[collect *]
join *

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 2
