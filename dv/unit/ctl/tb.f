--timescale 1ns/1ps
lint/verilator.vlt
rtl/ctl/il_ctl.vlt
dv/unit/ctl/tb_ctl.vlt
rtl/il_pkg.sv
rtl/if/il_slot_if.sv
rtl/if/il_cfg_if.sv
rtl/if/il_reg_if.sv
-f rtl/ctl/files.f
-f rtl/ctl/chk.f
+incdir+dv/unit/ctl
dv/unit/ctl/tb_ctl_model.sv
dv/unit/ctl/tb_ctl.sv
