rtl/twr_cal/il_twr_cal_tower_chk.sv
rtl/twr_cal/il_twr_cal_chk.sv
