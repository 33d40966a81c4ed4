# The register counters of il_ctl and il_ro_buf, each with free inputs and
# resets. The ctl and ro_buf tasks are unbounded k-induction, where the depth
# is the induction length and the base case runs from reset to the same
# depth. In the ctl task each counter is also checked against its cause at the
# ports. The causes of the readout counters are bounded
# (ro_buf_causes), because the induction over the queues was not decided, and
# ro_buf_cover shows each cause within that bound.
[tasks]
ctl
ro_buf
ro_buf_causes
ro_buf_cover

[options]
ctl: mode prove
ro_buf: mode prove
ro_buf_causes: mode bmc
ro_buf_cover: mode cover
ctl: depth 8
ro_buf: depth 8
ro_buf_causes: depth 16
ro_buf_cover: depth 16

[engines]
ctl: smtbmc yices
ro_buf: smtbmc yices
ro_buf_causes: abc bmc3
ro_buf_cover: smtbmc yices

[script]
ctl: read_slang -f ctl.f
ro_buf: read_slang -G RESETS=1 -f ro_buf.f
ro_buf_causes: read_slang -G RESETS=1 -G DERAND_EVENTS=1 -f ro_buf_causes.f
ro_buf_cover: read_slang -G RESETS=1 -G DERAND_EVENTS=1 -f ro_buf_causes.f
ctl: prep -top il_ctl_harness
ro_buf: prep -top il_ro_buf_harness
ro_buf_causes: prep -top il_ro_buf_harness
ro_buf_cover: prep -top il_ro_buf_harness

[files]
rtl
dv/formal/il_apb_assume.sv
dv/formal/il_ctl_harness.sv
dv/formal/il_reg_counter_prop.sv
dv/formal/il_ctl_counter_prop_bind.sv
dv/formal/il_ctl_counter_prop.sv
dv/formal/il_ro_buf_clock_gate.sv
dv/formal/il_ro_buf_harness.sv
dv/formal/il_ro_buf_counter_prop_bind.sv
dv/formal/il_ro_buf_counter_prop.sv

[file ctl.f]
--no-synthesis-define
rtl/il_pkg.sv
rtl/if/il_slot_if.sv
rtl/if/il_cfg_if.sv
rtl/if/il_reg_if.sv
-f rtl/ctl/files.f
il_apb_assume.sv
il_ctl_harness.sv
il_reg_counter_prop.sv
il_ctl_counter_prop_bind.sv
il_ctl_counter_prop.sv
ctl_cause_bind.sv
--top il_ctl_harness

[file ro_buf.f]
--no-synthesis-define
rtl/il_pkg.sv
rtl/if/il_slot_if.sv
rtl/if/il_cfg_if.sv
rtl/if/il_col_if.sv
rtl/if/il_reg_if.sv
rtl/lib/il_ram_1p.sv
rtl/lib/il_ram_1r1w.sv
il_ro_buf_clock_gate.sv
-f rtl/ro_buf/files.f
il_ro_buf_harness.sv
il_reg_counter_prop.sv
il_ro_buf_counter_prop_bind.sv
--top il_ro_buf_harness

[file ro_buf_causes.f]
--no-synthesis-define
rtl/il_pkg.sv
rtl/if/il_slot_if.sv
rtl/if/il_cfg_if.sv
rtl/if/il_col_if.sv
rtl/if/il_reg_if.sv
rtl/lib/il_ram_1p.sv
rtl/lib/il_ram_1r1w.sv
il_ro_buf_clock_gate.sv
-f rtl/ro_buf/files.f
il_ro_buf_harness.sv
il_reg_counter_prop.sv
il_ro_buf_counter_prop_bind.sv
il_ro_buf_counter_prop.sv
ro_buf_cause_bind.sv
--top il_ro_buf_harness

[file ctl_cause_bind.sv]
bind il_ctl il_ctl_counter_prop u_counter_cause_prop (
    .clk               (clk),
    .rst               (rst),
    .fast_cmd          (fast_cmd),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .paddr             (paddr),
    .pwdata            (pwdata),
    .pstrb             (pstrb),
    .pready            (pready),
    .prdata            (prdata),
    .pslverr           (pslverr),
    .zero_ignored_count(u_regs.zero_ignored_count_q),
    .defer_count       (u_regs.defer_count_q),
    .commit_count      (u_regs.commit_count_q),
    .refused_count     (u_regs.refused_count_q),
    .unit_running      (u_slot.running),
    .unit_phase        (u_slot.phase_q),
    .unit_draining     (u_slot.draining_q),
    .unit_drain        (u_slot.drain_count_q),
    .unit_restart      (u_slot.restart_pending_q),
    .unit_stopped      (u_slot.stopped_q),
    .unit_fast_cmd     (u_slot.fast_cmd_q),
    .unit_request      (u_regs.commit_request_q),
    .unit_request_held (u_commit.request_held_q),
    .unit_deferred     (u_commit.deferred_q),
    .unit_gap          (u_commit.gap_q),
    .unit_zero_ignored (zero_ignored),
    .unit_defer        (defer),
    .unit_commit       (commit),
    .unit_refuse       (refuse)
);

[file ro_buf_cause_bind.sv]
bind il_ro_buf il_ro_buf_counter_prop #(
    .PIPE_DEPTH   (PIPE_DEPTH),
    .DERAND_EVENTS(DERAND_EVENTS)
) u_counter_cause_prop (
    .clk               (clk),
    .rst               (rst),
    .slot_start        (slot.slot_start),
    .tag_valid         (slot.tag.valid),
    .tag_epoch         (slot.tag.epoch),
    .accept            (slot.accept),
    .bank_latency      ({cfg.bank[1].readout_latency, cfg.bank[0].readout_latency}),
    .bank_window       ({cfg.bank[1].readout_window, cfg.bank[0].readout_window}),
    .request           (bus.request && bus.ready),
    .write             (bus.write),
    .address           (bus.address),
    .read_data         (bus.read_data),
    .error             (bus.error),
    .m_axis_tdata      (m_axis_tdata),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tready     (m_axis_tready),
    .m_axis_tlast      (m_axis_tlast),
    .throttle          (throttle),
    .accept_count      (u_regs.accept_count),
    .drop_count        (u_regs.drop_count),
    .window_error_count(u_regs.window_error_count),
    .throttle_count    (u_regs.throttle_count),
    .unit_carried      (u_accept.carried),
    .unit_error        (u_accept.pre_error),
    .unit_latency      (u_accept.pre_latency),
    .unit_window       (u_accept.pre_window),
    .unit_occupancy    (u_accept.occupancy),
    .unit_release      (u_accept.release_size_q),
    .unit_throttle_last(u_accept.throttle_last),
    .unit_out_in_event (u_zs.out_in_event),
    .unit_out_size     (u_zs.out_size),
    .unit_queue        (u_zs.queue),
    .unit_queue_head   (u_zs.queue_head),
    .unit_queue_tail   (u_zs.queue_tail),
    .unit_queue_count  (u_zs.queue_count),
    .unit_stage_valid  (u_zs.stage_valid),
    .unit_stage_word   (u_zs.stage_word),
    .unit_recording    (u_zs.state != 1'b0),
    .unit_record_window(u_zs.window),
    .unit_events       (u_event_queue.u_ram.mem),
    .unit_event_valid  (u_event_queue.valid),
    .unit_event_out    (u_event_queue.data),
    .unit_event_stored (u_event_queue.stored),
    .unit_event_read   (u_event_queue.read_pointer),
    .unit_event_write  (u_event_queue.write_pointer)
);
