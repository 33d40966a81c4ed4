rtl/esum/il_esum_chk.sv
