rtl/ctl/il_ctl_pkg.sv
rtl/ctl/il_ctl_slot.sv
rtl/ctl/il_ctl_commit.sv
rtl/ctl/il_ctl_regs.sv
rtl/ctl/il_ctl_apb.sv
rtl/ctl/il_ctl.sv
