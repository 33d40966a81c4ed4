il_obj_sort
===========

``il_obj_sort`` selects the twelve highest e/γ candidates and the eight highest
jets of every crossing, ordered as the specification requires in section
"Object selection". The e/γ stream and the jet stream have one selection
pipeline each (``il_obj_sort_list``), and a pair stage joins their finished
lists into one ``objects`` beat per crossing. The pair stage also subtracts the
pile-up estimate of the crossing from its eight jets, as given in section
"Pile-up subtraction" of the specification.

Sort entries
------------

Every candidate becomes an entry whose top bits are its key: a valid bit, the
ET, and the inverted region index or jet position. One unsigned comparison of
the key therefore orders by ET and then by the lower index, and no two valid
entries are equal. A region with a code other than 1 to 6, or a jet position
without ``is_jet``, becomes an all-zero entry, which sorts below every
candidate and leaves an output slot at zero.

.. list-table::
   :header-rows: 1

   * - Stream
     - Key bits
     - Entry bits
     - Index
   * - e/γ
     - 21
     - 25 (key, code, saturated)
     - r = (CORE/2)·ρ + κ
   * - jets
     - 26
     - 28 (key, saturated, excluded)
     - p = (CORE/2)·i' + j'

Selection pipeline
------------------

Each beat brings a group of ``CORE/2`` candidates, eight in the full build. The
group is sorted by a bitonic sorter of six compare-exchange layers in three
stages. The sorted group is then merged into a running top list by a bitonic
merge of four layers in two stages, and the list is written back. Because the
merge takes two cycles, two running lists are kept, one for the even and one for
the odd columns, and each is updated at most every other cycle. The first beat
of each list in a crossing merges into an empty list, which clears it. After the
last beat the two lists are merged by the same four-layer network in two stages,
and the finished list is held until the pair stage takes it.

The e/γ lists hold 12 entries in a network of 16 positions. Where one of the four
entries that meet in the first bitonic layer is known to be an empty pad, the
half-cleaner and that layer fold into one layer of three-entry nodes (two
comparisons side by side and a three-way select). This keeps the e/γ merge at
four layers. The jet lists fill their eight positions, so the jet merge is a
half-cleaner followed by three layers.

.. list-table::
   :header-rows: 1

   * - Network
     - Layers
     - Stages
   * - group sort of 8
     - 6
     - 3
   * - e/γ merge of 8 into 12, and of 12 with 12
     - folded layer, then distances 4, 2, 1
     - 2
   * - jet merge of 8 into 8, and of 8 with 8
     - half-cleaner, then distances 4, 2, 1
     - 2

In the reduced build a group holds one candidate, the group sorter is empty,
only one running list is used and the final merge takes an empty second list.

Streams and pairing
-------------------

Each stream takes one beat per cycle, with any spacing between beats and between
crossings. Its beats of a crossing must come in column order from column 0,
because columns 0 and 1 start the running lists. The two streams are
independent, and their finished lists are paired in arrival order. Each stream
holds one finished list, so a stream must not finish crossing N + 1 before the
other stream has delivered its last beat of crossing N. In the chip the jet
stream ends at t(N) + 36 and the region stream by t(N) + 40, so this holds with a
slot to spare.

Pile-up subtraction
-------------------

Because P is one value per crossing, W − P keeps the order of W. The lists are
therefore sorted on the raw W, and the subtraction is applied to the eight
finished jets in the pair stage, in the cycle that loads the ``objects``
register. No stage is added, so the timing below does not change.

Estimates arrive on the ``pileup`` port with their own valid and crossing tag.
Two are held, one for each value of bit 0 of the slot index, so that the
estimate of crossing N + 1 may arrive before the pair of crossing N when
crossings come closer than in the chip. An arriving estimate replaces the one
held for its parity. At the pair, the estimate held for the parity of the jet
list is used when it is valid and its slot index equals that of the list, and
it is then released. Otherwise the jets pass unchanged and the pile-up fields
of the beat are 0. An all-zero estimate, which is what a crossing with
subtraction disabled carries, is not held, so such a crossing gives the same
objects as a chip without subtraction.

For each jet slot k, the object is the list entry with ET W − P when the entry
is valid and W > P, and a word of zeros otherwise. Position, saturation and the
excluded flag pass unchanged. The excluded flag travels in the sort entries
below the key, so it never changes the order. The 19-bit subtraction and the
comparison run side by side with the slot index comparison, and the result is
selected after them. ``objects.pileup`` carries the fallback flag, Nq and P of
the estimate used.

The estimate of crossing N must arrive at least one cycle before the pair of N
and not before the pair of crossing N − 2. In the full build it arrives at
t(N) + 37 and the pair of N is at t(N) + 47, so the estimate of N + 1, which
arrives at t(N) + 46, is held beside it for one cycle. In the reduced build the
estimate arrives at t(N) + 31 and the pair is at t(N) + 34.

Limits
~~~~~~

* The estimate is matched on the slot index alone. Its crossing number and
  epoch are not compared.
* A crossing whose estimate is missing, or arrives in the cycle of its pair or
  later, is reported without subtraction and with zero pile-up fields. No
  assertion requires an estimate for every crossing, so this is not flagged
  unless a late estimate is still held at the next pair of its parity.
* An all-zero estimate is treated as subtraction disabled. With subtraction
  enabled, Nq or the fallback flag is always nonzero, so this differs from
  applying P = 0 only for a jet of W 0, which the jet rule cannot produce.

Timing
------

The ``objects`` beat is presented a fixed number of cycles after the later of
the two last beats of its crossing, measured by ``make test-obj_sort``:

.. list-table::
   :header-rows: 1

   * - Build
     - Cycles after the later last beat
     - With last beats by t(N) + 40
   * - full
     - 8
     - t(N) + 48
   * - reduced
     - 5
     - t(N) + 45

Power
-----

Every entry register has a load enable of its own. At the beat of its stage
an entry loads only when the entry arriving or the entry held is valid, so a
stage that holds an empty entry and receives another keeps its clock gate
shut. Because an empty entry is loaded as zero and the networks only move
entries, a held entry with a clear valid bit is always zero, and the
comparators see exactly the values that a register loaded in every beat
would hold.

A group without a candidate cannot change a running list, so the run stage
and the running lists load only for a group with at least one valid entry,
or for columns 0 and 1, which start the lists afresh. A flag travels with
each group through the sort stages to tell the run stage. The tags of the
sort and run stages load only with the last beat of a crossing, which is the
only one whose tag is read. The ``objects`` tag loads with every pair, and
each ``objects`` slot loads only when the slot taken or the slot held is
valid.

.. list-table::
   :header-rows: 1

   * - Registers
     - Load enable, per entry or slot
   * - sort stages
     - beat of the stage, and the arriving or the held entry valid
   * - run stage (``run_partial``)
     - beat with a candidate in the group or of column 0 or 1, and the
       arriving or the held entry valid
   * - running lists
     - write of the list from such a beat, and the arriving or the held entry
       valid
   * - final and result stages (``result_partial``, ``out_entries``)
     - finished crossing, and the arriving or the held entry valid
   * - ``objects.eg``
     - pair taken, and the slot taken or the slot held valid
   * - ``objects.jet``
     - pair taken, and the jet kept after the subtraction or the slot held
       valid
   * - ``objects.pileup``
     - pair taken, and an estimate used or the held fields nonzero
   * - held estimates (``held_slot``, ``held_estimate``)
     - arrival of a nonzero estimate of that parity
   * - stage tags
     - last beat of the crossing

Each entry, 25 flip-flops for e/γ and 28 for jets, has one load enable, so
that synthesis can put it behind a clock gate of its own. With subtraction
disabled the held estimates and ``objects.pileup`` never load. The figures of
il_obj_sort in ``make synth`` of the full build are in ``README.md`` (Measured
results). They were taken with 27-bit jet entries, before the excluded flag,
and ``make synth`` has not been run since.

Reset
-----

Reset clears the valid flag of every stage and of both held lists, so entries
in flight and a finished list not yet taken are dropped. It also clears every
entry of the stages, the running lists, the held lists and the ``objects``
slots, which sets up the rule that an entry with a clear valid bit is zero.
It also clears the valid flags of the held estimates and
``objects.pileup``. The tags, columns, group flags and the held estimate values
are not reset, because they are read only behind a valid flag. A crossing must start again from column 0
after reset.

Checker
-------

``il_obj_sort_chk`` is bound to every instance. It keeps the cycle and tag of the
last beats of each stream in arrival order.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``objects_on_time``, ``objects_expected``
     - one ``objects`` beat per crossing, exactly ``OUTPUT_LATENCY`` cycles after
       the later of its two last beats, and no other
   * - ``objects_tag_match``, ``pair_tags_match``
     - the beat and both held lists carry the tag of the crossing
   * - ``eg_order``, ``jet_order``
     - valid entries first, strictly ordered by ET and then by lower index
   * - ``eg_empty_zero``, ``jet_empty_zero``, ``eg_code``
     - unused entries are zero, and e/γ objects have a code of 1 to 6
   * - ``pileup_tag_match``
     - an estimate held for the parity of the paired crossing belongs to
       that crossing
   * - ``jet_not_above_window``
     - a reported jet is its list entry with ET W − P, where P is the value in
       ``objects.pileup`` (0 without an estimate), so it is never above W
   * - ``jet_dropped_at_pileup``
     - a list entry is dropped only when an estimate was used and W ≤ P
   * - ``pileup_unused_zero``
     - the pile-up fields are 0 for a crossing without an estimate
   * - ``finish_room``, ``objects_known``, ``pileup_known``
     - the checker's own queue has room, and the beat and the estimate have
       no unknown bits

Testbench
---------

``tb_obj_sort`` runs the full build and the reduced build side by side against a
plain insertion sort of all candidates. Non-candidates carry random junk keys.
Every ``objects`` beat is compared in full, and its latency must match that of
every earlier crossing and stay within nine cycles of the later last beat.

Directed cases cover all keys equal, equal keys in alternate columns (so ties
cross the two running lists), 0, 1, 5, 11, 12 and 13 e/γ candidates with 0, 1,
3, 7, 8 and 9 jets, one stream empty, saturated keys (cluster ET 16,380 and
16,383, jet ET up to 2^19 − 1) with many equal values, a single candidate at
every row and column, rankings that draw the winners from every group position,
and keys one apart. Random crossings follow on a fixed seed: at the chip's pace
with the jet stream three cycles ahead, at the full rate of one beat per cycle
per stream with the streams aligned and skewed by up to seven cycles either way,
and scattered with random gaps. Reset is applied at the first beat, in the
middle and past the end of a crossing's beats, with earlier crossings in flight.

Every crossing also carries an estimate, and the bench applies it in its own
reference after the insertion sort: subtract P from each of the first eight
jets, drop those at or below 0, and copy the estimate to the expected pile-up
fields. A quarter of the random crossings carry an all-zero estimate
(subtraction disabled). Directed cases cover P of 0 with a jet of W 0, P above
every W, P equal to the first, the fourth and the last W, P one below the last
W, P at its largest value, plateaus of equal W, random fallback flags and Nq,
and the excluded flag with subtraction disabled and enabled. Estimates arrive
two cycles after the later last beat at the chip's pace, and at any cycle the
hold allows with the crossings at full rate. A crossing without an estimate
and one whose estimate arrives in the cycle of its pair are expected without
subtraction.

The full build also sends an estimate under a slot index of the same parity
that is not the crossing's own. The design does not use it and the bench
expects no subtraction, but ``pileup_tag_match`` fires on it by design, so
assertions are turned off for that crossing and the two after it. Verilator
turns them off in the whole simulation, so the reduced build runs without
assertions for those cycles too.

Built with ``+define+ACTIVITY_COUNT``, the testbench runs 200 crossings at the
chip's pace instead, with a candidate at about 5% of the regions and jet
positions, and prints the average number of entry, list, object and tag
flip-flops of the full build whose load enable is high in a cycle.
