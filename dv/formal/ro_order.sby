# il_ro_buf at the reduced size. The bmc and small tasks leave every input free,
# and small sets DERAND_EVENTS to 1 so that the derandomizer fills within the
# bound. Their depths end before the first event with records is sent, so there
# the property is checked on window-error events and on drops. The records,
# contents and cover tasks set RECORDS, which gives the harness slots of nine
# cycles and a release on column in every slot that carries a crossing (see the
# Readout records section of doc/verification.rst). An accept at cycle 37 then
# sends its last record beat at cycle 73. contents compares the records of one
# slot chosen by the solver with its release, and cover checks only the last
# step. Every task is bounded. No unbounded engine was run on this harness, and
# abc bmc3 takes longer for every further cycle with events in flight. The cover
# runs on boolector, which reached both cover statements in 156 s where yices
# had not after 40 minutes.
#
# Each bounded task has its full depth (make formal) and its CI depth
# (FORMAL_DEPTH=ci). At 54 cycles records and contents end before the first
# record beat, so in CI records checks events without records and contents
# checks no record.
# il_ro_buf_clock_gate.sv replaces il_clock_gate, see there.
[tasks]
bmc
small
records
contents
cover

[options]
bmc: mode bmc
small: mode bmc
records: mode bmc
contents: mode bmc
cover: mode cover
cover: depth 74
cover: skip 73
--pycode-begin--
import os
ci = os.environ.get("FORMAL_DEPTH") == "ci"
for name, full, reduced in (("bmc", 17, 16), ("small", 18, 17), ("records", 74, 54),
                            ("contents", 74, 54)):
    if task == name:
        output(f"depth {reduced if ci else full}")
--pycode-end--

[engines]
bmc: abc bmc3
small: abc bmc3
records: abc bmc3
contents: abc bmc3
cover: smtbmc boolector

[script]
bmc: read_slang -f ro_order.f
small: read_slang -G DERAND_EVENTS=1 -f ro_order.f
records: read_slang -G DERAND_EVENTS=1 -G RECORDS=1 -f ro_order.f
contents: read_slang -G DERAND_EVENTS=1 -G RECORDS=1 -G CONTENTS=1 -f contents.f
cover: read_slang -G DERAND_EVENTS=1 -G RECORDS=1 -G CONTENTS=1 -f ro_order.f
prep -top il_ro_buf_harness

[files]
rtl
dv/formal/il_ro_buf_clock_gate.sv
dv/formal/il_ro_buf_harness.sv
dv/formal/il_ro_buf_record_prop.sv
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
il_ro_buf_record_prop.sv
il_ro_buf_harness.sv
il_ro_buf_prop.sv
il_ro_buf_prop_bind.sv
--top il_ro_buf_harness

[file contents.f]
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
il_ro_buf_record_prop.sv
il_ro_buf_harness.sv
--top il_ro_buf_harness
