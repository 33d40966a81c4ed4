rtl/mon/il_mon_counter.sv
rtl/mon/il_mon_link.sv
rtl/mon/il_mon_rate.sv
rtl/mon/il_mon_hot.sv
rtl/mon/il_mon_spy.sv
rtl/mon/il_mon_inject.sv
rtl/mon/il_mon.sv
