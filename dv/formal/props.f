// formal property twins, bound into il_l1calo, il_ctl and il_ro_buf
dv/formal/il_slot_ref.sv
dv/formal/il_lnk_rx_prop_frame.sv
dv/formal/il_lnk_rx_prop.sv
dv/formal/il_lnk_rx_prop_bind.sv
dv/formal/il_latency_prop.sv
dv/formal/il_latency_prop_bind.sv
dv/formal/il_ctl_prop.sv
dv/formal/il_ctl_prop_bind.sv
dv/formal/il_ro_buf_prop.sv
dv/formal/il_ro_buf_prop_bind.sv
