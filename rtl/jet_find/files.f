rtl/jet_find/il_jet_find_recip_pkg.sv
rtl/jet_find/il_jet_find_pileup.sv
rtl/jet_find/il_jet_find.sv
