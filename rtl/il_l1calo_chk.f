// library
rtl/lib/il_lib_chk.sv

// units
-f rtl/ctl/chk.f
-f rtl/lnk_rx/chk.f
-f rtl/twr_cal/chk.f
-f rtl/eg_find/chk.f
-f rtl/jet_find/chk.f
-f rtl/esum/chk.f
-f rtl/obj_sort/chk.f
-f rtl/out_fmt/chk.f
-f rtl/ro_buf/chk.f
-f rtl/mon/chk.f

// formal properties, also run in simulation
-f dv/formal/props.f
