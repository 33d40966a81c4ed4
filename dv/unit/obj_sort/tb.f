dv/unit/obj_sort/tb.vlt
rtl/il_pkg.sv
rtl/if/il_eg_if.sv
rtl/if/il_jet_if.sv
rtl/if/il_pileup_if.sv
rtl/if/il_obj_if.sv
-f rtl/obj_sort/files.f
-f rtl/obj_sort/chk.f
dv/unit/obj_sort/tb_obj_sort_env.sv
dv/unit/obj_sort/tb_obj_sort.sv
