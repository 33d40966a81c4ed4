# The register counters of il_ctl and il_ro_buf, each with free inputs. Both
# tasks are unbounded k-induction, where the depth is the induction length and
# the base case runs from reset to the same depth. In the ctl task each
# counter is also checked against its cause at the ports, and the restart
# write completing at t(0) is left out (see il_ctl_counter_prop).
[tasks]
ctl
ro_buf

[options]
mode prove
ctl: depth 8
ro_buf: depth 8

[engines]
smtbmc yices

[script]
ctl: read_slang -f ctl.f
ro_buf: read_slang -f ro_buf.f
ctl: prep -top il_ctl_harness
ro_buf: prep -top il_ro_buf_harness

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

[file ctl_cause_bind.sv]
bind il_ctl il_ctl_counter_prop #(
    .PROOF(1'b1)
) u_counter_cause_prop (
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
