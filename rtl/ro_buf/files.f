rtl/ro_buf/il_ro_buf_pkg.sv
rtl/ro_buf/il_ro_buf_fifo.sv
rtl/ro_buf/il_ro_buf_regs.sv
rtl/ro_buf/il_ro_buf_accept.sv
rtl/ro_buf/il_ro_buf_pipe.sv
rtl/ro_buf/il_ro_buf_copy.sv
rtl/ro_buf/il_ro_buf_derand.sv
rtl/ro_buf/il_ro_buf_load.sv
rtl/ro_buf/il_ro_buf_zs.sv
rtl/ro_buf/il_ro_buf.sv
