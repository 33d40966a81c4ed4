rtl/ctl/il_ctl_chk.sv
