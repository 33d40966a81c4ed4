lint/verilator.vlt
rtl/il_pkg.sv
rtl/if/il_slot_if.sv
rtl/if/il_cfg_if.sv
rtl/if/il_col_if.sv
rtl/if/il_reg_if.sv
rtl/lib/il_ram_1p.sv
rtl/lib/il_ram_1r1w.sv
rtl/lib/il_clock_gate.sv
-f rtl/ro_buf/files.f
-f rtl/ro_buf/chk.f
+incdir+dv/unit/ro_buf
dv/unit/ro_buf/tb_ro_buf.sv
