Transaction-level model
=======================

The reference model of il_l1calo is a Python 3.11 and NumPy package,
``dv/model/ilmodel``. It is written from the interface specification alone and
predicts, for a stimulus given as a ``stim.txt`` command list, every object frame
of the chip and the value and ``pslverr`` of every APB read and write that the
stimulus checks. The same package generates the top-level test cases, so a test
case is a stimulus built by a generator and completed by the model. The file
format of a test case is shared with the testbench.

The model follows one build of the chip at a time. The full build (24 by 24
towers, 36 links, six planes) is the default, and ``--geometry reduced``
selects the reduced build (6 by 6 towers, 9 links, two planes).

Structure
---------

The stimulus is first laid out on absolute port cycles, as the testbench drives
it. The control model then steps through every cycle. It produces one slot
record per slot, and a crossing record for every slot that carries a crossing.
The link receivers and the physics then work crossing by crossing on those
records.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``stim.py``
     - stimulus commands, ``stim.txt`` writer and parser
   * - ``chip.py``
     - ``Timeline`` (stimulus on port cycles, link traces, APB bus timing),
       ``Control`` (slot timing, fast commands, registers, commits), ``Links``
       (alignment, frame checks, link status), ``Model`` (runs the three and
       writes the ``obj`` lines)
   * - ``physics.py``
     - tower calibration, class coder, overrides, planes and templates, regions,
       jets, energy sums, selection, pile-up estimate and subtraction, payload
       and header words
   * - ``regs.py``
     - register map, field masks and reset values, one bank of committed
       settings (``Settings``)
   * - ``geometry.py``
     - the builds (``FULL``, ``REDUCED``) and ``use``, which sets the grid sizes
       and tables of every module for one of them, tower to link mapping,
       payload packing, energy decode table
   * - ``crc.py``
     - CRC-16 with polynomial 0x1021, bit-serial, table-driven and vectorised
   * - ``monitor.py``
     - monitoring registers, hot towers, self-check, spy buffer, pattern
       injection, ``IRQ_STATUS`` causes of the monitoring unit and the ``irq``
       output, the ``force_flags`` and ``irq`` stimulus lines
   * - ``case.py``, ``traffic.py``, ``gen.py``
     - test case builder, tower deposits, the top-level tests
   * - ``gen_monitor.py``
     - the monitoring tests, registered in the test table of ``gen.py``
   * - ``gen_meet.py``
     - the ``INJECT_CTRL``, ``INJECT_SELECT`` and ``IRQ_STATUS`` meets,
       registered through ``gen_monitor.py``
   * - ``gen_meet_waits.py``
     - keyed accesses (``keyed_runs``) and the meets made with them, with
       ``meet_status``, registered in the test table of ``gen.py``
   * - ``gen_trigger.py``
     - the cluster ET priority test, registered in the test table of ``gen.py``
   * - ``readout.py``
     - ``Readout`` (accepts, windows, derandomizer occupancy, events, readout
       registers), the crossing library (``Library``, ``LibrarySlot``) and
       ``ReadoutModel``, the chip model with the readout
   * - ``gen_readout.py``
     - the readout tests and ``restart_stop``, registered in the test table of
       ``gen.py``
   * - ``gen_soak.py``
     - the soak tests, registered in the test table of ``gen.py``
   * - ``gen_sparse.py``
     - ``readout_stale``, ``sparse``, and ``readout_reset_stale`` and
       ``readout_reset_stale_random`` with their runs between resets
       (``ResetRuns``), registered in the test table of ``gen.py``
   * - ``gen_cycle.py``
     - ``restart_stop_irq``, ``readout_release_edge``, ``readout_copy_start``,
       ``readout_reset_held`` and ``readout_throttle_edge``, with the ready
       pulses of the sink, in-block reads of ``RO_OCCUPANCY`` and
       ``RO_THROTTLE_COUNT`` and the witness states of the copy start,
       registered in the test table of ``gen.py``
   * - ``gen_pileup_physics.py``
     - ``physics_pileup`` and ``pileup_small``, registered in the test table of
       ``gen.py``
   * - ``gen_pileup.py``
     - the directed pile-up tests (``pileup_known``, ``pileup_min_count``,
       ``pileup_all_quiet``, ``pileup_none_quiet``, ``pileup_bad_links``,
       ``pileup_jet_flag``) with a second computation of P, Nq, the fallback
       flag and the jet words from the specification, registered in the test
       table of ``gen.py``
   * - ``gen_power.py``
     - ``power_low`` and ``power_full`` of ``make power``, registered in the
       test table of ``gen.py``
   * - ``selftest.py``
     - runs the self-checks in ``dv/model/tests``

Every crossing record keeps its block index, cycle, slot index, crossing number,
crossing-zero flag, epoch, committed settings, the 36 link statuses, the raw
tower grid of the good links, the calibrated towers, the per-plane region flags
and the 36 output words. The readout and monitoring models work on these
records.

Use
---

.. list-table::
   :header-rows: 1

   * - Command (``PYTHONPATH=dv/model``)
     - Result
   * - ``python3 -m ilmodel.gen --test NAME --out DIR``
     - ``stim.txt`` and ``expect.txt`` of a top-level test
   * - ``python3 -m ilmodel.gen --stim FILE --out DIR``
     - a hand-written stimulus run through the model, with every read field
       written as ``?`` filled in
   * - ``python3 -m ilmodel.selftest``
     - the model's own checks
   * - ``python3 -m ilmodel.gen --geometry reduced --test NAME --out DIR``
     - the same for the reduced build
   * - ``dv/tb/gen.sh NAME DIR [OPTIONS]``
     - the hook the test runner calls, same as ``--test`` with the options
       passed on

Every test uses a fixed seed, so its files are the same on every run.
``READOUT_CROSSINGS`` in the environment sets the length of ``readout`` and
``readout_full_occupancy`` (10,000 crossings without it).

What is modelled
----------------

Slot timing follows the port: the first crossing-zero starts the slot, the
crossing counter wraps at 4096 and reloads only on a crossing-zero at phase 0,
and crossing-zeros off phase 0 or while draining are ignored and counted.
``CTRL.RESTART`` drains six slots and stops the slot, and the next crossing-zero
starts it again with every link down. In the cycle the slot stops, a
crossing-zero is ignored and counted and the other fast commands are ignored,
so an accept there takes no event number, a resync commits nothing and a test
pulse neither injects nor triggers the spy buffer. The slot index counts every
slot, drain slots included, from the first start after reset. ``BCID`` counts
on through the drain slots, and both registers keep the values of the last
drain slot while the slot is stopped.

The APB model completes every control and shadow access in the cycle after its
setup phase, with the bus free again in the next cycle. A write takes effect
from the cycle after its access phase. A resync commits when ``COMMIT_REQUEST``
is set and six slots have passed since the previous commit, otherwise the
commit is deferred to that slot. The copy is made at t(k) + 1, so a shadow
write that completes at t(k) + 1 is refused, a ``COMMIT_REQUEST`` write that
completes there is taken by the commit and ``CTRL`` reads 0 from t(k) + 2.
Each crossing takes the bank of the epoch in force at its slot. While the slot
is stopped or waiting, a commit request is copied into both banks in the cycle
after it is set, and the epoch is kept. A commit still requested or deferred
when a drained slot stops is copied in the same way in the cycle after the
stop, and the deferral ends. As with a resync, a shadow write that completes
in the copy cycle is refused and ``CTRL`` reads 0 from the cycle after it.
A ``COMMIT_REQUEST`` write completing in that copy cycle is taken by the
commit, as in the copy cycle of a running commit. An
access held in its access phase through a reset waits for the bus like any
blocking access, and is placed as one whose setup phase is the first cycle
after the reset.
A crossing-zero in the copy cycle of a commit made while waiting, or later,
starts the slot under the copied settings. A ``COMMIT_REQUEST`` write that
completes in the cycle of the crossing-zero that starts the slot is set after
the start, so its commit waits for a resync.

Each link is checked against its own frame window once it is aligned, with the
status precedence of the specification (masked, down, CRC error, crossing
mismatch, good). A down link aligns at a crossing-zero on the first header in
the nine cycles of that slot, when the nine words are consecutive, the crossing
number is 0 and the CRC matches. The physics is exact integer arithmetic on
NumPy arrays and is cached per distinct input, so empty crossings cost nothing.

Register reads are checked only where the specification pins the value down.
The model records, for every event, the cycles in which a register could still
show either value (two cycles after a slot boundary or a commit, three after a
counter increment). A generated read that falls in such a window, or a
stimulus that breaks the rules of the test case format, stops the generator
with an error instead of writing a guess.

Pile-up subtraction
-------------------

The estimate is made per crossing from the calibrated towers and the link
statuses of the crossing, after pattern injection, so an injected link counts
as good. The super-tower sums S are those of the jet rule, over the whole grid
with the halo. A super-tower is excluded when one of its four towers comes
from a link with status CRC error, crossing mismatch, down or masked. The
model finds the link of each tower from the geometry table and folds the flags
to super-towers, and a model check compares the result with the two links per
super-tower that the specification names.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Model
   * - quiet super-tower
     - not excluded and S below ``QUIET_THRESHOLD``
   * - Nq, Σq
     - count and sum of S of the quiet super-towers
   * - R(n)
     - (9 × 65536 + n div 2) div n, computed in Python integers
   * - P
     - (Σq × R(Nq) + 32768) >> 16, or ``PILEUP_FALLBACK`` with the fallback
       flag when Nq is 0 or below ``MIN_COUNT``
   * - jet object k
     - entry k of the ordered jet list with ET W − P when W > P, otherwise
       dropped, so the objects that remain keep the order of W
   * - excluded flag
     - set when one of the nine super-towers of the jet window is excluded

Nothing of this is computed while ``PILEUP_CTRL.ENABLE`` is clear in the bank
of the crossing. The jet objects are then those of the ordered list, and word
24 carries only the bad flags of links 32 to 35. With subtraction enabled,
word 24 also holds P in bits 19:4, Nq in bits 27:20 and the fallback flag in
bit 28. ``Physics.jets`` keeps the ordered list before subtraction, and
``Physics.pileup`` and ``Physics.jet_objects`` hold the estimate and the jet
objects that were sent. ``JET_RATE`` is counted from the jet rule, as before.

The header status bit for a saturated or overflow bit is taken from the payload
after the subtraction, so a saturated jet that is dropped no longer sets it.

The model computes P from the formula. The specification gives 36,846 as the
largest P, but the rounding of R(n) lets P reach 36,850 (Nq 119 with every
quiet S at 4094), which still fits its 16 bits. For the same reason P can
differ from nine times the mean quiet S, rounded, by up to 4 near the top of
the range and by at most 1 while the mean S is 100 or less.

Monitoring
----------

``Monitor`` works on the crossings once their physics is known, except for
pattern injection, which is applied to each crossing right after the link
receivers and before the physics. An injected link gets status good and the
towers of its ``PATTERN`` words in the crossing's status and raw grid, so the
object frames and every later consumer of the released codes follow the
pattern. The link's own status is kept beside it for ``LINK_STATUS``.

Every register of the monitoring range has a history of changes, each placed
in the window of cycles that the specification allows. A released crossing N
changes the link counters, ``LINK_STATUS`` and ``IRQ_STATUS.LINK_ERROR`` in
t(N) + 21 to t(N) + 26, ``HOT_MAP``, ``OCCUPANCY`` and
``IRQ_STATUS.HOT_TOWER`` in t(N) + 21 to t(N) + 30, and the rate counters
and the self-check in t(N) + 41 to t(N) + 50. Changes of one register by the
unit come in crossing order even where their windows overlap. A crossing is
ordered against a write by its release at t(N) + 20. A spy word
of port cycle c is recorded in c to c + 9, and ``SPY_STATUS``, ``SPY_CTRL``
and ``IRQ_STATUS.SPY_DONE`` change in the nine cycles after the last word.

Accesses to the monitoring range are placed after one to seven wait states, and
those to ``SPY_DATA`` and ``PATTERN`` after two to seven. A read is pinned down
when its register holds one value over every cycle in which it can complete, and
is written as ``x`` otherwise. A write takes effect somewhere in the cycles
after those in which it can complete. A keyed write is placed in the cycle in
which it completes, ahead of a change of the unit in that cycle, because a clear
and a step requested in one cycle leave the step counted. A blocking access
counts from its first possible completion, because the testbench waits for it
before the next command.

The generator stops with an error where the order of two events is not
pinned down and matters:

* an access that would queue behind an in-block monitoring access,
* a write whose window overlaps a change of the same register by the unit,
  except a clearing write meeting a step of a counter or of
  ``SELFCHECK_STATUS``, for which the model tries every cycle of both windows
  (the write first in a common cycle) and writes the read that follows as
  ``<data>/<mask>`` over the values the orders allow,
* a ``HOT_CTRL`` write that may complete before or after the release of a
  crossing, or after the release of a crossing that ends a window and before
  its map update, except with a window of one crossing and a write that keeps
  the value,
* an ``INJECT_CTRL`` or ``INJECT_SELECT`` write that may complete either
  before or after t(N) of a crossing (except in a case that runs both orders),
  or a ``PATTERN`` write that may be refused or not,
* an arming ``SPY_CTRL`` write that may complete before or after the phase 0,
  test pulse or link-error release that would trigger it (a case may instead
  name the order, so that each run checks one of the two captures). A trigger
  in the cycle in which the write completes does not count, so only a trigger
  after the first cycle in which the write can complete is open, and none is
  open for a keyed write,
* two captures that overlap, and a ``SPY_CTRL`` write without byte 0 while
  the buffer is armed,
* a ``force_flags`` line that covers part of the flag cycles of a crossing
  with flags in that plane,
* an ``irq`` check that the model does not pin down (see below), except in a
  case that places its checks in every cycle and keeps the pinned ones.

A keyed access (see Keyed accesses) completes in one known cycle in each run
of the model, so its own completion never stops the generator.

The region flags of crossing N are taken to be on the region interface
somewhere in t(N) + 20 to t(N) + 41, from the unit budget. A ``force_flags``
line that covers that span clears the plane's flags of crossing N for the rate
counters and the self-check comparison. The object frames are not changed,
because in self-check mode the region code is the same with any plane that
still flags the region.

Every cause of ``IRQ_STATUS`` is placed in a window of cycles, and a clearing
write may meet it. The four monitoring causes (``LINK_ERROR``, ``SELFCHECK``,
``SPY_DONE`` and ``HOT_TOWER``) take the windows above. ``DERAND_OVERFLOW``
and ``WINDOW_ERROR`` of an accept at t(s) take t(s) + 1 to t(s) + 4.
``COMMIT_DONE`` takes the copy cycle t(k) + 1 of the commit and ``CZ_IGNORED``
the cycle of the ignored crossing-zero, each with the two cycles after it. A
write completing at c clears a bit from
c + 1, and a cause in that cycle leaves the bit set. A read of ``IRQ_STATUS``
is then worked out bit by bit: a bit reads 1 when some cause can be set by the
read and not cleared after it, and 0 when every cause can miss the read. A bit
that can take both values is left out of the mask of the read.

``irq`` follows ``IRQ_STATUS & IRQ_ENABLE`` of one of the three cycles before
it or of the cycle itself. An ``irq`` check is
pinned down when ``IRQ_ENABLE`` has held one value over the seven cycles up to
it and the bits it enables give one level in each of the four cycles up to it,
every bit worked out as for a read.

An ``INJECT_CTRL`` or ``INJECT_SELECT`` write whose completion may fall on
either side of t(N) stops the generator, unless the case runs the model twice
with every such write placed before its slot start and then after it. The two
runs must then give the same object frames, and each read is checked on the
bits in which they agree (``monitor_meet_inject``, ``monitor_meet_select``).

The tests start every access at least nine cycles after a monitoring access,
so the master is always free for it.

Readout
-------

``Control`` hands every accept it samples to ``Readout`` with the slot record
of the accept's slot, whose bank gives L and W. The readout keeps the slot
records since the last reset by slot index, so a window slot is in error when
s − x is outside 4 to ``PIPE_DEPTH`` − 32 or its record is missing (before the
start) or carries no crossing (draining). A restart keeps the records, so a
window read after the next crossing-zero reads the crossings from before the
restart as usual. Each accept takes the next event
number, counted from 0 after every reset. An accept whose window is in error fits
when one more crossing fits, and when it is dropped it is counted only as a
drop. Once the link receivers have run,
the records of each event are built from the crossing of each window slot: the
status of every link and the raw core codes of the good links, in tower order.

The model does not know when the chip sends a beat, so it cannot follow the
derandomizer in general. The case's ``ready`` line names a block and a beat
count. Before that block, with a beat count of 0, no beat can leave, so every
event accepted since reset is still held and the occupancy rule decides each
drop exactly. The occupancy then only grows, so ``throttle`` is low at phase 0
up to the slot of the accept that reaches the high mark and high from the next
slot until the stream is released, which the ``throttle_at`` lines state. Every
other accept is taken as not dropped. A reset before that block ends the stream
after the beat count, so the events sent by then are written as ``event`` lines
and the one in progress as a ``partial`` line.

With the stream free, the events still in flight at a reset depend on how
fast the chip sends them. An event is written as sent whole when a sink that
takes one beat in two cycles (three with ``random`` ready), from 64 cycles
after its accept, would have taken it before the reset. The other events held
at the reset get a ``reset_open`` line: each may be sent whole, cut by the
reset or not at all, as long as the events sent before the reset are the
first ones of the list. The testbench counts them apart. With a hold
schedule, an event is open at a reset when no drained block comes between its
accept and the reset, and the reset empties both occupancy bounds.

A ``Ready`` with a schedule holds ``m_axis_tready`` low over given blocks and
names drained blocks, by which the stream must have sent every event accepted
before them. The model then keeps two bounds on the occupancy. The low bound
releases events at one beat per cycle of free stream, with beat counts taken
from a trial run that drops nothing, and the high bound holds every event
until the next drained block. Drops, ``throttle`` and blocking reads of
``RO_OCCUPANCY`` and ``RO_THROTTLE_COUNT`` (while the slot waits) are written
only where both bounds agree, and elsewhere the generator stops. The count of
``RO_THROTTLE_COUNT`` starts again at each reset. A clearing write that
completes in cycle c keeps the count of a slot k with c up to t(k) + 1 and
takes it with c after t(k) + 5, and in between a read that follows is written
as either count. While the slot runs, such a write must be keyed. In
lossy mode (accepts less than three slots apart) such an event is written with
a ``may_drop`` line instead, and the testbench decides its drop from the
occupancy of the stream it sees.

Only lossy mode allows accepts less than three slots apart, and there the
model also follows the copy sequence of the specification. The rows of the
kept windows are read one a cycle in accept order, in cycles without a
pipeline write and from t(s) + 3 on, and a window slot is lost when its last
row is read after the last write of the next crossing on its row.
The rest of the sequence depends only on the first cycle in which the next row
could be read, which is the copy state. A reset clears the sequence, so it is
followed run by run, each run with the writes made between its reset and the
next. Before each event, states earlier than
its own first cycle are merged, because no later accept can read sooner. For
every state the event may meet, the model writes the state it leads to when
sent and when dropped and the records it loses. The testbench follows the
states with the drops it sees, so every record is checked exactly.

``RO_ACCEPT_COUNT``, ``RO_DROP_COUNT`` and ``RO_WINDOW_ERROR_COUNT`` are not
pinned down from t(s) + 1 to t(s) + 4 after an accept at t(s). A read that
completes by t(s) gives the value before the accept, and one that completes
from t(s) + 5 the value after it. A clearing write that completes by
t(s) + 1 keeps the step of the accept and one that completes from t(s) + 5
clears it. After a clear in between, a read is written as either count, so
the bit that the step changes is left out of its mask. The ``IRQ_STATUS``
causes of the accept are taken bit by bit as described under Monitoring.
``RO_WATERMARK`` is read and written as a plain register, and ``throttle`` is
worked out twice, once with written marks applied to the occupancy from the
cycle after the write and once from the cycle after that. It is pinned down
only where both give one level. A reset restores the marks at once. A count of
``RO_THROTTLE_COUNT`` over a slot start whose level only the two placements
leave open is written as either count. Outside a schedule, ``RO_OCCUPANCY`` and
``RO_THROTTLE_COUNT`` follow the stream timing, and an access to them stops
the generator. A read of the readout range may also be placed in a slot
block. It is given one to seven wait states, as in the monitoring range, and is
written only where its register holds one value over every cycle in which it
can complete, so a counter read completes by t(s) or from t(s) + 5.
In-block writes to the readout range stop the generator unless they are
keyed (see Keyed accesses), and in-block reads of ``RO_OCCUPANCY`` and
``RO_THROTTLE_COUNT`` outside the cases of ``gen_cycle.py`` stop it too. ``RO_WATERMARK`` resets to H
3 * ``DERAND_EVENTS`` and Lw 2 * ``DERAND_EVENTS`` (48 and 32 in the full
build, 12 and 8 in the reduced build). A beat count that ends inside the first
event after a reset also holds every event, so ``throttle_at`` lines are
written for each stretch between resets before the ready block.

The cases of ``gen_cycle.py`` may add ready pulses to a scheduled sink:
single cycles in which ``m_axis_tready`` is high inside a hold and a beat
must be taken. An event whose beats all leave in pulses, with no other free
cycle since the beat before it, leaves at both occupancy bounds in the cycle
after its last pulse, so the occupancy is known in every cycle. An in-block
read of ``RO_OCCUPANCY`` is then written where the occupancy holds one value
from two cycles before its first possible completion to its last, and one of
``RO_THROTTLE_COUNT`` where no slot start with ``throttle`` high falls within
six cycles before any possible completion.

A ``LibrarySlot`` names a library crossing and a crossing number instead of
carrying frames. ``ReadoutModel`` builds the timeline without them and then
writes the library frames into the link traces, so the link receivers see them
as ordinary frames. ``--stim`` does not read the ``skew``, ``lib`` and ``use``
lines.

Reduced build
-------------

Every size of the model comes from ``geometry.py``. The modules read the
sizes when they run, and a module that keeps a table sized by the build
(``physics.py``, ``regs.py``, ``monitor.py``) registers it with
``geometry.follow``, so that ``geometry.use`` rebuilds it. The build is chosen
once per run, before the stimulus is built.

The reduced build has one region, one jet position, nine geometry-mask groups
and nine links. Link L carries rows 2(L mod 3) and 2(L mod 3) + 1, and only
payload words 1 and 2 carry towers. The other six words are framed and covered
by the CRC, so the generator fills them with random words, which the model
ignores. The object frame keeps the layout of the full build with one region
code, at most one e/γ object and one jet and nine link bad flags.

The reduced build uses the settings of ``ROW_FACTOR`` 0 to 5,
``COL_FACTOR`` 0 and 1, ``LINK_MASK[0]`` for links 0 to 8 and ``GEOM_MASK[0]``
for groups 0 to 8, besides the registers that do not depend on the size. The
register map of the model is that of the full build in every build, with the
same implemented bits, so every shadow register reads back as written. The
settings of rows, columns, links, groups and planes that the reduced build
does not have are ignored when a bank is decoded.

Readings of the specification
-----------------------------

Where the specification leaves a choice, the model takes the reading below.

.. list-table::
   :header-rows: 1

   * - Point
     - Reading
   * - commit while the slot waits
     - counted in ``COMMIT_COUNT`` and sets ``IRQ_STATUS.COMMIT_DONE``, epoch unchanged
   * - ``STATUS`` while draining
     - running and draining both set
   * - slot index after a restart
     - the first slot after the new crossing-zero follows the last drain slot
   * - alignment with several headers in the slot
     - the first header decides, a stray word before it that is not a header
       is ignored, and ``il_lnk_rx`` takes the same reading
   * - aligned link whose frame of a crossing-zero is broken
     - down from that crossing, it does not realign on the same
       crossing-zero, and ``il_lnk_rx`` takes the same reading
   * - header in the crossing-zero slot that breaks the frame of the
       crossing before
     - that crossing is down, and the header is the first of the slot, on
       which the link may align, as in ``il_lnk_rx``
   * - raw codes released for a bad link
     - 0, so its towers are never active for the hot-tower counts
   * - ``JET_RATE``
     - every jet position that holds a jet, not only the eight sent
   * - ``SPY_DATA`` of an object link in a cycle without an object frame
     - not pinned down
   * - ``SPY_DATA`` after reset
     - not pinned down (its reset value is undefined)
   * - a spy capture meeting a reset
     - ended without ``DONE``, like every other monitoring state
   * - changes of a crossing started before a reset
     - lost if they would fall in or after the reset
   * - W field of an event header with ``READOUT.WINDOW`` 0
     - 1, the window that was read
   * - accept with the crossing-zero that starts the slot
     - acts, and its window lies before the start, which after a restart
       holds the crossings from before it
   * - resync or test pulse with the crossing-zero that starts the slot
     - the resync finds no request and commits nothing, the test pulse
       injects crossing 0 and triggers the spy buffer
   * - Nq in word 24 of a crossing on the fallback
     - the count of quiet super-towers, not 0
   * - geometry mask and pile-up
     - the geometry mask does not change S, so a masked group can be quiet
   * - output status bit 1 after a jet is dropped
     - taken from the payload that is sent

A write of ``CTRL.RESTART`` that completes in a phase-0 cycle of a running
slot drains from that slot on, and one that completes in the cycle of the
crossing-zero that starts the slot is ignored. A crossing-zero in the cycle
the slot stops is ignored and counted.

Keyed accesses
--------------

A monitoring or readout write that meets a change of the chip in one cycle
can have either outcome unless its wait states are known. Such an access is
marked with a key. ``keyed_runs`` then runs the model seven times, each with
every keyed access completing after exactly one count of wait states (at
least its least count), and once more with the keys at different counts.
An access that gets the same expectation in every run is written as usual.
One that does not takes a ``waits`` line for each count of the last key at or
before it, and the testbench checks it against the line of the count that key
took. The generator stops with an error when the object frames or the
readout stream depend on the counts, when an access depends on the counts
before the first key, and when the run with mixed counts gives an access
other than the value of its own key's count, which would mean that it depends
on an earlier key. Every access after a keyed one is placed as after seven
wait states, so that the placement is the same in every run. A blocking read
can also take ``waits`` lines, so the spy buffer can be read after the stop.
With a scheduled sink, ``throttle`` is written only in the cycles in which
every run gives it one level, because a keyed ``RO_WATERMARK`` write moves
it, and the readout stream must otherwise be the same in every run.

Not yet modelled
----------------

The timing of the readout stream beyond the two occupancy bounds, so drops,
``throttle``, ``RO_OCCUPANCY`` and ``RO_THROTTLE_COUNT`` where the bounds
disagree, in-block writes to the readout range without a key, and in-block
reads of ``RO_OCCUPANCY`` and ``RO_THROTTLE_COUNT`` without ready pulses.
An unkeyed monitoring write is still placed from the cycle after its earliest
completion, so a step of the unit in that cycle is taken as coming before it
and the read that follows is left open between both orders.
A ``SPY_DATA`` or ``PATTERN`` access held through a reset is placed after at
least two wait states, where the specification allows one for a read. A
``SPY_CTRL`` write without byte 0 while the buffer is armed stops the
generator, so a change of B during a capture is not modelled.
``--stim`` does not read the ``force_flags`` and ``irq`` lines, so a
hand-written stimulus cannot use them.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - Contents
   * - ``smoke``
     - configuration, crossing-zero, 20 crossings of moderate traffic
   * - ``physics``
     - 2,000 crossings: a shower at every core position in turn, showers on the
       core and halo edge, two-tower clusters across region boundaries, hadronic
       overlaps, jets, noise from empty to full occupancy, saturated towers,
       links at fixed skews 0 to 8, a menu with a quiet-mode code and its plane
       disabled
   * - ``reconfig``
     - 48 commits under traffic, each changing one committed group, resyncs one
       to eight slots apart with deferral, writes refused in the commit cycle and
       while a commit is pending, a crossing-zero every 64 crossings
   * - ``link_faults``
     - CRC and crossing-number errors, skews 0 to 8 side by side, a link that
       drops in mid-frame and returns at another skew, frames one word early and
       nine words late (aligned and at alignment), a lost header and payload
       word, stray words, masked and unmasked links, orbits of 3k + 1 crossings
   * - ``corners``
     - plateaus of equal super-tower sums, isolation rings in the halo, saturated
       towers, sum overflow with and without saturation, CRC errors on halo links
       beside core showers, geometry-masked groups on a bad link, ties in the
       selection, the sum threshold edge
   * - ``wrap``
     - 4,100 crossings from one crossing-zero, so the counter passes 4095 to 0,
       then orbits of 7, 10, 13, 4, 31 and 1 crossings, with six links active and
       the others masked
   * - ``reset_mid``
     - reset in mid-traffic at a slot boundary, crossing-zero, APB setup phase
       and link headers in the first cycle after reset, the menu restored by a
       commit
   * - ``regs``
     - reset value and access of every control and shadow register, byte
       strobes, unmapped and read-only writes, counter clearing, ``IRQ_STATUS``
       and ``IRQ_ENABLE``, commit request, refusal, deferral and the t(k) + 1
       boundary
   * - ``restart``
     - ``CTRL.RESTART`` in mid-traffic, a crossing-zero that loses to it,
       crossing-zeros and a restart request ignored while draining, a commit
       made while draining, the waiting state, a new crossing-zero with links at
       new skews
   * - ``restart_edges``
     - restarts whose writes complete at phase 0 (alone and with a
       crossing-zero) and at phase 8, a crossing-zero in the cycle the slot
       stops, a restart completing with the crossing-zero that starts the
       slot, blocking accesses while the slot is stopped
   * - ``restart_stop``
     - an accept, a test pulse, a crossing-zero with both, a resync that a
       commit made in the drain would defer, and after a reset all four bits
       with a commit requested, each sampled in the cycle the slot stops,
       with injection on test pulses and the spy buffer armed for one, then
       a crossing-zero and traffic with accepts and test pulses. Then a class
       1 threshold and ``READOUT`` requested in the drain and still pending at
       the stop, commits deferred at the stop (due in the stop slot and two
       slots after it) and a request completing in the stop cycle, each
       followed by traffic under the new bank. Shadow writes are refused in
       the drain, in the stop cycle and in the copy cycle and taken after it
   * - ``restart_slot_regs``
     - ``BCID`` and ``SLOT_INDEX`` read while running, draining, stopped and
       waiting and after the new crossing-zero, for two restarts, then after
       a reset while waiting
   * - ``meet_readout_counts``, ``meet_commit_stop``, ``meet_pattern_hold``,
       ``meet_hot_release``, ``meet_status``, ``meet_throttle_clear``,
       ``meet_watermark``, ``meet_monitor_first``
     - clears of the event counters at an accept, ``COMMIT_REQUEST`` in the
       copy cycle of a commit at the stop, ``PATTERN`` at t(N) + 28,
       ``HOT_CTRL`` at a release, ``STATUS`` inside its windows,
       ``RO_THROTTLE_COUNT`` cleared and ``RO_WATERMARK`` written at a slot
       start with ``throttle`` high, the monitoring counters and
       ``SELFCHECK_STATUS`` cleared in the first cycle of a step's window,
       listed with the testbench tests
   * - ``monitor_links``, ``monitor_hot``, ``monitor_selfcheck``,
       ``monitor_spy``, ``monitor_inject``, ``monitor_reset``, and the meets
       ``monitor_meet``, ``monitor_meet_spy``, ``monitor_meet_inject``,
       ``monitor_meet_select``, ``monitor_meet_irq``,
       ``monitor_meet_irq_mon``, ``monitor_meet_irq_ctl``,
       ``monitor_meet_irq_ro``
     - the monitoring unit, listed with the testbench tests
   * - ``eg_priority``
     - decoy templates that fire next to the template assigning into a region,
       in the winning plane and in a lower one, with distinct inner sums and a
       saturated tower in one of the two (see the verification description)
   * - ``readout``, ``readout_full_occupancy``, ``readout_orbit``,
       ``readout_links``, ``readout_resync``, ``readout_reset``,
       ``readout_reset_access``, ``readout_throttle``, ``readout_midrun``,
       ``readout_lost``, ``readout_lost_mix``, ``readout_lost_restart``,
       ``readout_lost_restart_window``, ``readout_lost_reset``,
       ``readout_restart``, ``readout_inject``
     - the readout, listed with the testbench tests
   * - ``restart_stop_irq``, ``readout_release_edge``, ``readout_copy_start``,
       ``readout_reset_held``, ``readout_throttle_edge``
     - commits after a drained stop with ``irq`` in every cycle, and the
       cycle edges of the readout, listed with the testbench tests
   * - ``soak``, ``soak_short``
     - a working day of traffic shifts, retunes, link faults, accepts,
       monitoring and a restart, listed with the testbench tests
   * - ``readout_stale``, ``readout_reset_stale``,
       ``readout_reset_stale_random``, ``sparse``
     - dense crossings followed by sparse and empty ones, in the readout one
       pipeline depth later, across resets in mid-traffic and on the trigger
       path, listed with the testbench tests
   * - ``physics_pileup``
     - the 2,000 crossings of ``physics`` with EM energy 1 added to every tower
       for the first 1,000 crossings and 3 for the rest, a CRC error or a
       crossing mismatch on about 0.4% of the link frames, link 35 masked,
       ``JET_SEED`` 20, ``QUIET_THRESHOLD`` 28, ``MIN_COUNT`` 100 and
       ``PILEUP_FALLBACK`` 160
   * - ``pileup_small``
     - 460 crossings of the reduced build built from chosen super-tower sums:
       all quiet, a central jet, sums on the quiet threshold, busy grids on the
       fallback, no quiet super-tower, a CRC error or crossing mismatch beside a
       jet, a jet saturated only by a halo tower, random mixtures, a link down
       for five crossings every 50, and link 4 replaced by pattern injection on
       every tenth crossing, once while it is down. A commit at a resync in
       crossing 403 raises ``PILEUP_FALLBACK`` from 200 to 65535, which drops
       every jet of a crossing on the fallback

Every test ends with ``CTRL.RESTART`` and six drain slots, so that the slot has
stopped before the final idle cycles and every crossing has its slot block.

The tests of ``dv/tb/tests_reduced.list`` run in the reduced build, where the
traffic generators place their deposits by the sizes of the build. Four of
them are listed only there (``physics_eg``, ``monitor_small``,
``readout_small`` and ``pileup_small``), and the others are also full-build
tests. ``regs`` there
reads every shadow register of the full build, those that the reduced build
does not use included, and ``PLANE_CTRL`` with its unused plane bits.
``eg_priority`` checks every decoy against the model before it writes the
case, and stops with an error when a pattern does not give the intended
firing, cluster ET or saturation flag.
``pileup_small`` works out P, Nq, the fallback flag and the jet of every
crossing on its own, from the energies it placed, the links it spoiled and
exact fractions, and stops with an error where the model differs. For the
crossings with a saturated halo tower it also checks that header status bit 1
is set exactly when the jet is sent.

The expectation files of ``physics_pileup`` and ``pileup_small`` have notes
that give the range of Nq and P, the crossings on the fallback and with an
excluded super-tower, and the jets reported, flagged and dropped.

The expectation file of every test has a ``priority`` note, in which the model
counts over all crossings the regions with a candidate, the regions with more
than one template of the winning plane assigning into them and their priority
positions, the regions where a template ahead of the assigning one fired in the
winning plane and assigned elsewhere, and those where one fired in another
plane.
