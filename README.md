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

PLACEHOLDER_KNOWN
