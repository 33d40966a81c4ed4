rtl/lib/il_ram_1p.sv
rtl/lib/il_ram_1r1w.sv
rtl/lib/il_clock_gate.sv
rtl/lib/il_lib_chk.sv
dv/unit/lib/tb_lib.sv
