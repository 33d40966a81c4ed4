// formal property twins, bound into il_l1calo, il_ctl, il_ro_buf and il_mon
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
dv/formal/il_ctl_irq_prop.sv
dv/formal/il_ctl_irq_prop_bind.sv
dv/formal/il_reg_counter_prop.sv
dv/formal/il_ctl_counter_prop_bind.sv
dv/formal/il_ro_buf_counter_prop_bind.sv
dv/formal/il_ctl_counter_prop.sv
dv/formal/il_ctl_counter_prop_cause_bind.sv
dv/formal/il_ro_buf_counter_prop.sv
dv/formal/il_ro_buf_counter_prop_cause_bind.sv
dv/formal/il_mon_counter_prop.sv
dv/formal/il_mon_counter_prop_bind.sv
dv/formal/il_mon_selfcheck_prop.sv
dv/formal/il_mon_selfcheck_prop_bind.sv
dv/formal/il_mon_hot_prop.sv
dv/formal/il_mon_hot_prop_bind.sv
dv/formal/il_mon_prop.sv
dv/formal/il_mon_prop_bind.sv
