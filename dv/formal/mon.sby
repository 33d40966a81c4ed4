# il_mon at the reduced size with free inputs, and il_ctl for IRQ_STATUS and
# irq. Every task is unbounded. The smtbmc tasks prove by k-induction, where
# the depth is the induction length and the base case runs from reset to the
# same depth. The unit task follows one link chosen by the solver. The hot task
# runs on bitwuzla, which proves it in seconds where yices took five minutes.
[tasks]
counters
selfcheck
hot
unit
irq

[options]
mode prove
counters: depth 6
hot: depth 12
unit: depth 8

[engines]
counters: smtbmc yices
hot: smtbmc bitwuzla
unit: smtbmc yices
selfcheck: abc pdr
irq: abc pdr

[script]
counters: read_slang -f mon.f il_mon_counter_prop.sv il_mon_counter_prop_bind.sv
selfcheck: read_slang -f mon.f il_mon_selfcheck_prop.sv il_mon_selfcheck_prop_bind.sv
hot: read_slang -f mon.f il_mon_hot_prop.sv il_mon_hot_prop_bind.sv
unit: read_slang -f mon.f il_mon_prop.sv probe_bind.sv
irq: read_slang -f irq.f
counters: prep -top il_mon_harness
selfcheck: prep -top il_mon_harness
hot: prep -top il_mon_harness
unit: prep -top il_mon_harness
irq: prep -top il_ctl_harness

[files]
rtl
dv/formal/il_ro_buf_clock_gate.sv
dv/formal/il_mon_harness.sv
dv/formal/il_mon_counter_prop.sv
dv/formal/il_mon_counter_prop_bind.sv
dv/formal/il_mon_selfcheck_prop.sv
dv/formal/il_mon_selfcheck_prop_bind.sv
dv/formal/il_mon_hot_prop.sv
dv/formal/il_mon_hot_prop_bind.sv
dv/formal/il_mon_prop.sv
dv/formal/il_apb_assume.sv
dv/formal/il_ctl_harness.sv
dv/formal/il_ctl_irq_prop.sv
dv/formal/il_ctl_irq_prop_bind.sv

[file mon.f]
--no-synthesis-define
rtl/il_pkg.sv
rtl/if/il_slot_if.sv
rtl/if/il_cfg_if.sv
rtl/if/il_col_if.sv
rtl/if/il_skew_if.sv
rtl/if/il_eg_if.sv
rtl/if/il_jet_if.sv
rtl/if/il_inject_if.sv
rtl/if/il_reg_if.sv
il_ro_buf_clock_gate.sv
rtl/lib/il_ram_1r1w.sv
-f rtl/mon/files.f
il_mon_harness.sv
--top il_mon_harness

[file irq.f]
--no-synthesis-define
rtl/il_pkg.sv
rtl/if/il_slot_if.sv
rtl/if/il_cfg_if.sv
rtl/if/il_reg_if.sv
-f rtl/ctl/files.f
il_apb_assume.sv
il_ctl_harness.sv
il_ctl_irq_prop.sv
il_ctl_irq_prop_bind.sv
--top il_ctl_harness

[file probe_bind.sv]
bind il_mon il_mon_prop #(
    .LINKS(LINKS),
    .PROBE(1'b1)
) u_mon_prop (
    .clk               (clk),
    .rst               (rst),
    .request           (bus.request),
    .write             (bus.write),
    .address           (bus.address),
    .write_data        (bus.write_data),
    .strobe            (bus.strobe),
    .ready             (bus.ready),
    .error             (bus.error),
    .read_data         (bus.read_data),
    .irq_event         (bus.irq_event),
    .running           (slot.running),
    .slot_start        (slot.slot_start),
    .test_pulse        (slot.test_pulse),
    .tag_valid         (slot.tag.valid),
    .column_valid      (column.valid),
    .column_group      (column.group),
    .column_status     (column.status),
    .column_skew       (link_skew.skew),
    .spy_write_enable  (spy_write_enable),
    .spy_write_address (spy_write_address),
    .link_released     (u_link.released),
    .link_status       (u_link.status),
    .link_skew         (u_link.skew),
    .crc_count         (u_link.crc_count),
    .bcid_count        (u_link.bcid_count),
    .down_count        (u_link.down_count),
    .spy_armed         (u_spy.armed),
    .spy_done          (u_spy.done),
    .spy_recording     (u_spy.recording),
    .spy_start_pending (u_spy.start_pending),
    .spy_trigger       (u_spy.trigger),
    .inject_enable     (u_inject.enable),
    .inject_mode       (u_inject.mode),
    .inject_enable_seen(u_inject.enable_seen),
    .inject_mode_seen  (u_inject.mode_seen),
    .inject_hold       (u_inject.hold)
);
