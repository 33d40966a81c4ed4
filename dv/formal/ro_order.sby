# Every input of il_ro_buf is free, at the reduced size, and the small task
# sets DERAND_EVENTS to 1 so that the derandomizer fills within the bound. Both
# tasks are bounded, because abc bmc3 takes over twice as long for every further
# cycle. An event with records is sent only after its window has been copied
# and loaded, which takes longer than these depths, so within them the property
# is checked on window-error events and on drops. il_ro_buf_clock_gate.sv replaces il_clock_gate, see there.
[tasks]
bmc
small

[options]
mode bmc
bmc: depth 17
small: depth 18

[engines]
abc bmc3

[script]
bmc: read_slang -f ro_order.f
small: read_slang -G DERAND_EVENTS=1 -f ro_order.f
prep -top il_ro_buf_harness

[files]
rtl
dv/formal/il_ro_buf_clock_gate.sv
dv/formal/il_ro_buf_harness.sv
dv/formal/il_ro_buf_prop.sv
dv/formal/il_ro_buf_prop_bind.sv

[file ro_order.f]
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
il_ro_buf_prop.sv
il_ro_buf_prop_bind.sv
--top il_ro_buf_harness
