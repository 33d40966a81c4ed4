# abc pdr ran for 17 minutes on this property without converging, so the proof
# is bounded. 130 cycles reach a restart, its drain and the first frame after it.
[tasks]
bmc

[options]
mode bmc
depth 130

[engines]
abc bmc3

[script]
read_slang -f latency.f
prep -top il_l1calo_harness

[files]
rtl
dv/formal/il_l1calo_ungated.f
dv/formal/il_ro_buf_clock_gate.sv
dv/formal/il_apb_assume.sv
dv/formal/il_l1calo_harness.sv
dv/formal/il_slot_ref.sv
dv/formal/il_latency_prop.sv
dv/formal/il_latency_prop_bind.sv

[file latency.f]
--no-synthesis-define
-f il_l1calo_ungated.f
il_apb_assume.sv
il_l1calo_harness.sv
il_slot_ref.sv
il_latency_prop.sv
il_latency_prop_bind.sv
--top il_l1calo_harness
