+define+IL_ACTIVITY
-f dv/tb/tb.f

dv/power/tb_activity_pkg.sv
dv/power/tb_activity_lnk_rx_link.sv
dv/power/tb_activity_lnk_rx.sv
dv/power/tb_activity_twr_cal_tower.sv
dv/power/tb_activity_twr_cal.sv
