lint/verilator.vlt
dv/unit/esum/tb.vlt
rtl/il_pkg.sv
rtl/if/il_cfg_if.sv
rtl/if/il_twr_if.sv
rtl/if/il_sum_if.sv
-f rtl/esum/files.f
-f rtl/esum/chk.f
dv/unit/esum/tb_esum.sv
