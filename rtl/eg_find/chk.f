rtl/eg_find/il_eg_find_chk.sv
