// library
rtl/lib/il_lib_chk.sv
