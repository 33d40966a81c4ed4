# The register counters of il_ctl and il_ro_buf, each with free inputs. Both
# tasks are unbounded k-induction, where the depth is the induction length and
# the base case runs from reset to the same depth.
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
