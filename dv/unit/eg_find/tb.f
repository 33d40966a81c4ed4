// the unit builds in about a minute at -O0 against about four at the default -Os, and the
// run stays well under a minute
-CFLAGS -O0

// lint waivers
lint/verilator.vlt
rtl/eg_find/lint.vlt
dv/unit/eg_find/tb.vlt

// package and interfaces
rtl/il_pkg.sv
rtl/if/il_cfg_if.sv
rtl/if/il_twr_if.sv
rtl/if/il_eg_if.sv

// unit and checker
-f rtl/eg_find/files.f
-f rtl/eg_find/chk.f

// testbench
dv/unit/eg_find/tb_eg_find.sv
