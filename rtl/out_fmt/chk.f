rtl/out_fmt/il_out_fmt_chk.sv
