-f rtl/il_l1calo.f
-f rtl/il_l1calo_chk.f

dv/tb/tb_l1calo_if.sv
dv/tb/tb_case_pkg.sv
dv/tb/tb_env_pkg.sv
dv/tb/tb_l1calo.sv
