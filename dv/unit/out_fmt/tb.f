rtl/il_pkg.sv
rtl/if/il_slot_if.sv
rtl/if/il_cfg_if.sv
rtl/if/il_col_if.sv
rtl/if/il_eg_if.sv
rtl/if/il_sum_if.sv
rtl/if/il_obj_if.sv
-f rtl/out_fmt/files.f
-f rtl/out_fmt/chk.f
dv/unit/out_fmt/tb_out_fmt.sv
