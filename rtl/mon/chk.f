rtl/mon/il_mon_chk.sv
