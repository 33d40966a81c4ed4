rtl/twr_cal/il_twr_cal_class.sv
rtl/twr_cal/il_twr_cal_tower.sv
rtl/twr_cal/il_twr_cal.sv
