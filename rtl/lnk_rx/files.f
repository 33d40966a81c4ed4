rtl/lnk_rx/il_lnk_rx_link.sv
rtl/lnk_rx/il_lnk_rx.sv
