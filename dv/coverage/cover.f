dv/coverage/il_ctl_cov.sv
dv/coverage/il_lnk_rx_cov.sv
dv/coverage/il_ro_buf_cov.sv
dv/coverage/il_mon_cov.sv
dv/coverage/il_l1calo_cov.sv
dv/coverage/il_l1calo_pileup_cov.sv
