rtl/lnk_rx/il_lnk_rx_link_chk.sv
rtl/lnk_rx/il_lnk_rx_chk.sv
