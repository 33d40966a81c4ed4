dv/unit/mon/tb.vlt
rtl/il_pkg.sv
rtl/if/il_slot_if.sv
rtl/if/il_cfg_if.sv
rtl/if/il_col_if.sv
rtl/if/il_skew_if.sv
rtl/if/il_eg_if.sv
rtl/if/il_jet_if.sv
rtl/if/il_inject_if.sv
rtl/if/il_reg_if.sv
rtl/lib/il_clock_gate.sv
rtl/lib/il_ram_1r1w.sv
rtl/lib/il_lib_chk.sv
-f rtl/mon/files.f
-f rtl/mon/chk.f
dv/unit/mon/tb_mon_pkg.sv
dv/unit/mon/tb_mon.sv
