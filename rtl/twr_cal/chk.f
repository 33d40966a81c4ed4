rtl/twr_cal/il_twr_cal_chk.sv
