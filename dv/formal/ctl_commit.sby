# The bmc task probes a bit chosen by the solver, to depth 36 in make formal and
# 24 in CI (FORMAL_DEPTH=ci). Each pdr task probes one fixed bit and is
# unbounded.
[tasks]
bmc
bit0 pdr
bit11 pdr
bit1086 pdr
bit1290 pdr
bit1291 pdr
bit1307 pdr
bit1327 pdr

[options]
bmc: mode bmc
pdr: mode prove
--pycode-begin--
import os
if task == "bmc":
    output("depth 24" if os.environ.get("FORMAL_DEPTH") == "ci" else "depth 36")
--pycode-end--

[engines]
bmc: abc bmc3
pdr: abc pdr

[script]
bmc: read_slang -D PROBE_BIT=-1 -f ctl_commit.f
bit0: read_slang -D PROBE_BIT=0 -f ctl_commit.f
bit11: read_slang -D PROBE_BIT=11 -f ctl_commit.f
bit1086: read_slang -D PROBE_BIT=1086 -f ctl_commit.f
bit1290: read_slang -D PROBE_BIT=1290 -f ctl_commit.f
bit1291: read_slang -D PROBE_BIT=1291 -f ctl_commit.f
bit1307: read_slang -D PROBE_BIT=1307 -f ctl_commit.f
bit1327: read_slang -D PROBE_BIT=1327 -f ctl_commit.f
prep -top il_ctl_harness

[files]
rtl
dv/formal/il_apb_assume.sv
dv/formal/il_ctl_harness.sv
dv/formal/il_ctl_prop.sv

[file ctl_commit.f]
--no-synthesis-define
rtl/il_pkg.sv
rtl/if/il_slot_if.sv
rtl/if/il_cfg_if.sv
rtl/if/il_reg_if.sv
-f rtl/ctl/files.f
il_apb_assume.sv
il_ctl_harness.sv
il_ctl_prop.sv
probe_bind.sv
--top il_ctl_harness

[file probe_bind.sv]
bind il_ctl il_ctl_prop #(
    .PROBE    (1'b1),
    .PROBE_BIT(`PROBE_BIT)
) u_ctl_prop (
    .clk       (clk),
    .rst       (rst),
    .psel      (psel),
    .penable   (penable),
    .pwrite    (pwrite),
    .paddr     (paddr),
    .pwdata    (pwdata),
    .pstrb     (pstrb),
    .pready    (pready),
    .running   (slot.running),
    .slot_start(slot.slot_start),
    .tag_valid (slot.tag.valid),
    .tag_epoch (slot.tag.epoch),
    .commit    (slot.commit),
    .bank      (cfg.bank),
    .shadow    (shadow)
);
