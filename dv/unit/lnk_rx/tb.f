lint/verilator.vlt
dv/unit/lnk_rx/tb.vlt
rtl/il_pkg.sv
rtl/if/il_slot_if.sv
rtl/if/il_cfg_if.sv
rtl/if/il_inject_if.sv
rtl/if/il_col_if.sv
rtl/if/il_skew_if.sv
-f rtl/lnk_rx/files.f
-f rtl/lnk_rx/chk.f
dv/unit/lnk_rx/tb_lnk_rx_pkg.sv
dv/unit/lnk_rx/tb_lnk_rx.sv
