rtl/ro_buf/il_ro_buf_chk.sv
