# run by scripts/mutants.py from a folder where gold is the repository and gate the mutated copy

[gold]
read_slang gold/rtl/il_pkg.sv gold/rtl/if/il_eg_if.sv gold/rtl/if/il_jet_if.sv gold/rtl/if/il_pileup_if.sv gold/rtl/if/il_obj_if.sv gold/rtl/obj_sort/il_obj_sort_list.sv gold/rtl/obj_sort/il_obj_sort.sv gold/dv/mutants/eqy/il_obj_sort_eqy.sv --top il_obj_sort_eqy

[gate]
read_slang gate/rtl/il_pkg.sv gate/rtl/if/il_eg_if.sv gate/rtl/if/il_jet_if.sv gate/rtl/if/il_pileup_if.sv gate/rtl/if/il_obj_if.sv gate/rtl/obj_sort/il_obj_sort_list.sv gate/rtl/obj_sort/il_obj_sort.sv gate/dv/mutants/eqy/il_obj_sort_eqy.sv --top il_obj_sort_eqy

# flip-flop outputs and ports are the only match points, and whole vectors are proven together,
# so that a unit gives tens of partitions instead of thousands
[script]
prep -top il_obj_sort_eqy
select -set points t:*dff* %co1:+[Q] w:* %i x:* %u
rename -hide w:* @points %d

[collect *]
join *

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 2
