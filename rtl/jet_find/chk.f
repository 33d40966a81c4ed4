rtl/jet_find/il_jet_find_chk.sv
