lint/verilator.vlt
dv/unit/twr_cal/tb.vlt
rtl/il_pkg.sv
rtl/if/il_cfg_if.sv
rtl/if/il_col_if.sv
rtl/if/il_twr_if.sv
-f rtl/twr_cal/files.f
-f rtl/twr_cal/chk.f
dv/unit/twr_cal/tb_twr_cal.sv
