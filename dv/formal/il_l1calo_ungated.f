// the design of rtl/il_l1calo.f with the ungated proof stand-in for il_clock_gate

// package
rtl/il_pkg.sv

// interfaces
rtl/if/il_cfg_if.sv
rtl/if/il_reg_if.sv
rtl/if/il_inject_if.sv
rtl/if/il_skew_if.sv
rtl/if/il_slot_if.sv
rtl/if/il_twr_if.sv
rtl/if/il_col_if.sv
rtl/if/il_eg_if.sv
rtl/if/il_jet_if.sv
rtl/if/il_pileup_if.sv
rtl/if/il_sum_if.sv
rtl/if/il_obj_if.sv

// library
rtl/lib/il_ram_1p.sv
rtl/lib/il_ram_1r1w.sv
il_ro_buf_clock_gate.sv

// units
-f rtl/ctl/files.f
-f rtl/lnk_rx/files.f
-f rtl/twr_cal/files.f
-f rtl/eg_find/files.f
-f rtl/jet_find/files.f
-f rtl/esum/files.f
-f rtl/obj_sort/files.f
-f rtl/out_fmt/files.f
-f rtl/ro_buf/files.f
-f rtl/mon/files.f

// top
rtl/il_l1calo.sv
