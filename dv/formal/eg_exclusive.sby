# plane exclusivity of il_eg_find at ROWS = COLS = 6, HALO = 2, PLANES = 2, run from the
# repository root
#
# prove: abc pdr, an unbounded proof, so no depth applies
# cover: smtbmc with yices to depth 20, each plane flags a region in normal mode
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top eg_exclusive il_pkg.sv il_cfg_if.sv il_twr_if.sv il_eg_if.sv il_eg_find_template.sv il_eg_find_plane.sv il_eg_find_column.sv il_eg_find_region.sv il_eg_find.sv eg_exclusive.sv
prep -top eg_exclusive

[files]
rtl/il_pkg.sv
rtl/if/il_cfg_if.sv
rtl/if/il_twr_if.sv
rtl/if/il_eg_if.sv
rtl/eg_find/il_eg_find_template.sv
rtl/eg_find/il_eg_find_plane.sv
rtl/eg_find/il_eg_find_column.sv
rtl/eg_find/il_eg_find_region.sv
rtl/eg_find/il_eg_find.sv
dv/formal/eg_exclusive.sv
