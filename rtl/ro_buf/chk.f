rtl/ro_buf/il_ro_buf_chk.sv
rtl/ro_buf/il_ro_buf_pipe_chk.sv
