# Bounded proofs. Payload words 3 to 8 lie outside the reduced grid, so wide4
# repeats the check with COLS = 24 on il_ctl and il_lnk_rx alone. Each task has
# its full depth (make formal) and its CI depth (FORMAL_DEPTH=ci), because the
# three fixed links at 45 cycles do not fit the CI budget. 36 cycles go six
# cycles past the release of the first crossing at every skew, but do not
# reach the fourth crossing, which reuses the buffer of the first.
[tasks]
link0
link4
link8
any
wide4

[options]
mode bmc
--pycode-begin--
import os
ci = os.environ.get("FORMAL_DEPTH") == "ci"
for name, full, reduced in (("link0", 45, 36), ("link4", 45, 36), ("link8", 45, 36),
                            ("any", 30, 30), ("wide4", 36, 30)):
    if task == name:
        output(f"depth {reduced if ci else full}")
--pycode-end--

[engines]
abc bmc3

[script]
link0: read_slang -D WATCH_LINK=0 -D BIND_TARGET=il_l1calo -f lnk_rx_align.f --top il_l1calo_harness
link4: read_slang -D WATCH_LINK=4 -D BIND_TARGET=il_l1calo -f lnk_rx_align.f --top il_l1calo_harness
link8: read_slang -D WATCH_LINK=8 -D BIND_TARGET=il_l1calo -f lnk_rx_align.f --top il_l1calo_harness
any: read_slang -D WATCH_LINK=-1 -D BIND_TARGET=il_l1calo -f lnk_rx_align.f --top il_l1calo_harness
wide4: read_slang -D WATCH_LINK=4 -D BIND_TARGET=il_lnk_rx_harness -f lnk_rx_align.f --top il_lnk_rx_harness
link0: prep -top il_l1calo_harness
link4: prep -top il_l1calo_harness
link8: prep -top il_l1calo_harness
any: prep -top il_l1calo_harness
wide4: prep -top il_lnk_rx_harness

[files]
rtl
dv/formal/il_l1calo_ungated.f
dv/formal/il_ro_buf_clock_gate.sv
dv/formal/il_apb_assume.sv
dv/formal/il_l1calo_harness.sv
dv/formal/il_lnk_rx_harness.sv
dv/formal/il_slot_ref.sv
dv/formal/il_lnk_rx_prop_frame.sv
dv/formal/il_lnk_rx_prop.sv

[file lnk_rx_align.f]
--no-synthesis-define
-f il_l1calo_ungated.f
il_apb_assume.sv
il_l1calo_harness.sv
il_lnk_rx_harness.sv
il_slot_ref.sv
il_lnk_rx_prop_frame.sv
il_lnk_rx_prop.sv
watch_bind.sv

[file watch_bind.sv]
bind `BIND_TARGET il_lnk_rx_prop #(
    .ROWS      (ROWS),
    .COLS      (COLS),
    .WATCH     (1'b1),
    .WATCH_LINK(`WATCH_LINK),
    .CRC       (1'b0)
) u_lnk_rx_prop (
    .clk            (clk),
    .rst            (rst),
    .fast_cmd       (fast_cmd),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .pready         (pready),
    .link_data      (link_data),
    .link_valid     (link_valid),
    .link_sof       (link_sof),
    .slot_start     (slot.slot_start),
    .slot_valid     (slot.tag.valid),
    .slot_index_seen(slot.tag.slot),
    .slot_epoch     (slot.tag.epoch),
    .link_mask      ({cfg.bank[1].link_mask, cfg.bank[0].link_mask}),
    .inject_select  (inject.select),
    .column_valid   (column.valid),
    .column_group   (column.group),
    .column_crossing(column.tag.valid),
    .column_bcid    (column.tag.bcid),
    .column_slot    (column.tag.slot),
    .column_status  (column.status),
    .column_code    (column.code)
);
