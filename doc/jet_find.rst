il_jet_find
===========

``il_jet_find`` forms the super-tower sums S of the calibrated tower stream,
keeps the core super-towers with the ring of halo super-towers around them, and
slides a window of three super-tower columns over them to evaluate one jet
column per cycle. The jet rule, the window sum W and the saturation flag are
those of the specification, section "Jets".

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

The latency is the same for every crossing whatever the data or configuration.

Output
------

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

Reset
-----

Reset clears the window steps and the output valid, so no further jet beat of a
crossing in flight is presented. It also clears every live flag (the held row
pairs, the kept super-towers and the window), so a sum or saturation register
that has not been loaded since reset is read as zero. Sums, saturation bits
and output data are not reset.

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
     - the ET and saturation of a row change only with a jet

The neighbour assertions hold for any sums, so they include the case of equal
sums. An elaboration check stops a build whose last jet column would come later
than t(N) + 40.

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
