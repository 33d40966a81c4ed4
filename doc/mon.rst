il_mon
======

``il_mon`` watches the released crossings, the found objects and the chip's
link ports, and keeps the monitoring registers of the specification, section
"Monitoring". It reads the column stream of ``il_lnk_rx`` with the link
skews, the region flags of ``il_eg_find``, the jet flags of ``il_jet_find``,
the ``link_data`` input port and the ``obj_data`` output port. It drives the
trigger path only through pattern injection, which ``il_lnk_rx`` applies when
it releases a crossing.

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``il_mon``
     - register decode, read multiplexer and interrupt causes
   * - ``il_mon_link``
     - released link statuses and skews, the three counters of every link
   * - ``il_mon_rate``
     - e/γ and jet rates, the self-check comparator
   * - ``il_mon_hot``
     - activity counts, hot map and occupancy
   * - ``il_mon_spy``
     - spy triggers and capture, the buffer behind ``il_ram_1r1w``
   * - ``il_mon_inject``
     - injection settings, the per-crossing latch and the pattern rows
   * - ``il_mon_counter``
     - 32-bit counter that stops at its maximum

Register access
---------------

``il_mon`` takes every access in two request cycles. The first registers the
decoded target, index and read-only flag with the direction, and holds
``ready`` low. The second raises ``ready``, forms ``error`` and ``read_data``
from those registers and the unit's own state, and acts on a write.
``il_ctl`` registers the answer and completes the access at the port in the
cycle after ``ready``, so a monitoring access takes two wait states, or one
when it was held through a reset. No output of ``il_mon`` depends on an input
port within a cycle, which the unit layout needs with its 1100 ps of input and
output delay.

.. list-table::
   :header-rows: 1

   * - Cycle
     - ``il_mon``
     - Port
   * - a (first request)
     - decode and direction registered, ``SPY_DATA`` row read, ``ready`` low
     - access phase
   * - a + 1
     - ``ready``, ``read_data`` and ``error``, write taken
     - wait state
   * - a + 2
     - request dropped
     - ``pready``, access completes

A write changes its register from a + 2, the cycle in which the access
completes. A read returns the value of cycle a + 1, one cycle before
completion.

A ``PATTERN`` write is refused on ``ENABLE``, on its copy for the crossing
latch and on the hold count. The slot start of an injected crossing is left
out, because it follows the slot ports in the same cycle. A crossing is
injected only while the copy is set, and the copy differs from ``ENABLE`` only
in the cycle after an ``INJECT_CTRL`` write, in which no access is answered, so
the bus sees the same refusals.

The ``SPY_DATA`` read address goes to the buffer in the first cycle, and the
word of the addressed link is chosen from the buffer output in the second.
``PATTERN`` reads select one of 288 words from the pattern flops with the
decoded row and link. The row and link of a ``PATTERN`` address are found
without a divider, by comparing the word offset with the seven row starts.

Timing
------

Offsets are port cycles after t(N). A register "changes at" the first cycle
in which it holds the new value. ``LAST_CORE_GROUP`` is the last column group
that holds a core column: 6 in the full build and 1 in the reduced build.

.. list-table::
   :header-rows: 1

   * - Event
     - Full build
     - Reduced build
   * - column group 0 of crossing N (the release)
     - 20
     - 20
   * - ``LINK_STATUS`` changes
     - 21
     - 21
   * - link-error cause raised
     - 21
     - 21
   * - link counters and ``IRQ_STATUS.LINK_ERROR`` change
     - 22
     - 22
   * - hot-map update, hot-tower cause raised
     - 27
     - 22
   * - ``HOT_MAP`` and ``OCCUPANCY`` change
     - 28
     - 23
   * - rate counters, ``SELFCHECK_STATUS`` and ``SELFCHECK_COUNT`` change
     - 42
     - 42
   * - pattern row w requested by ``il_lnk_rx``, row w presented
     - 18 + w, 19 + w
     - 18 + w, 19 + w
   * - selection of crossing N presented on ``inject.select``
     - 18 to 26
     - 18 to 26

A cause is raised in one cycle and appears in ``IRQ_STATUS`` in the next.

Link counters
-------------

Group 0 of a crossing loads the 36 statuses and skews into the
``LINK_STATUS`` registers, and one cycle later every link adds 1 to the
counter its status names. A counter step and a clearing write in one cycle
leave 1, and a write in an earlier cycle leaves the step as well. The
link-error cause is the OR of the CRC-error and crossing-mismatch steps, and
the spy reads it as its link-error trigger.

Rates and self-check
--------------------

Region and jet columns are summed per crossing, one column per cycle. The sums
are kept twice, by the parity of the slot index in the tag, because the
columns of crossing N + 1 may begin before the count of crossing N. A delay
line of 21 cycles from the release counts crossing N at t(N) + 41 with the
sums of its parity, so the rate counters change at a fixed time whatever the
timing of ``il_eg_find`` and ``il_jet_find`` within their budget.

The self-check compares the flag word of every plane with plane 1 column by
column, ORs the differences over the crossing and takes the self-check bit of
``cfg.bank[tag.epoch]`` with the region tag. A set status bit and a clearing
write in one cycle leave the bit set.

Hot towers
----------

Every core tower has a 16-bit activity counter that steps when the tower is
active and the crossing belongs to the window. A crossing belongs to the
window when ``WINDOW`` is not 0 in the cycle of its group 0. The crossing that
brings the window count to ``WINDOW`` ends the window, and in the cycle after
its last core column the map is loaded with the comparison of every count
against ``THRESHOLD``, and every count clears. A write to ``HOT_CTRL`` clears
the counts and the window count, and a crossing released before the write
adds nothing to the new window, even with columns still to come. A window of 0
stops the counts, so they cannot wrap.

``OCCUPANCY`` is built in two stages per column group. The first counts, per
column, the active core towers that are not hot in the map of that cycle, and
the second adds the three column counts to the crossing's sum. The crossing
that ends a window is therefore counted against the map before its own
update.

Spy buffer
----------

While the buffer is armed a capture register takes the four selected port
words every cycle, so the word of port cycle t(k) + i is written at phase i of
slot k, in row 9q + i. Rows are written in order, 144 in all, and the row of
the last word ends the capture. The input link of lane 0 is the base reduced
modulo ``LINKS`` by conditional subtraction of ``LINKS`` times 4, 2 and 1 in
the full build (16 down to 1 in the reduced build), largest first. Each
further lane adds 1 and subtracts ``LINKS`` when the sum reaches it. No
divider or table is built.

The buffer is one ``il_ram_1r1w`` of 144 rows of 128 bits. Synthesis maps it
to four ``fakeregfile_128x64`` register files of the platform, two side by
side for rows 0 to 127 and two for rows 128 to 143, which leave 112 rows
unused. A ``SPY_DATA`` read of the row being written returns the old word in
the wrapper. The platform does not say what the register file returns there,
and the mapping assumes the old word (see ``syn/README.rst``).

An arming write takes effect in its answer cycle c and completes in c + 1.
Slot starts, test pulses and the link-error cause count for it from cycle
c + 3, because each of them is seen one cycle after the port cycle or release
it stands for. The test pulse and the link-error cause leave a start request,
and the capture starts at the next slot start.
A capture writes only while the slot runs, so one that meets a stop continues
with the first slot after the next start.

The done cause is registered before the port, because the write of the last
row follows ``slot.running`` and ``slot.slot_start`` in the same cycle. It
reaches ``bus.irq_event`` in the cycle after that write, and
``IRQ_STATUS.SPY_DONE`` is set one cycle later.

Pattern injection
-----------------

``INJECT_CTRL`` and ``INJECT_SELECT`` are copied into a second register in
the cycle after every write to them. At the slot start of crossing N, which
is t(N) + 1, the copy still holds the settings of cycle t(N), so a write that
completes in t(N) applies and one that completes in t(N) + 1 does not. The
slot start latches the selection of crossing N, or 0 when N is not injected,
and the next slot start moves it on. Phase 7 of that slot presents it on
``inject.select`` from t(N) + 18 to t(N) + 26, from the row 0 request to the
last released beat, so ``il_lnk_rx`` takes it with row 0 and the link
receivers' checks see it through the whole release.

The pattern is held as eight rows of 36 words in flops that load only on an
accepted ``PATTERN`` write, byte by byte. A row register loads the requested
row for an injected crossing only. A pattern write is refused while ``ENABLE`` is set, in the slot start
cycle of an injected crossing, and in the 26 cycles after it.

Power
-----

Counters, map, occupancy, settings and pattern flops load only on their step,
update or write, and the pattern row register loads only for injected
crossings. Three banks are clocked through an ``il_clock_gate`` of their own,
so that the gates synthesis inserts below it see no clock while the bank
holds still.

.. list-table::
   :header-rows: 1

   * - Bank
     - Gates below it
     - Gate open in a cycle with
   * - pattern flops
     - 1,152, one per byte
     - a reset or a ``PATTERN`` write
   * - link counters
     - 108, one per counter
     - a reset, a register write, or the release that the counters step on
   * - activity counters of one core column
     - 17, one per low byte and one for the high bytes
     - a reset, a clear of the counts, or the column's beat with a nonzero
       tower while counting

The spy capture register loads only while the buffer is armed, and the
buffer is clocked only on a write or a read. The activity counters of a
column step only in the cycle of its group.

Each activity counter is split into a low and a high byte. The low byte
loads on a step of its tower, and the high bytes of a column load together
only on a carry out of one of its low bytes, so a step clocks eight
flip-flops. The column counts of ``OCCUPANCY`` load only to store a nonzero
count or to clear one, and the running sum loads only with a nonzero beat.
A flag beside the running sum says whether it holds a count of the crossing
in progress, and a clear flag reads as zero.

The rate delay line shifts only while it holds a release or one arrives. The
decode registers of an access are kept out of state machine extraction, which
would recode them one-hot without their load enable. Registers left on the
free-running clock are the single flags and the groups of fewer than 8
flip-flops that share an enable.

Reset
-----

Reset returns every register to its reset value, including the pattern, and
disarms the spy. The capture register, the pattern row register and the buffer
are not reset, and are written before they are read. The buffer write is not
gated by ``rst``. A capture that runs when ``rst`` is first sampled writes its
row at that edge as in any cycle of the capture, and at power-up that edge can
write one row from the undefined capture state into a buffer whose contents
are undefined as well.

Checker
-------

``il_mon_chk`` is bound to every instance.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``request_held``, ``address_held``
     - the host holds the request, address and direction until ready
   * - ``ready_with_request``, ``ready_after_wait``
     - ready only with a request and never in its first cycle
   * - ``answer_only_with_ready``
     - read data and error are 0 without ready
   * - ``select_held_through_rows``
     - the injection selection holds from the row 0 request to the row 7
       request
   * - ``pattern_write_allowed``
     - no pattern write is accepted while it would be refused
   * - ``spy_address_in_range``, ``spy_writes_while_running``
     - buffer writes stay below row 144 and only while the slot runs
   * - ``spy_slot_aligned``, ``spy_consecutive``
     - every recorded slot starts at phase 0, and its nine rows are written on
       consecutive cycles unless a ``SPY_CTRL`` write ends the capture
   * - ``spy_done_at_last_row``
     - the done cause comes with the write of row 143

Testbench
---------

``tb_mon`` drives ``il_mon`` as the control unit, the link receivers and the
finders would, with a slot model, random link statuses and skews, random
tower activity, region and jet flags, and random words on both spy sources.
Its reference applies the rules of the specification at the unit timing of
the table above and checks every register by reads over the bus, the
interrupt causes, and the selection and pattern rows of every crossing. The
cases are:

* reset values, unmapped addresses, writes to read-only registers, counters
  cleared by any write, byte strobes on ``HOT_CTRL``, ``SELFCHECK_STATUS``
  and ``PATTERN``
* link counters under random statuses, a clearing write in each of five
  cycles around a counter step, and a counter forced near its maximum
* rates in normal running and in self-check mode, a clearing write to
  ``SELFCHECK_STATUS`` in the cycle of a mismatch
* hot windows of 4 and 2 crossings, a threshold of 0, a window of 0, a
  ``HOT_CTRL`` write in the cycle of a map update, and a window of 310
  crossings with a threshold of 300, so that counts pass their low byte
* spy captures with every trigger and both sources, a base that wraps, an
  arming write that completes in the cycle of a test-pulse sample, a capture
  across a stop, disarming and arming again in mid-capture
* injection on every link in every crossing, ``ENABLE`` written so that it
  completes at t(N) − 1, t(N) and t(N) + 1, selection changed in mid-crossing
  in test-pulse mode, and pattern writes completing from t(N) + 28 to
  t(N) + 31 after the last injected crossing
* a reset in mid-traffic and a read in the first cycle after it

``dv/unit/mon/tb_reduced.f`` builds the same testbench for the reduced build.
