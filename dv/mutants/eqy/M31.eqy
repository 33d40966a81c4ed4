# run by scripts/mutants.py from a folder where gold is the repository and gate the mutated copy

[gold]
read_slang gold/rtl/il_pkg.sv gold/rtl/if/il_cfg_if.sv gold/rtl/if/il_twr_if.sv gold/rtl/if/il_jet_if.sv gold/rtl/if/il_pileup_if.sv gold/rtl/jet_find/il_jet_find_recip_pkg.sv gold/rtl/jet_find/il_jet_find_pileup.sv gold/rtl/jet_find/il_jet_find.sv gold/dv/mutants/eqy/il_jet_find_eqy.sv --top il_jet_find_eqy

[gate]
read_slang gate/rtl/il_pkg.sv gate/rtl/if/il_cfg_if.sv gate/rtl/if/il_twr_if.sv gate/rtl/if/il_jet_if.sv gate/rtl/if/il_pileup_if.sv gate/rtl/jet_find/il_jet_find_recip_pkg.sv gate/rtl/jet_find/il_jet_find_pileup.sv gate/rtl/jet_find/il_jet_find.sv gate/dv/mutants/eqy/il_jet_find_eqy.sv --top il_jet_find_eqy

# flip-flop outputs and ports are the only match points, and whole vectors are proven together,
# so that a unit gives tens of partitions instead of thousands
[script]
prep -top il_jet_find_eqy
# the reciprocal table is read as a ROM, which the solver takes only as logic
memory_map
# the table enable differs only in its reset value and is read only behind the timing chain,
# which reset clears, so neither is a match point and the proof follows both
select -set points t:*dff* %co1:+[Q] w:* %i x:* %u w:*u_pileup.table_enable %d w:*u_pileup.due %d
rename -hide w:* @points %d

[collect *]
join *

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 8
