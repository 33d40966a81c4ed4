# run by scripts/mutants.py from a folder where gold is the repository and gate the mutated copy
# The extra loop pass reads the e/gamma list one past its last object. Both sides are read at
# the reduced size, where the loop bound and the list length are the same as in the full build.

[gold]
read_slang gold/rtl/il_pkg.sv gold/rtl/if/il_slot_if.sv gold/rtl/if/il_cfg_if.sv gold/rtl/if/il_col_if.sv gold/rtl/if/il_eg_if.sv gold/rtl/if/il_sum_if.sv gold/rtl/if/il_obj_if.sv gold/rtl/out_fmt/il_out_fmt.sv -G ROWS=6 -G HALO=2 --allow-toplevel-iface-ports --top il_out_fmt

[gate]
read_slang gate/rtl/il_pkg.sv gate/rtl/if/il_slot_if.sv gate/rtl/if/il_cfg_if.sv gate/rtl/if/il_col_if.sv gate/rtl/if/il_eg_if.sv gate/rtl/if/il_sum_if.sv gate/rtl/if/il_obj_if.sv gate/rtl/out_fmt/il_out_fmt.sv -G ROWS=6 -G HALO=2 --allow-toplevel-iface-ports --top il_out_fmt

# flip-flop outputs and ports are the only match points, and whole vectors are proven together
[script]
prep -top il_out_fmt
select -set points t:*dff* %co1:+[Q] w:* %i x:* %u
rename -hide w:* @points %d

[collect *]
join *

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 2
