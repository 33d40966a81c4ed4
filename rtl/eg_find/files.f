rtl/eg_find/il_eg_find_template.sv
rtl/eg_find/il_eg_find_plane.sv
rtl/eg_find/il_eg_find_column.sv
rtl/eg_find/il_eg_find_region.sv
rtl/eg_find/il_eg_find.sv
