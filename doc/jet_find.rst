il_jet_find
===========

``il_jet_find`` forms the super-tower sums S of the calibrated tower stream,
keeps the core super-towers with the ring of halo super-towers around them, and
slides a window of three super-tower columns over them to evaluate one jet
column per cycle. The jet rule, the window sum W and the saturation flag are
those of the specification, section "Jets". Beside the jet finder,
``il_jet_find_pileup`` forms the pile-up estimate P of every crossing from the
quiet super-towers of the whole grid, and each jet carries an excluded flag for
a window that holds a super-tower of a bad or masked link.

Super-tower sums
----------------

A tower beat carries three tower columns, and a super-tower column needs two,
so super-tower column j is completed in one of three ways, by j modulo 3:

.. list-table::
   :header-rows: 1

   * - j mod 3
     - Tower columns taken from
     - Beat that completes it
   * - 0
     - positions 0 and 1 of one beat
     - group 2j/3
   * - 1
     - position 2 of one beat and position 0 of the next
     - group (2j + 1)/3
   * - 2
     - positions 1 and 2 of one beat
     - group (2j + 1)/3

Position 2 of every beat is held as row-pair sums (14 bits) for the next beat.
A tower is counted only when its ``tower_nonzero`` flag is set and the
``column_et_zero`` flag of its column is clear, because the tower calibration
may leave a stale value behind a clear flag. The e/γ fields of the beat are
never read. Only the super-towers inside some window are kept: 10 by 10 in the
full build and 3 by 3 in the reduced build. Tower beats whose columns lie past
``COLS`` are ignored.

Window
------

The window moves one super-tower column per cycle. It starts with the cycle
after the beat of group 1, which loads the first two kept columns, and each
following cycle shifts in the next kept column. Jet column k is evaluated in
the cycle after the window has been filled for it. W is a nine-input sum of
15-bit values, and the nine comparisons of the centre run beside it, so one
stage holds the sum, the comparisons and the seed comparison. The seed is read
from ``cfg.bank[tag.epoch]`` with the tag that travels with the window.

A crossing takes ``CORE/2 + 1`` window cycles, nine in the full build, which is
one slot. Tower beats of one crossing must arrive on consecutive cycles, and two
crossings must start at least one slot apart.

Pile-up estimate
----------------

``il_jet_find_pileup`` forms the sums S of every super-tower of the grid, halo
included (144 in the full build, 9 in the reduced build), from the same tower
beats and with the same ``tower_nonzero`` and ``column_et_zero`` rules as the
kept super-towers. A beat completes one super-tower column (even groups) or two
(odd groups). Position 2 of an even beat is held as two towers rather than as a
row-pair sum, so that every S is formed by one four-operand add. Beats of
groups past the last super-tower column (groups 2 to 7 in the reduced build)
are not used.

Super-tower column j takes its tower columns from beat positions 2j mod 3 and
(2j + 1) mod 3, and position p of row pair i comes from link
``ROWS/2 · p + i``. A super-tower is excluded when ``link_bad`` or
``link_masked`` is set for one of its two links. The link flags travel with the
tag and are the same in every beat of a crossing. A super-tower is quiet when it
is not excluded and S is less than ``pileup_quiet`` of the beat's epoch. A
quiet S is below 4096, so it is kept in 12 bits.

.. list-table::
   :header-rows: 1

   * - Stage
     - Content
     - Presented at, after t(N)
   * - quiet
     - S of the beat's super-towers, threshold compare, quiet flags and the
       12-bit quiet sums
     - 25 + g for group g
   * - slot
     - sum and count of each completed column (12 inputs at most)
     - 26 + g
   * - total
     - Σq (``QUIET_SUM_W``) and Nq, restarted by group 0
     - 27 + g, final at 34 in the full build
   * - table
     - R(Nq) from ``il_jet_find_recip_pkg``, the fallback decision, Σq and Nq
     - 35
   * - product
     - Σq × R(Nq), 32 bits
     - 36
   * - result
     - (product + 2^15) >> 16, or ``pileup_fallback`` with the fallback flag
     - 37

The quiet, slot and total stages load only for beats of enabled crossings, and
the table and product stages only for enabled crossings.

The fallback is taken when Nq is 0 or less than ``pileup_min_count``, so a
minimum count of 0 acts as 1. The enable, the minimum count and the fallback
value are read from ``cfg.bank[tag.epoch]`` with the tag of the last beat in
the grid (group 7 in the full build, group 1 in the reduced build), which is
carried beside the table stage to the output. The estimate leaves six cycles
after that beat, at t(N) + 37 in the full build and t(N) + 31 in the reduced
build. The reduced build pairs its sorted lists at t(N) + 34, so the estimate
cannot wait for a fixed cycle common to both builds. In the full build the
estimate of crossing N + 1 arrives at t(N) + 46, before the pair of N at
t(N) + 47, so il_obj_sort holds two estimates. The next crossing's group 0
changes the total stage from t(N) + 36, after the table stage has taken Σq and
Nq.

``il_jet_find_recip_pkg.sv`` holds R(n) = (9 · 65536 + floor(n/2)) div n for n
from 1 to 144, with 0 for n = 0, as two constant tables of 128 and 32 entries
indexed by the count. Each table stays below the 4,096 bits from which
synthesis looks for a RAM macro, so both are built as logic. It is generated by
``rtl/jet_find/il_jet_find_recip.py`` and must not be edited by hand. The
reduced build uses entries 1 to 9. An elaboration check stops a build with more
super-towers than the table has entries.

Excluded flag
-------------

A window spans six tower columns, which come from all three links of each of
its three row pairs. The link flags of every kept row pair are ORed over the
three links and taken at the window start, so the flag of a jet row is the OR of
the three row pairs of its window. It is cleared when subtraction is disabled
for the crossing, and it is held in a register that loads at the first window
step because the next crossing may start before the last window of this one.
``jet.excluded`` is loaded like ``et`` and ``saturated``, only where
``is_jet`` is set.

Timing
------

Offsets are cycles after t(N) during which a value is presented, measured by
``make test-jet_find``.

.. list-table::
   :header-rows: 1

   * - Event
     - Full build
     - Reduced build
   * - tower group g at the input
     - 24 + g
     - 24 + g
   * - jet column k at the output
     - 29 + k
     - 29
   * - last jet column
     - 36
     - 29
   * - pile-up estimate (``pileup.valid``)
     - 37
     - 31

The latency is the same for every crossing whatever the data or configuration.

Output
------

``pileup`` carries one estimate per crossing, with ``valid`` high for one cycle
and the tag of the crossing. ``estimate`` holds P, Nq and the fallback flag.
All three are 0 when subtraction is disabled for the crossing, and they hold
their value until the next estimate.

``jet`` carries one beat per jet column, in increasing ``jet_col`` order on
consecutive cycles. ``et`` and ``saturated`` of a row are loaded only where
``is_jet`` is set and hold their previous value elsewhere, so a consumer must
read them only for jets. An all-zero window never holds a jet, even with a seed
of 0, because the earlier neighbours must be strictly lower.

Power
-----

Every kept super-tower and every window position has a live flag that is loaded
with its column. Its sum and saturation registers load only when the flag is
set, and a consumer reads zero behind a clear flag, so quiet windows hold still.
A kept super-tower also loads when its held flag is set, which clears a sum
left by the previous crossing. The kept sums of quiet columns are therefore
zero, and the multiplexer that feeds the window step does not switch through
stale values. The output ET and saturation registers load for jets only.

The estimator loads its data registers only for crossings with subtraction
enabled. The held towers and the quiet sums load only where the tower or
super-tower is live or was live in the previous load, as above. With
subtraction disabled (the reset state) only the tag and timing registers of
the estimator load, once per crossing, and the estimate output stays 0. The
link flags of the excluded flag load at the window start and at the first
window step, and only when subtraction is enabled or a flag is still set.

Reset
-----

Reset clears the window steps and the output valid, so no further jet beat of a
crossing in flight is presented. It also clears every live flag (the held row
pairs, the kept super-towers and the window), so a sum or saturation register
that has not been loaded since reset is read as zero. Sums, saturation bits
and the jet beat fields are not reset.

In the estimator, reset clears the stage valids, the timing chain, the
held towers, the quiet sums and their live flags, the table enable and the
estimate output. No estimate is presented for a crossing whose last beat in the grid came
before reset. The excluded flags of the window and the output are reset to 0.

Checker
-------

``il_jet_find_chk`` is bound to every instance.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``groups_in_order``
     - a tower beat other than group 0 follows the previous group of its crossing
   * - ``first_beat_on_time``, ``no_early_beat``
     - jet column 0 comes exactly ``FIRST_BEAT_DELAY`` cycles after group 0, with
       the same tag, and never otherwise
   * - ``column_in_range``, ``column_follows``, ``columns_complete``
     - beats of a crossing run from column 0 to ``CORE/2 − 1`` on consecutive
       cycles with one tag
   * - ``no_jet_below_jet``, ``no_jet_beside_jet``
     - no two neighbouring positions are both jets
   * - ``valid_known``, ``beat_known``, ``jet_known``
     - no unknown bits in a beat or in the ET of a jet
   * - ``jet_hold``
     - the ET, saturation and excluded flag of a row change only with a jet
   * - ``excluded_only_enabled``
     - a jet is excluded only with subtraction enabled for its crossing
   * - ``pileup_on_time``, ``no_stray_pileup``
     - one estimate per crossing, exactly ``PILEUP_DELAY`` cycles after the last beat in the grid,
       with the tag of that beat, and never otherwise
   * - ``pileup_zero_disabled``
     - P, Nq and the fallback flag are 0 with subtraction disabled
   * - ``count_in_range``
     - Nq is at most the number of super-towers
   * - ``fallback_rule``
     - the fallback flag is set exactly when Nq is 0 or below the minimum count,
       and then P is the fallback value
   * - ``pileup_valid_known``, ``pileup_known``
     - no unknown bits in the estimate valid, tag or fields

The neighbour assertions hold for any sums, so they include the case of equal
sums. An elaboration check stops a build whose last jet column would come later
than t(N) + 40, or whose estimate would come later than t(N) + 37. The tag of
the last beat in the grid equals the tag of the jet beats of the crossing through
``first_beat_on_time`` and ``groups_in_order``.

Testbench
---------

``tb_jet_find`` runs the full and the reduced grid side by side, each against a
reference written from the jet rules. It presents the groups at the chip's pace,
puts junk tower values behind clear ``tower_nonzero`` flags, drives random e/γ
fields (or quiet ones where a case needs them), and checks every beat, the tag,
the first-beat latency against earlier crossings and the t(N) + 40 deadline.

Directed cases give their jets by hand as well, and the reference must agree
with that list:

* a jet in one super-tower and a jet spread over two, across and down
* plateaus of two equal sums across, down and on both diagonals, and a 2 by 2
  plateau, each with exactly one jet at the position the rule names
* a saturated tower in the centre, in the halo inside the window, and two
  super-towers away
* jets at every core corner, halo energy counted in W, a halo maximum that
  hides its core neighbour, halo sums equal to the core on either side, and
  energy in the outer halo that no window reaches
* overlapping jets whose windows share energy
* nine super-towers of four towers at ET 30 with e/γ class 0, which add 1,080
  to the window of a jet
* the seed at equality and one above, a seed of 0, and bank switches between
  crossings while the other bank is rewritten

Random maps follow on a fixed seed: sparse, medium and dense maps, maps built
from three small values that give many equal sums, and medium maps with one
raised super-tower in the core, with epoch switches and skipped slots. Reset is applied after one, four and all eight groups of a
crossing, with the previous crossing still in flight.

Every crossing is also checked on P, Nq, the fallback flag and the tag of its
estimate, and on the excluded flag of every jet, against a reference of the
estimator written in the testbench. The reference finds the link of each tower
from the geometry, forms the exclusion, the quiet sums and Nq per super-tower,
and computes R(Nq) with an integer divide rather than from the table. The
estimate must come at the same cycle in every crossing and no later than
t(N) + 37. The cases above run with subtraction disabled and all links good.
The cases below follow them:

* exactly n quiet super-towers for every n from 0 to the number of
  super-towers, with a minimum count of 0
* Nq one below, at and one above a minimum count of a third of the
  super-towers, and a minimum count of 1 with none and one quiet
* a quiet threshold of 0, and a threshold of 4095 with every S at 4094, which
  gives P = 36,846 with Nq at the super-tower count in both builds, or at 4095,
  which gives none quiet
* subtraction disabled with a threshold of 4095, a minimum count of 5, a
  fallback of 1,234 and random bad and masked links, which must give zero
  fields and no excluded jet
* a masked halo row pair, one bad link, random bad and masked links, and a jet
  beside a masked link and beside a bad link (excluded), and in the full build
  a jet two row pairs from a bad link (not excluded)
* both banks set and the epoch alternating crossing by crossing, once between
  enabled and disabled and once between two thresholds and minimum counts
* 200 random crossings with random settings switched between them, random
  link faults and skipped slots
* reset after four and all eight groups with subtraction enabled

The directed cases also check the reference itself where the result is known
by hand (Nq and the fallback of the count maps, the fallback value below the
minimum count, P = 36,846, and the excluded flag of the directed jets). Seed 1
gives 742 estimates in the full build (322 enabled, 81 fallbacks, 333
excluded jets) and 594 in the reduced build (219 enabled, 113 fallbacks, 12
excluded jets) (``make test TESTS=unit/jet_find``).

Limits
------

* The estimator has not been through ``make synth``, ``make power`` or
  ``make pnr``, so its timing, area and power are not measured. The quiet stage
  holds a four-operand add followed by the threshold compare, and the table
  stage holds the 144-entry table read beside the fallback compare.
* ``il_jet_find_pileup`` forms the pair and super-tower sums of the whole grid
  beside those of the kept super-towers. Whether synthesis merges the
  duplicated adders of the kept rows has not been checked.
* The link flags are read at every used beat by the estimator and at the
  window start by the excluded flag, so both rely on the flags being the same
  in every beat of a crossing. The testbench never changes them within a
  crossing.
* A jet next to an excluded super-tower is flagged but keeps the full P, as
  the specification states. No correction per window is made.
* The unknown-bit assertions cannot fire in Verilator, which is a two-state
  simulator.
