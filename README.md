# Ilish-L1Calo

Ilish-L1Calo is a level-1 calorimeter trigger ASIC written in SystemVerilog.
Every bunch crossing it takes 576 towers on 36 input links. Exactly 54 cycles
at 360 MHz (six crossings) after the crossing's reference point it sends the
twelve highest isolated e/γ candidates, the eight highest jets, the ET sums,
the 64 region codes and the link bad flags of its 16 by 16 tower core on four
object links. Accepted crossings are read out of a 512-crossing pipeline over
AXI4-Stream. The chip is configured over APB4 and timed by a 4-bit
fast-command port. The specification is `doc/interface.rst`.

Release 1.0 is the chip without pile-up subtraction. Its sign-off runs
(Measured results) were made on commit 7c7050a. Pile-up subtraction has been
added since, in il_jet_find, il_obj_sort, il_out_fmt and il_ctl, with the
masked link flags carried by il_twr_cal. On that RTL the chip ports of each
unit layout are timed at the board's delays and the clock is 2777 ps. `make
synth`, the CI and the layouts of all ten units (Layout) have been run again
on it. The other sign-off runs of release 1.0 have not (see Known issues).

```
 36 links ─► lnk_rx ─┬─► twr_cal ─┬─► eg_find ──┬─► obj_sort ─► out_fmt ─► 4 object links
      ▲              │            ├─► jet_find ─┘                 ▲
      │ pattern      │            └─► esum ───────────────────────┘
      │              └─► ro_buf (pipeline SRAM, windows, derandomizer, zero suppression) ─► AXI4-Stream, throttle
 fast commands, APB4 ─► ctl (slot timing, crossing counter, registers, shadow and commit) ─► every unit
 mon: link and rate counters, hot towers, self-check comparator, spy buffer, pattern injection
```

## Features

- Link receivers with CRC-16 and crossing checks, skews of 0 to 8 words,
  alignment at crossing-zero and link masking.
- Tower calibration with per-row EM and HAD scales and a class coder.
- Six e/γ threshold planes with 4 by 4 templates, region codes and cluster ET.
- Jets from 2 by 2 super-tower sums with the asymmetric local maximum, and
  ΣET, Ex and Ey from thresholded column sums.
- Pile-up subtraction: one estimate a crossing from the quiet super-towers of
  the whole grid, leaving out those of bad or masked links, with a minimum
  count and a fallback value, subtracted from the selected jets. P, Nq and the
  fallback flag are sent in every frame. It is off after reset, and while it
  is off every output is that of release 1.0.
- Folded bitonic selection of the 12 highest e/γ objects and 8 highest jets.
- Readout with accept windows of 1 to 3 crossings, a 64-crossing
  derandomizer, zero suppression and throttle.
- Monitoring counters and rates, hot-tower detection, a self-check comparator,
  a spy buffer and test-pattern injection.
- Shadow registers committed at a resync into two configuration banks
  selected per crossing, restart with drain and one interrupt line.
- Clock gates inserted by synthesis from the load enables, and SRAM clocks
  gated on access.
- A full build (24 by 24 towers, six planes) and a reduced build (6 by 6
  towers, two planes, four-crossing pipeline) from the same RTL.

## Repository

| Folder | Content |
|---|---|
| `rtl/` | the design, one folder per unit, the top `il_l1calo.sv` and the file lists |
| `include/` | `il_l1calo_regs.h`, the register header for software |
| `dv/` | unit testbenches (`dv/unit/`), the top-level testbench (`dv/tb/`), the Python reference model (`dv/model/`), proofs (`dv/formal/`), cover points (`dv/coverage/`), the mutant table (`dv/mutants/`), gate-level and power replays (`dv/gate/`, `dv/power/`) and the failing tests (`dv/known_failures.txt`) |
| `syn/` | synthesis, timing, power and layout scripts, described in `syn/README.rst` |
| `doc/` | specification, design review, verification plan, model, unit notes and build flow |

## Building and testing

The test command is `make ci`. It runs lint, elaboration and the proofs beside
the tests, the coverage report made from their data, and the mutants of the
units whose own tests pass. `.ci/run` installs what is missing and calls it.
The targets are described in `doc/build.rst`.

```
make lint          # Verilator -Wall and slang, full and reduced builds
make test          # unit and top-level tests (make test TESTS=top/physics for one)
make elab          # Yosys reads the design: no latch, loop, undriven or multiply driven net
make formal        # SymbiYosys proofs on the reduced build
make mutants       # every row of the mutant table
make readout-full  # the two readout acceptance tests at 100,000 crossings
make coverage      # line, branch and cover-point coverage of the RTL
make synth         # full-size synthesis and timing on ASAP7
make power         # gate-level activity at 5% and full occupancy, OpenSTA power
make activity      # power_low on the RTL, flip-flops loaded per cycle in il_lnk_rx and il_twr_cal
make gate          # the netlist from X and from random start values in Icarus, replaying smoke against the RTL
make pnr           # layout of the reduced build or of one unit (BLOCK=il_<unit>)
```

## Measured results

| Figure | Target | Measured | Measured by | Sources |
|---|---|---|---|---|
| object frames bit-exact with the model, generated physics traffic | 2,000 crossings | 2,001 of 2,001 crossings exact | `make test TESTS=top/physics` | CI run of commit 7c7050a |
| latency from t(N) to the output header | exactly 54 cycles | 54, minimum and maximum over 2,001 frames | `make test TESTS=top/physics` | CI run of commit 7c7050a |
| object frames bit-exact with the model, physics traffic on a uniform pile-up background at two levels, subtraction enabled | 2,000 crossings | 2,001 of 2,001 crossings exact, latency 54 and output crossing number input + 6 on all 2,001 frames, Nq 32 to 136, P 36 to 205, 23 crossings on the fallback | `make test TESTS=top/physics_pileup` | CI run of commit cc14340 |
| the CI of the pile-up subtraction RTL on 8 cores, fresh clone, empty `HOME` | 30 minutes | 855 s (14.3 minutes), passed, 160 tests with none failing, 30 proofs at their CI depths, 35 mutants (27 killed, 7 proved equivalent by eqy, M09 waived), coverage 97.8% of lines, 98.5% of branches, 35 of 35 cover points, 5,767 s of processor time, beside OpenSTA runs on two routed units | `.ci/run` (`make ci`) | commit 0a5a510 |
| output crossing number | input + 6 mod 4096 | 2,001 of 2,001 in physics, 4,167 of 4,167 across the 4095 to 0 wrap | `make test TESTS="top/physics top/wrap"` | CI run of commit 7c7050a |
| readout at one Poisson accept per 40 crossings, at least three apart, W 1 to 3, physics occupancy, random backpressure | 100,000 crossings, no record lost or duplicated, every record as the model | 2,498 of 2,498 events and 4,763 records exact, none lost, duplicated or dropped, 100,001 object frames exact | `make readout-full` | commit 7c7050a |
| throttle in that run | under 1% of crossings | 0 of 100,007 slots (0.000%) | `make readout-full` | commit 7c7050a |
| the same at full occupancy with accepts that ignore throttle | nothing lost | 2,491 of 2,491 events and 4,754 records exact, none dropped, throttle 0.000% | `make readout-full` | commit 7c7050a |
| link faults (CRC errors, crossing mismatches, skews of 0 to 8 words, a link that drops and returns) | statuses, counters, `LINK_STATUS` and the interrupt as the model | 205 of 205 frames exact, 741 register accesses and 5 interrupt checks as the model | `make test TESTS=top/monitor_links` | CI run of commit 7c7050a |
| link realignment at crossing-zeros (a stray header before the frame, a missing word, frames moving later and earlier, a missed crossing-zero, `link_sof` on a payload word) | bad flags, statuses and counters as the model | 81 of 81 frames exact, 200 register accesses as the model, both builds passed | `make test TESTS="top/link_realign top_reduced/link_realign"` | CI run of commit 7c7050a |
| the six monitoring tests | every frame and register read as the model | 997 of 997 frames exact, 7,470 register accesses as the model, at most 2 wait states, each within the bounds of its range | `make test TESTS="top/monitor_links top/monitor_hot top/monitor_selfcheck top/monitor_spy top/monitor_inject top/monitor_reset"` | CI run of commit 7c7050a |
| a working day at once (occupancy shifts, retunes, link faults, accepts with backpressure, monitoring, a restart) | every frame, event, read and `irq` check as the model | 4,000 of 4,000 frames exact, 101 events and 168 records exact, 3,018 register accesses, 474 `irq` checks | `make test TESTS=top/soak` | CI run of commit 7c7050a |
| RTL coverage of all tests | 90% of lines and branches, every cover point | 97.7% of lines, 98.5% of branches, 31 of 31 cover points, from the 137 simulation tests of 139 (the other two are model checks) | `make ci`, coverage phase | CI run of commit 7c7050a |
| mutants | each killed, proved equivalent or waived, at most two waived | 30 rows: 24 killed, 5 proved equivalent by eqy, M09 waived (M03 keeps its waiver for other seeds) | `make ci`, mutants phase | CI run of commit 7c7050a |
| CI wall time on 8 cores, fresh clone, empty `HOME` | 30 minutes | 406 s (6.8 minutes), passed, 139 tests with none failing, 27 proofs at their CI depths, 30 mutants, empty compiler cache, 4 proof and 6 simulation jobs, beside `make power`: lint 141 s, elab 101 s, test 218 s, coverage 1 s, mutants 187 s, formal 394 s, 2,919 s of processor time | `.ci/run` (`make ci`) | commit 7c7050a |
| CI wall time on 2 cores (`taskset -c 0,1`), fresh clone, empty `HOME` | 90 minutes | 1,395 s (23.3 minutes), passed, 139 tests with none failing, 27 proofs at their CI depths, 30 mutants, empty compiler cache, beside layouts and syntheses on the other cores: lint 235 s, elab 175 s, test 784 s, coverage 1 s, mutants 556 s, formal 1,395 s, 2,757 s of processor time | `.ci/run` (`make ci`) | commit 7c7050a |
| CI disk peak on a fresh clone with 2 simulation jobs and 1 proof job | within the 5 GiB that `.ci/run` checks for | 1.25 GiB in the repository, 0.65 GiB of it compiler cache | `make ci` | recorded in 83fa841 |
| power at 5% non-quiet towers over power at full occupancy, slow corner, 200-crossing gate-level runs | at most 40% | 39.0% (17.805 mW over 45.646 mW), 1,800 cycles of each test equal to the RTL, 42 SRAM macros take 6.85 and 7.61 mW (5.41 mW leakage in both), 2,666 s | `make power` | netlist of commit 7c7050a |
| netlist from X in Icarus, `smoke` replayed against the RTL, 8-cycle and 1-cycle reset | every control output known after reset, one top-level test passed | passed: 531 of 531 cycles after reset equal to the RTL in both, no unknown control output and no unknown data under its valid | `make gate` | netlist of commit 7c7050a |
| the same from random start values, seeds 1 and 2 | outputs equal to the RTL in every cycle after reset | passed: 531 of 531 cycles after reset equal to the RTL in each of the four replays, six replays in 501 s | `make gate` | netlist of commit 7c7050a |
| full-size synthesis, ASAP7 RVT slow corner, before placement | no negative setup slack at 360 MHz (2777 ps), no `check_setup` problem | passed: 728,813 cells, 212,339 µm² with 42 SRAM macros, worst setup slack +249.3 ps (`rst` to `pready`), +763.4 ps from `rst` to a register, +612.9 ps in the worst unit (il_out_fmt), no `check_setup` problem, 4,627 clock gates with 125,625 of 126,416 flip-flops behind one, every array above 4,096 bits in a macro, 1,413 s of Yosys | `make synth` | commit 24f0e1d |
| layout of every unit from its `make synth` netlist, ASAP7, WC and BC corners, 2777 ps, chip ports at the board's delays | every net routed, no router DRC violation, no negative setup or hold slack | all ten units passed, see Layout below | `make pnr BLOCK=il_<unit>` | commit c0399a0 |
| proofs at their full depths (`FORMAL_DEPTH=full`) | every task passes at its stated depth | 27 of 27 passed, two at once, 762 s wall, 1,499 s of processor time | `make formal` | commit 7c7050a |
| reduced-build synthesis, ASAP7 RVT slow corner, before placement | no negative setup slack, no `check_setup` problem | passed: 178,167 cells, 27,875.9 µm² with 4 SRAM macros, worst setup slack +241.9 ps (`rst` to `pready`), +592.1 ps in the worst unit (il_out_fmt), no `check_setup` problem, 223 s of Yosys | `make synth BLOCK=reduced` | commit 0ce8861 |

Per unit, the `make synth` run of commit 24f0e1d gave the figures below. The flip-flops include the
configuration banks in il_ctl and the link buffers in il_lnk_rx. The worst
slack of a unit includes the paths from `rst` to its registers.

| Unit | Cells | Area (µm²) | Flip-flops | Clock gates | Flip-flops behind a gate | Worst slack (ps) |
|---|---|---|---|---|---|---|
| il_lnk_rx | 92,801 | 19,084 | 35,196 | 1,273 | 34,754 | +1,210.1 |
| il_twr_cal | 218,279 | 26,447 | 13,319 | 328 | 13,305 | +1,237.1 |
| il_eg_find | 40,538 | 5,547 | 5,579 | 271 | 5,567 | +1,238.2 |
| il_jet_find | 29,793 | 4,266 | 3,634 | 221 | 3,587 | +1,284.5 |
| il_esum | 20,359 | 2,398 | 746 | 15 | 738 | +1,271.0 |
| il_obj_sort | 45,091 | 5,758 | 4,942 | 186 | 4,875 | +1,222.9 |
| il_out_fmt | 24,193 | 3,978 | 5,439 | 194 | 5,414 | +612.9 |
| il_ro_buf | 134,145 | 125,092 | 34,008 | 467 | 33,913 | +1,244.2 |
| il_mon | 113,647 | 17,656 | 19,303 | 1,588 | 19,251 | +763.4 |
| il_ctl | 9,967 | 2,114 | 4,250 | 84 | 4,221 | +922.5 |

The il_ro_buf area contains its 38 SRAM macros and the il_mon area its 4.

### Layout

Each unit is laid out alone by `make pnr BLOCK=il_<unit>` from the netlist of
its own `make synth` at the size given, with one config and SDC
(`syn/config.mk`, `syn/constraints.sdc`). A unit port that is a chip port has
the board's delays at the clock input, and a port between units has its
delays at the clock of one of the unit's registers (`syn/README.rst`, Timing
constraints). Hold is repaired with the platform's hold buffers. Units well
above 40,000 cells at full size are laid out at a named smaller size that
keeps every pipeline stage, while il_obj_sort and il_eg_find go through
whole. Every layout below was made on commit c0399a0, whose layout sources
differ from those of the present commit only in comments and in a check of
the port lists that applies to `il_l1calo`. il_eg_find ran
whole on 5 cores. The others ran to global routing on 3 cores and were routed
on 6, one detailed routing at a time (`PNR_STAGE=grt`, then `PNR_RESUME=1`),
and il_out_fmt and il_mon shared the machine with `make ci`. Slack is in ps,
at the WC and BC corners.

| Unit | Size | Cells | Die (µm) | Utilization | Nets routed | DRC | Setup WC / BC | Hold WC / BC | Run time | Memory, cores |
|---|---|---|---|---|---|---|---|---|---|---|
| il_ctl | full | 19,107 | 90 | 41.9% | 19,096 of 19,096 | 0 | +16.1 / +336.0 | +54.4 / +39.9 | 25 min | 8.1 GB, 3 and 6 |
| il_esum | full | 21,998 | 156 | 11.1% | 23,538 of 23,538 | 0 | +17.0 / +908.0 | +88.5 / +23.1 | 24 min | 12.6 GB, 3 and 6 |
| il_ro_buf | `ROWS=6 COLS=6 HALO=1 PIPE_DEPTH=512 DERAND_EVENTS=16`, 11 SRAM macros | 38,893 | 240 | 63.0% | 39,553 of 39,553 | 0 | +62.0 / +888.3 | +58.8 / +4.3 | 63 min | 18.9 GB, 3 and 6 |
| il_out_fmt | full, density 0.45 | 25,454 | 154 | 18.6% | 26,207 of 26,207 | 0 | +331.2 / +1,078.8 | +50.8 / +37.4 | 48 min | 11.2 GB, 3 and 6 |
| il_jet_find | full | 32,986 | 161 | 18.8% | 34,262 of 34,262 | 0 | +44.0 / +853.6 | +81.7 / +15.4 | 29 min | 14.6 GB, 3 and 6 |
| il_obj_sort | full | 44,554 | 125 | 39.9% | 44,971 of 44,971 | 0 | +210.6 / +1,002.3 | +86.5 / +28.8 | 37 min | 14.2 GB, 3 and 6 |
| il_lnk_rx | `ROWS=6 COLS=6` | 15,658 | 172 | 8.9% | 16,277 of 16,277 | 0 | +122.2 / +368.6 | +82.3 / +29.9 | 27 min | 12.8 GB, 3 and 6 |
| il_mon | `ROWS=6 COLS=6 HALO=2 PLANES=2`, 4 SRAM macros, density 0.35 | 26,272 | 191 | 13.9% | 27,030 of 27,030 | 0 | +286.1 / +990.9 | +94.0 / +24.9 | 49 min | 13.4 GB, 3 and 6 |
| il_eg_find | full, density 0.35 | 43,768 | 160 | 24.8% | 44,663 of 44,663 | 0 | +217.6 / +989.6 | +42.4 / +9.1 | 38 min | 17.3 GB, 5 |
| il_twr_cal | `ROWS=4 COLS=4 HALO=1` | 40,589 | 194 | 13.5% | 41,403 of 41,403 | 0 | +160.9 / +942.6 | +61.9 / +40.8 | 33 min | 19.9 GB, 3 and 6 |

il_ctl passed with its 2,655 configuration outputs and its APB4 fields that
pass from the board to il_mon and il_ro_buf, each of which needs hold buffers
at its port, so 5,827 hold buffers were added after the clock tree. il_lnk_rx,
il_mon and il_ro_buf are laid out at the reduced build's rows and columns,
il_ro_buf with a halo of one tower so that its arrays reach the SRAM macros.
il_twr_cal has 55,661 cells at the reduced build's size (`make synth
BLOCK=reduced`, commit 24f0e1d) and is laid out at four rows, the fewest that
keep a halo, with all 12 towers' stages, multipliers and class coders.

## Known issues

Each entry is a target not met or not measured, or a part that is missing,
untested or weak, with its reason. Failing tests are listed in
`dv/known_failures.txt`. The limits of the tests are given in full in
`doc/verification.rst`, section Limits of the tests.

- A jet beside a bad or masked link gets the full pile-up estimate P, though
  its window has fewer live super-towers, so its ET lacks the energy of the
  dead towers and is still reduced by all of P. A correction per window would
  reorder the jets after they are selected, and sorting after the estimate
  does not fit the 54 cycles. Such a jet carries the excluded flag (bit 26 of
  its word), and the specification (Pile-up subtraction) states the effect.
- Not every sign-off run has been made on the pile-up subtraction RTL. `make
  power`, `make gate`, `make formal` at full depth, `make readout-full` and
  the two-core CI are those of release 1.0 in Measured results, on the
  netlist or commit 7c7050a, whose synthesis was timed and whose netlist was
  replayed at 2780 ps. The three
  `ctl_commit` proof tasks of the pile-up settings have run at their CI depth
  only.
- The pile-up estimator of il_jet_find forms the super-tower sums of the whole
  grid, and its held towers, apart from those of the jet window, which keeps
  only the core and one halo ring. This duplicates the adders of the kept rows
  and is most of the growth of il_jet_find from 19,857 cells (`make synth`,
  commit 7c7050a) to 29,793 (`make synth`, commit 24f0e1d). Sharing them was
  not tried.
- il_obj_sort matches a pile-up estimate to its crossing by slot index alone,
  and a crossing whose estimate is missing is reported without subtraction.
  No assertion requires an estimate at every pair, because the unit testbench
  also runs crossings without one. In the chip il_jet_find sends one estimate
  for every crossing.
- The CI of the pile-up subtraction RTL has not been timed alone. On 8 cores
  it took 855 s and 5,767 s of processor time on commit 0a5a510 beside
  OpenSTA runs, against 406 s and 2,919 s for commit 7c7050a. The proofs
  took 852 s of it, and the suite grew by 21 tests, 3 proof tasks and 5
  mutants.
- The CI disk peak was measured once, on commit 83fa841 with 1 proof job and
  2 simulation jobs, and gave 1.25 GiB in the repository (`make ci`). The
  suite has grown since from 55 to 112 top-level tests, runs with more jobs
  have not been measured, and the share of /tmp taken by CI could not be told
  apart from other work.
- No layout of the whole chip is made. A chip port is timed in its unit's
  layout from the unit's clock input, so the clock distribution above the
  unit, the wire from the pin to the unit and the skew between units are left
  out. The chip-level reset net is laid out and timed by no run. `make synth`
  leaves it +249.3 ps to `pready` and +763.4 ps to the registers, before its
  wires and without the hold buffers that the layouts put on `rst`. In the
  routed il_ctl of `make pnr BLOCK=il_ctl` (commit c0399a0), timed again with
  OpenSTA on its final database, the path from `rst` to `pready`
  has +50.4 ps at WC, because three hold buffers that the board's minimum
  delay asks for at the registers sit on `rst` ahead of the branch to
  `pready`, so the net from the pin to il_ctl may take at most that.
- A unit layout takes 8.1 to 19.9 GB (`make pnr`, commit c0399a0), il_twr_cal
  and il_ro_buf the most, so only one detailed routing runs at a time on a
  24 GB machine, and il_twr_cal leaves little for anything beside it.
- il_twr_cal is laid out at four rows, where `make synth BLOCK=il_twr_cal`
  gives 40,570 cells (commit c0399a0), 1.4% above 40,000, because its cells
  grow by about 3,100 a tower and two rows would leave no halo.
- The unit port minimums assume at most 20 ps of clock skew between a unit
  register and the register it meets in the neighbouring unit, which no layout
  of the whole chip checks. Hold is repaired with 50 ps to spare on top of
  them and of the board's minimums, which took 5,827 hold buffers after the
  clock tree of il_ctl, for its 2,655 configuration outputs and the APB4
  fields that pass through it.
- The delays of a port between units count from the clock pin of the unit's
  first register by name, which may sit behind a clock gate or behind delay
  buffers of the clock tree, and no run of the flow reports how far its clock
  arrival is from that of the registers at the unit's ports. In the routed
  il_eg_find (`make pnr BLOCK=il_eg_find`, commit c0399a0), timed again with
  OpenSTA on its final database, that register (`_68993_`) is clocked at
  245 ps at BC, 39 ps after the register that drives `region.cluster_et[1]`,
  the output with the unit's worst hold slack (+9.1 ps). A register of the
  neighbouring unit clocked later than `_68993_` by more than the 20 ps
  allowed takes that slack away.
- Hold is repaired with the platform's hold buffers (HB1xp67 to HB4xp67),
  which its configuration leaves out with the other fractional cells to ease
  congestion. With BUFx2 alone the repair of il_ctl after the clock tree
  passed its limit of one new buffer per cell and stopped (RSZ-0060). The
  layouts of commit c0399a0 route them without a DRC violation.
- Power meets its limit with little margin. `make power` on the netlist of
  commit 7c7050a gives 39.0% against the 40% limit (17.805 mW over
  45.646 mW). The 42 SRAM macros add 5.41 mW of leakage to both tests, 30% of
  the figure at 5% occupancy, and that leakage comes from the placeholder
  Liberty files, which give every macro kind the same 128.9 µW.
- The RAM macro mapping has no check of its own. It is simulated only as part
  of the whole netlist, in the `smoke` replays of `make gate` and the two tests
  of `make power`, so only their macro accesses are compared with the RTL.
- The Liberty files of the RAM macros are placeholders at the typical corner
  only, which are used at both layout corners. `fakeram7_2048x39` has the
  timing and leakage of the small side macro `fakeram7_256x34`. The platform
  states neither the read of a register file row written in the same cycle nor
  the polarity of `wmask_in`, so the mapping assumes the old word and that a
  set mask bit writes its bit.
- Some flip-flops have no clock gate, because they change in most cycles or
  share their enable with fewer than eight flip-flops, the smallest group that
  synthesis gates. `make synth` on commit 24f0e1d leaves 791 of the 126,416
  flip-flops ungated, of which 442 are in il_lnk_rx, 95 in il_ro_buf, 67 in
  il_obj_sort, 52 in il_mon, 47 in il_jet_find, 29 in il_ctl, 25 in il_out_fmt
  and 34 in the other three units.
- The input word of a link masked in only one bank still loads at phase 8,
  because the bank of the next slot is not known there. Skipping the word of a
  masked receiver relies on il_ctl never writing the bank of the running
  epoch. The unit checker assertion `skipped_word_unused` checks the skip in
  simulation only, because no proof reads the unit checkers. On the il_ctl
  side, `bank_quiet_in_flight` of `ctl_commit` is proved for four fixed bits of
  the settings and to 36 cycles for a bit chosen by the solver (`make
  formal`).
- Gap-free sending inside a readout event rests on the 12-beat start margin of
  the output queue of il_ro_buf_zs, not on construction. The specification
  does not require it.
- `make gate` replays `smoke` only, and the clock-gate latches get no random
  start value, because they are open and follow their enables when the values
  are drawn.
- Some flip-flops hold one value in every crossing, and synthesis turns them
  into constants only where it can tell. In the reduced build it keeps
  `payload_crc[49]`, `[60]` and `[61]` of il_out_fmt, which are the same in
  all 19,962 frames of the reduced tests, and `load_local_rank[0]` and `[3]`
  of il_ro_buf (`make synth BLOCK=reduced`). Bits 15 to 21 of the il_esum ΣET
  accumulator in the reduced build, and bit 21 at full size, can never be set,
  because the accumulator has the 22 bits that the specification (Energy sums)
  gives ΣET, where 256 towers need 21.
- Two mutants are waived, the most allowed. M09 only reads buffer 3 of a link,
  which the receiver never selects, and its eqy proof fails only there. M03
  reads one past the e/γ list, which synthesis leaves undefined, so eqy fails.
  `unit/out_fmt` kills M03 only where the value that Verilator draws for that
  read has its valid bit set, which is so at seeds 1 and 4 and not at seeds 2,
  3, 5 and 6 (`make test TESTS=unit/out_fmt SEED=<seed>` on a copy with M03
  applied).
- The unknown-bit checks and X assertions cannot fire, because Verilator is a
  two-state simulator. See Limits of the tests.
- CI runs nine bounded proof tasks below their full depth to fit its budget.
  These are `ctl_commit` `bmc`, `lnk_rx_align` `link0`, `link4`, `link8` and
  `wide4`, and `ro_order` `bmc`, `small`, `records` and `contents`. At the CI
  depth of 54 cycles no proof checks a record beat. `make formal` runs every
  task at its full depth. See Limits of the tests.
- `ro_order` proves events with records only to 74 cycles, up to the first
  complete event at cycle 73, and only in a narrower environment than the
  specification (L = 4, windows of one slot, slots of nine cycles, ready
  changing only at slot starts, no register access). A deeper run is out of
  reach, and an induction needs helper invariants on the queues that are not
  written. Windows of two and three slots, later events and the full build
  are checked in simulation only, and no cover reaches a lost record. See
  Limits of the tests.
- Several other proofs are bounded. These are the alignment proof (30 to 45
  cycles), the latency proof (130 cycles), the commit proof of a bit chosen by
  the solver (36 cycles) and the readout counter causes (16 cycles). The
  alignment proof leaves the CRC and the links selected for injection out. The
  induction helpers of `mon` `counters`, `hot` and `unit` and of `counters`
  `ctl` compare with the unit's own registers, so they follow its state
  encoding. `SPY_DATA`, the pattern rows, the injection selection, the rates
  and `OCCUPANCY` have no proof, and the proofs replace the clock gates of the
  RAM wrappers and of the il_mon banks with an ungated stand-in. See Limits of
  the tests.
- Counter saturation is reached in simulation only for `LINK_CRC_COUNT[0]` in
  `unit/mon` and `COMMIT_COUNT` in `unit/ctl`, each forced close to its
  maximum. The other counters stop at their maximum only in the proofs, on the
  reduced build. The readout counter causes are proved only to 16 cycles,
  which is short of an event with records. See Limits of the tests.
- `throttle`, `RO_OCCUPANCY` and `RO_THROTTLE_COUNT` are checked only where
  the model pins them down, because they depend on the stream timing. In the
  acceptance runs of `make readout-full`, whose accepts are spaced as the
  requirements give, `throttle` never rises (0 of 100,007 slots).
  `readout_throttle_edge` and `readout_reset_held` take it across both marks
  with a held stream. `readout_throttle` and `readout_midrun` fail if the
  stream has not drained within the idle time that their generator leaves,
  which the specification does not require. See Limits of the tests.
- Accepts less than three slots apart, and with them lost records, are made
  only in the five `readout_lost` tests and `readout_copy_start`, in the full
  build, at L 480 with `always` ready. The copy start at t(s) + 3 is told from
  t(s) + 4 only by `readout_copy_start`, after a restart drain, because
  t(s) + 3 is a pipeline write cycle while every slot carries a crossing. See
  Limits of the tests.
- A wrong winner in the cycle where a register access meets a change by the
  chip cannot be seen for an `IRQ_STATUS` bit meeting its own cause, for the
  monitoring causes of `IRQ_STATUS`, or for `INJECT_CTRL` and `INJECT_SELECT`
  at t(N), because the read is compared only on the bits that both orders
  agree on. See Limits of the tests.
- Some meets that the specification settles are made only in part. Keyed
  accesses place a monitoring or readout write in the meet cycle whatever its
  wait states, but only the counts the design took were checked, which are
  two for readout and at most two for monitoring in every test of `make test`.
  Watermark writes are made at the top level only to lower the marks. The
  monitoring causes of `IRQ_STATUS`, an `INJECT_CTRL` or `INJECT_SELECT` write
  at t(N), and a `SPY_CTRL` arming write meeting an immediate trigger or a
  link-error release are not keyed. A `COMMIT_REQUEST` write in the copy cycle
  of a commit started while the slot waits, and a write at the last recorded
  word of a spy capture, cannot be placed from the ports. Accesses held
  through a reset are made only while the slot waits. See Limits of the tests.
- `readout_reset_access` reads only `RO_WATERMARK` in the first cycle after
  reset, because the model pins no other read there. See Limits of the tests.
- The soak tests assume that a stream with random ready keeps every event, and
  force their self-check mismatch inside the chip, because in self-check mode no
  setting makes the planes differ at the ports. See Limits of the tests.
- The stale readout tests read the first pipeline depth after a reset against
  whatever the macros hold, and rely on a sink timing that the specification
  does not require. In the reduced build the accept in the first cycle after a
  reset is in error whatever the reset does, so only the full build tests that
  the window check sees the reset. See Limits of the tests.
