# run by scripts/mutants.py from a folder where gold is the repository and gate the mutated copy

[gold]
read_slang gold/rtl/il_pkg.sv gold/rtl/lnk_rx/il_lnk_rx_link.sv --top il_lnk_rx_link

[gate]
read_slang gate/rtl/il_pkg.sv gate/rtl/lnk_rx/il_lnk_rx_link.sv --top il_lnk_rx_link

# flip-flop outputs and ports are the only match points, and whole vectors are proven together,
# so that a unit gives tens of partitions instead of thousands
[script]
prep -top il_lnk_rx_link
select -set points t:*dff* %co1:+[Q] w:* %i x:* %u
rename -hide w:* @points %d

[collect *]
join *

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 2
