Transaction-level model
=======================

The reference model of il_l1calo is a Python 3.11 and NumPy package,
``dv/model/ilmodel``. It is written from the interface specification alone and
predicts, for a stimulus given as a ``stim.txt`` command list, every object frame
of the chip and the value and ``pslverr`` of every APB read and write that the
stimulus checks. The same package generates the top-level test cases, so a test
case is a stimulus built by a generator and completed by the model. The file
format of a test case is shared with the testbench.

The model covers the full build only (24 by 24 towers, 36 links, six planes).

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
       jets, energy sums, selection, payload and header words
   * - ``regs.py``
     - register map, field masks and reset values, one bank of committed
       settings (``Settings``)
   * - ``geometry.py``
     - grid sizes, tower to link mapping, payload packing, energy decode table
   * - ``crc.py``
     - CRC-16 with polynomial 0x1021, bit-serial, table-driven and vectorised
   * - ``case.py``, ``traffic.py``, ``gen.py``
     - test case builder, tower deposits, the top-level tests
   * - ``selftest.py``
     - runs the self-checks in ``dv/model/tests``

Every crossing record keeps its block index, cycle, slot index, crossing number,
crossing-zero flag, epoch, committed settings, the 36 link statuses, the raw
tower grid of the good links, the calibrated towers, the per-plane region flags
and the 36 output words. The readout and monitoring units can be added on these
records without changing the rest.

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
   * - ``dv/tb/gen.sh NAME DIR``
     - the hook the test runner calls, same as ``--test``

Every test uses a fixed seed, so its files are the same on every run.

What is modelled
----------------

Slot timing follows the port: the first crossing-zero starts the slot, the
crossing counter wraps at 4096 and reloads only on a crossing-zero at phase 0,
and crossing-zeros off phase 0 or while draining are ignored and counted.
``CTRL.RESTART`` drains six slots and stops the slot, and the next crossing-zero
starts it again with every link down. The slot index counts every slot, drain
slots included, from the first start after reset.

The APB model completes every control and shadow access in the cycle after its
setup phase, with the bus free again in the next cycle. A write takes effect
from the cycle after its access phase. A resync commits when ``COMMIT_REQUEST``
is set and six slots have passed since the previous commit, otherwise the
commit is deferred to that slot. The copy is made at t(k) + 1, so a shadow
write that completes at t(k) + 1 is refused and ``CTRL`` reads 0 from t(k) + 2.
Each crossing takes the bank of the epoch in force at its slot.

Each link is checked against its own frame window once it is aligned, with the
status precedence of the specification (masked, down, CRC error, crossing
mismatch, good). A down link aligns at a crossing-zero on the first header with
``link_sof`` in the nine cycles of that slot, when the nine words are
consecutive, the crossing number is 0 and the CRC matches. The physics is exact
integer arithmetic on NumPy arrays and is cached per distinct input, so empty
crossings cost nothing.

Register reads are checked only where the specification pins the value down.
The model records, for every event, the cycles in which a register could still
show either value (two cycles after a slot boundary or a commit, three after a
counter increment, and 63 cycles after a crossing with a link error for
``IRQ_STATUS.LINK_ERROR``). A generated read that falls in such a window, or a
stimulus that breaks the rules of the test case format, stops the generator
with an error instead of writing a guess.

Readings of the specification
-----------------------------

Where the specification leaves a choice, the model takes the reading below.

.. list-table::
   :header-rows: 1

   * - Point
     - Reading
   * - commit while the slot waits
     - counted in ``COMMIT_COUNT`` and sets ``IRQ_STATUS.COMMIT_DONE``, epoch unchanged
   * - write to a counter
     - clears it and completes with ``pslverr`` high, as a write to any read-only register
   * - ``STATUS`` while draining
     - running and draining both set
   * - slot index after a restart
     - the first slot after the new crossing-zero follows the last drain slot
   * - alignment with several headers in the slot
     - the first header decides, a stray word without ``link_sof`` before it is ignored
   * - aligned link broken in a crossing-zero slot
     - down from that crossing, it does not realign on the same crossing-zero

The generator avoids the cases that the specification does not settle at all: a
crossing-zero in the cycle the slot stops, a commit still pending when the slot
stops, ``CTRL.RESTART`` written at phase 8 or 0, other fast commands with the
crossing-zero that starts the slot, a read of ``BCID`` while the slot is not
running, and a read of ``SLOT_INDEX`` while the slot waits after a restart.

Not yet modelled
----------------

The readout pipeline, the derandomizer and the AXI4-Stream events, the
monitoring unit (link and rate counters, hot towers, self-check comparison, spy
buffer, pattern injection) and the ``irq`` output are not modelled. Accepts and
test pulses are accepted in the stimulus and have no effect in the model.
Accesses to the monitoring and readout ranges are refused by the generator,
except blocking reads with both fields ``x``, because their wait states are not
specified. The reduced build is not modelled.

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

Every test ends with ``CTRL.RESTART`` and six drain slots, so that the slot has
stopped before the final idle cycles and every crossing has its slot block.
