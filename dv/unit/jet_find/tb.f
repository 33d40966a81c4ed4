dv/unit/jet_find/tb.vlt
rtl/il_pkg.sv
rtl/if/il_cfg_if.sv
rtl/if/il_twr_if.sv
rtl/if/il_jet_if.sv
rtl/if/il_pileup_if.sv
-f rtl/jet_find/files.f
-f rtl/jet_find/chk.f
dv/unit/jet_find/tb_jet_find_env.sv
dv/unit/jet_find/tb_jet_find.sv
