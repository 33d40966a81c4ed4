# Ilish-L1Calo

Ilish-L1Calo is a level-1 calorimeter trigger ASIC written in SystemVerilog.
Every bunch crossing it takes 576 towers on 36 input links and, exactly 54
cycles (six crossings at 360 MHz) after the crossing's reference point, sends
the twelve highest isolated e/γ candidates, the eight highest jets, the ET sums,
the 64 region codes and the link bad flags of its 16 by 16 tower core on four
object links. It is configured over APB4 and timed by a 4-bit fast-command
port. The specification is `doc/interface.rst`.

```
 36 links ─► lnk_rx ─┬─► twr_cal ─┬─► eg_find ──┬─► obj_sort ─► out_fmt ─► 4 object links
                     │            ├─► jet_find ─┘                 ▲
                     │            └─► esum ───────────────────────┘
                     └─► ro_buf (not built) ─► AXI4-Stream
 fast commands, APB4 ─► ctl (slot timing, crossing counter, registers, shadow and commit) ─► every unit
 mon (not built): counters, hot towers, self-check comparator, spy buffer, pattern injection
```

## Features

- 36 input links with CRC-16 check, crossing-number check, skew of 0 to 8 words
  per link, alignment at crossing-zero, three buffers per link and a fixed
  release schedule; link masking; per-link status of every crossing.
- Tower calibration: exponent decode, per-row EM and HAD ET scale, saturation
  from code 0xFF, class coder with per-code electron or quiet mode, five band
  edges and six ratio cuts, link and geometry-mask overrides.
- Six e/γ threshold planes over the streamed class map with 4 by 4 templates,
  region E- and Q-flags, region codes, cluster ET and self-check mode.
- Jets from 2 by 2 super-tower sums with the asymmetric local maximum and 3 by 3
  window ET; ΣET, Ex and Ey from thresholded column sums.
- Folded bitonic selection of the 12 highest e/γ objects and 8 highest jets.
- Four object links with the crossing number plus six, status and CRC-16,
  leaving exactly 54 cycles after the crossing's reference point.
- Slot timing, crossing counter, fast commands, APB4 register file, shadow
  registers committed at a resync under a commit request, two configuration
  banks selected per crossing by its epoch, deferral of close commits, restart
  with drain.
- Full build (24 by 24 towers, six planes) and the reduced build (6 by 6 towers,
  halo 2, two planes) from the same RTL.

The readout (`ro_buf`: pipeline SRAM, accept windows, derandomizer, zero
suppression, AXI4-Stream) and monitoring (`mon`: counters, hot towers,
self-check comparator, spy buffer, pattern injection) units are specified but
not built. Their register ranges answer with `pslverr`, the stream and
`throttle` stay idle.

## Layout of the repository

| Folder | Content |
|---|---|
| `rtl/` | the design: `il_pkg.sv`, interfaces in `rtl/if/`, wrappers in `rtl/lib/`, one folder per unit, the top `il_l1calo.sv`, and the file lists `il_l1calo.f`, `il_l1calo_chk.f`, `build_full.f`, `build_formal.f` |
| `include/` | `il_l1calo_regs.h`, the register header for software |
| `dv/` | unit testbenches (`dv/unit/`), the top-level testbench (`dv/tb/`), the Python reference model (`dv/model/`), proofs (`dv/formal/`), the mutant table (`dv/mutants/`) |
| `syn/` | synthesis, timing and layout scripts |
| `doc/` | specification, design review, verification plan, model, build flow |

## Building and testing

The test command is `make ci`, which runs lint, the tests, elaboration and the
mutants of the units whose own tests pass. `.ci/run` installs what is missing
and calls it. The targets are described in `doc/build.rst`.

```
make lint      # Verilator -Wall and slang, full and reduced builds
make test      # unit and top-level tests (make test TESTS=top/physics for one)
make elab      # Yosys reads the design: no latch, loop, undriven or multiply driven net
make formal    # SymbiYosys proofs on the reduced build
make mutants   # every row of the mutant table
make synth     # full-size synthesis and timing on ASAP7
make pnr       # layout of the reduced build with the OpenROAD flow
```

## Measured results

| Figure | Target | Measured | Target of `make` |
|---|---|---|---|
| object frames bit-exact with the model, generated physics traffic | 2,000 crossings | 2,001 of 2,001 crossings exact | `make test TESTS=top/physics` |
| latency from t(N) to the output header | exactly 54 cycles | 54 (minimum and maximum over 2,001 frames) | `make test TESTS=top/physics` |
| output crossing number | input + 6 mod 4096 | 2,001 of 2,001 in physics, 4,167 of 4,167 across the 4095 to 0 wrap | `make test TESTS="top/physics top/wrap"` |
| full-size synthesis, ASAP7 RVT slow corner, before placement | no negative setup slack at 2.78 ns | 576,045 cells, 76,806 µm², worst setup slack +556.2 ps (il_out_fmt CRC), no negative slack | `make synth` |

Per unit, from the same `make synth` run (flip-flops include the
configuration banks in il_ctl and the link buffers in il_lnk_rx):

| Unit | Cells | Area (µm²) | Flip-flops | Worst slack (ps) |
|---|---|---|---|---|
| il_lnk_rx | 150,658 | 23,414 | 34,009 | +1,536.2 |
| il_twr_cal | 236,655 | 28,396 | 14,130 | +1,341.4 |
| il_eg_find | 46,836 | 6,108 | 5,579 | +1,850.1 |
| il_jet_find | 25,105 | 3,334 | 2,645 | +1,598.2 |
| il_esum | 19,774 | 2,328 | 673 | +1,181.0 |
| il_obj_sort | 46,394 | 5,862 | 4,641 | +1,593.8 |
| il_out_fmt | 29,775 | 4,345 | 5,239 | +556.2 |
| il_ctl | 20,715 | 3,006 | 4,138 | +1,015.6 |

## Known issues

Each line is a feature not yet built, a target not yet met or measured, or a
check that does not yet pass. Tests that fail are listed with their reasons in
`dv/known_failures.txt`.

- The readout unit (`ro_buf`) is not built. The AXI4-Stream master and
  `throttle` stay idle, the readout registers answer with `pslverr`, and the
  readout acceptance run (100,000 crossings with Poisson accepts) does not
  exist. Findings R7, R11 and R12 of the design review are therefore not
  covered.
- The monitoring unit (`mon`) is not built: no link error, rate or hot-tower
  counters, no self-check comparator, spy buffer or pattern injection, and its
  registers answer with `pslverr`. The link-error interrupt is raised by the top
  from the released link statuses. The link receivers' injection input is tied
  off. `LINK_STATUS` cannot report the skew yet, because the column stream does
  not carry it.
- Power is not measured. The ratio of power at 5% occupancy to power at full
  occupancy (target at most 40%) needs gate-level activity from 200-crossing
  netlist simulations, which do not exist yet. Holding still is expressed as
  load enables on the wide registers; no `il_clock_gate` is instantiated.
- Layout: the first `make pnr` run of the reduced build stopped in global
  routing with congestion (GRT-0116) after 32 minutes of routing. The flow now
  lets global routing end with overflow and leaves it to the detailed router,
  and that run has not finished yet, so no layout figure exists.
- `make synth` reports a hold slack of −4.4 ps with an ideal clock before hold
  repair. Hold is checked again after layout.
- The gate-level check (the synthesized netlist leaving reset from X in Icarus
  and passing one top-level test) has not been run.
- The mutant table holds 24 of its 30 rows: the shares of `ro_buf` and `mon`
  are drawn when those units land. Of the 24, four are proved equivalent by eqy
  and one (M09) is waived, because it only reads a buffer index that the
  receiver never selects.
- `make formal` (plane exclusivity, atomic commit, fixed latency, alignment
  never mixing crossings, on the reduced build) is not yet part of `make ci`.
  Most of the proofs are bounded (depths in `doc/verification.rst`), the CRC is
  left out of the alignment proof, and the readout ordering proof does not
  exist because the readout is not built.
- `make coverage` is not set up.
- Verilator is a two-state simulator, so the testbench's unknown-bit checks and
  the wrappers' X assertions cannot fire.
- No top-level test runs the reduced build. The unit testbenches of `lnk_rx`,
  `eg_find`, `jet_find`, `obj_sort`, `twr_cal` and `esum` run it.
- The cluster-ET priority between templates of one plane never decides in the
  random traffic run so far (no region was found with two templates of one
  plane assigning into it), so that rule is not exercised.
- `make ci` took 18 minutes against its ten-minute aim (`.ci/run` on this
  8-core machine with other jobs running): about 9 minutes for lint, test and
  elab, the rest for the 24 mutants, mostly in Verilator C++ builds.
