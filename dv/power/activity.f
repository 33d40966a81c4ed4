-f dv/tb/tb.f

dv/power/activity/tb_activity_count.sv
dv/power/activity/tb_esum_activity.sv
dv/power/activity/tb_jet_find_activity.sv
dv/power/activity/tb_mon_hot_activity.sv
