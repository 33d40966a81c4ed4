rtl/out_fmt/il_out_fmt.sv
