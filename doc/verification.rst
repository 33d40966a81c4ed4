Verification
============

The chip is verified at the top level by one Verilator testbench,
``tb_l1calo`` in ``dv/tb``, which drives the full build of ``il_l1calo``
through its flat ports. Every test is a case written by the Python transaction
model in ``dv/model``: a stimulus file that the testbench plays cycle by cycle
and an expectation file holding every object frame the chip must send. The
model and the testbench are written from the interface specification, and
expected values never come from the design. Every unit and the library
wrappers also have a testbench of their own in ``dv/unit``, and formal proofs
use the reduced build.

Testbench
---------

The testbench is a set of classes that share one virtual interface,
``tb_l1calo_if``, connected to every port of the chip. The module
``tb_l1calo`` owns the clock and steps the environment once per cycle. Inputs
change one time unit after the rising edge and outputs are sampled at the
falling edge, so the testbench never races the design. Cycle 0 is the first
clock cycle of the simulation.

.. list-table::
   :header-rows: 1

   * - Class
     - File
     - Function
   * - ``tb_case``
     - ``tb_case_pkg.sv``
     - reads ``stim.txt`` and ``expect.txt`` before the first cycle and
       rejects every line it cannot parse
   * - ``tb_crc``
     - ``tb_case_pkg.sv``
     - CRC-16/CCITT-FALSE by byte table, checked against the catalogue value
       0x29B1 of the string ``123456789`` at start-up
   * - ``tb_link_driver``
     - ``tb_env_pkg.sv``
     - 36 link transmitters with a 32-cycle schedule per link, for frames
       with computed CRC, skew, gaps and stray words
   * - ``tb_apb_master``
     - ``tb_env_pkg.sv``
     - APB4 master with a queue of accesses, setup and access phases, wait
       states and byte strobes
   * - ``tb_axis_sink``
     - ``tb_env_pkg.sv``
     - AXI4-Stream sink with a ready pattern and the stream rules
   * - ``tb_obj_monitor``
     - ``tb_env_pkg.sv``
     - one per object link, samples the link and checks the header CRC of
       every complete frame
   * - ``tb_scoreboard``
     - ``tb_env_pkg.sv``
     - compares the object links with the expected frames and measures
       latency and crossing numbers
   * - ``tb_port_checker``
     - ``tb_env_pkg.sv``
     - reset values, unknown bits and the APB idle values on the outputs
   * - ``tb_env``
     - ``tb_env_pkg.sv``
     - plays the stimulus commands, applies the fast commands and reset, and
       writes the report

The fast-command driver is part of ``tb_env``. The testbench does not model
the chip. It does not know whether the slot runs and only drives what the
stimulus asks for.

The testbench is built a second time around the reduced build, from
``dv/tb/tb_reduced.f``. That file sets the parameters of ``rtl/build_formal.f``
on ``tb_l1calo`` with ``-G``, and ``tb_l1calo`` passes them to ``il_l1calo`` and
derives the link count from ``ROWS``. The interface keeps the 36 link lanes of
the full build and only the lower ``LINKS`` lanes are connected, so the case
reader rejects a frame, gap or stray word on a link that the build does not
have. The first line of the log gives the build.

Case files
----------

A case is a folder with ``stim.txt`` and ``expect.txt``, written by
``python3 -m ilmodel.gen --test NAME --out DIR`` with ``PYTHONPATH=dv/model``.
Numbers are hexadecimal without prefix unless they are marked decimal. There
is one command per line, ``#`` starts a comment and blank lines are ignored.
A line that cannot be parsed, a number outside its field and a command in the
wrong place fail the test before the first cycle.

The testbench drives every input for one cycle per step, in file order,
starting at cycle 0. The commands ``reset``, ``idle`` and ``slot`` consume
cycles, as do the blocking register accesses and ``end``. Every other command
attaches to the current position.

Stimulus
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Command
     - Effect
   * - ``reset <n>``
     - ``rst`` high for n cycles (decimal, at least 1). Links are idle,
       ``fast_cmd`` is 0 and no APB access starts. Frames still running on
       the links are ended.
   * - ``idle <n>``
     - n cycles (decimal) with ``fast_cmd`` 0. Links carry only frames
       already running.
   * - ``slot``
     - a block of nine cycles. Its first cycle is phase 0 at the port. The
       lines up to the next cycle-consuming command belong to the block.
   * - ``write <addr> <data> [<strb>]``
     - blocking APB write between blocks (``strb`` defaults to F). The
       command lasts from the setup phase to the access phase that completes
       it. ``pslverr`` is not checked.
   * - ``read <addr> <data|x> <err>``
     - blocking APB read with its expected ``prdata`` and ``pslverr``
       (``x`` is not checked, and ``<data>/<mask>`` compares only the bits
       set in the mask)
   * - ``held write <addr> <data> <strb> <err>``, ``held read <addr> <data|x>
       <err>``
     - an access whose access phase is held through the ``reset`` that must
       follow. Its setup phase is driven once the bus is free, and the command
       ends there, so the reset starts in the next cycle. ``pready`` must be
       low in the first cycle after the reset, which the chip takes as the
       setup phase, and the access is checked where it completes.
   * - ``end <n>``
     - n idle cycles (decimal), then the report. Every stimulus ends with
       exactly one ``end``.

.. list-table:: Lines of a slot block
   :header-rows: 1

   * - Command
     - Effect
   * - ``fc <hex>``
     - ``fast_cmd`` in the first cycle of the block. It is 0 in every other
       cycle unless ``fcat`` sets it. At most one per block.
   * - ``fcat <phase> <hex>``
     - ``fast_cmd`` at another phase (decimal, 0 to 8). Each phase is set at
       most once, and ``fcat 0`` stands for ``fc``.
   * - ``frame <L> <start> <bcid> <status> <crcxor> <w1> ... <w8>``
     - a frame on link L (decimal, 0 to 35) with its header at phase
       ``start`` (decimal, 0 to 17) of the block. The header is
       {bcid[11:0], status[3:0], CRC-16 of w1 to w8 XOR crcxor}.
       ``link_sof`` is high with the header and ``link_valid`` for the nine
       words. A frame may run into the following blocks.
   * - ``gap <L> <k>``
     - word k (decimal, 0 for the header, 1 to 8 for the payload) of the last
       frame of link L above in this block is driven with ``link_valid`` and
       ``link_sof`` low and data 0
   * - ``junk <L> <phase> <sof> <word>``
     - one stray word with ``link_valid`` high on link L at a phase (decimal,
       0 to 8) of this block
   * - ``apb <phase> write <addr> <data> <strb> <err>``
     - an APB write whose setup phase starts at that phase, or as soon as the
       master is free. ``err`` is 0, 1 or ``x``.
   * - ``apb <phase> read <addr> <data|x> <err>``
     - an APB read with its expected data and ``pslverr``
   * - ``key <n>``
     - after an ``apb`` line, names that access key n (decimal, 1 to
       1,000,000). The testbench records how many wait states it took.
   * - ``waits <n> <w> <data|x> <err>``
     - after an ``apb`` line or a blocking ``read`` line, the expected data and ``pslverr`` of that
       access when key n took w wait states (decimal, 0 to 7). An access with
       ``waits`` lines is checked only against the line of the count seen, and
       a count without a line is an error. The key may be the access itself.
   * - ``force_flags <phase> <plane> <n>``
     - the region E-flags of plane p (decimal, 2 to ``PLANES``) are forced
       to 0 on the region interface inside the chip (``dut.region``) from
       that phase of this block for n cycles (decimal, 1 to 1,000), then
       released. It only serves to provoke a self-check mismatch.
   * - ``irq <phase> <0|1>``
     - the expected value of ``irq`` in that phase of this block

A link with no word in a cycle has ``link_valid``, ``link_sof`` and
``link_data`` at 0. Two frames that drive one link in the same cycle are a
stimulus error, and so is a stray word on a cycle driven by a frame. A stray
word may fill a gap of a frame. Accesses that meet a busy master start in file
order once it is free.

While the slot of the chip runs (from the first crossing-zero until a restart
has drained), the stimulus contains only consecutive ``slot`` blocks, so block
starts are exactly nine cycles apart and register accesses use ``apb`` lines.
``idle`` and the blocking accesses are used before the first crossing-zero,
after a restart has stopped the slot, and at the very end.

Crossing library
~~~~~~~~~~~~~~~~

Long readout runs would need hundreds of megabytes of literal ``frame``
lines, so a stimulus can define payloads once and refer to them from its slot
blocks. The ``skew`` and ``lib`` lines come before the first ``slot``.

.. list-table::
   :header-rows: 1

   * - Command
     - Effect
   * - ``skew <s0> ... <s35>``
     - header phase of every link (decimal, 0 to 8) for the ``use`` lines
   * - ``lib <n> <L> <w1> ... <w8>``
     - payload words 1 to 8 of link L (decimal) in library crossing n
       (decimal, 0 to 1,000,000). Each link of a crossing is defined at most
       once.
   * - ``use <n> <bcid>``
     - in a slot block, a frame on every link that library crossing n
       defines, with its header at the link's skew and the header
       {bcid[11:0], status 0, CRC-16 of w1 to w8}. At most one per block, and
       the frames follow the rules of ``frame`` lines.

Expectation
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Command
     - Meaning
   * - ``obj <block> <36 words>``
     - the object frame of the crossing whose input slot is block number
       ``block`` (decimal, counting every ``slot`` line of the stimulus from
       0). The words are header and payload words 1 to 8 of object link 0,
       then of links 1, 2 and 3. At most one line per block.
   * - ``note <text>``
     - printed at start-up and otherwise ignored
   * - ``ready <pattern> <block> <beats>``
     - the sink's ready pattern (``always``, ``random`` or ``stall``) from the
       first cycle of block ``block`` (decimal). Before it, ``m_axis_tready``
       is high only while fewer than ``beats`` (decimal) beats have been
       transferred since cycle 0, so 0 holds the stream.
   * - ``stream <n>``
     - the stream contents are compared, and n (decimal) event lines follow.
       Without it the contents are not compared.
   * - ``event <r> <beat 0> ... <beat k>``
     - one event, every beat in 16 hex digits, ``m_axis_tlast`` on the last.
       r (decimal) is the number of ``reset`` commands before the accept.
   * - ``partial <r> <beat 0> ... <beat k>``
     - the beats of an event that the next reset cuts after beat k
   * - ``reset_open``
     - follows an event line. Before the next reset the event may be sent
       whole, cut after any of its beats, or not at all
   * - ``throttle <p>``
     - ``throttle`` must be high at phase 0 in fewer than p percent
       (decimal) of the slot blocks
   * - ``throttle_at <first> <last> <0|1>``
     - the value of ``throttle`` in the first cycle of blocks ``first`` to
       ``last`` (decimal)
   * - ``throttle_cycles <first> <last> <0|1>``
     - the value of ``throttle`` in every cycle whose index 9 × block + phase
       lies from ``first`` to ``last``
   * - ``hold <first> <last>``
     - ``m_axis_tready`` is held low from the first cycle of block ``first``
       to the first cycle of block ``last``
   * - ``drained <block> <n> [<m>]``
     - by the first cycle of block ``block``, n (up to m) events have been
       sent in full
   * - ``may_drop <block> <limit>``
     - follows an event line. The event is sent when the crossings held at
       the first cycle of block ``block`` are ``limit`` or fewer, counted from
       the events seen before it and the cycles of their last beats, and is
       missing otherwise
   * - ``flag_open``
     - follows an event line. Its dropped flag is taken from the event
       numbers seen
   * - ``lost_form <offset> <7 beats>``
     - follows an event line and gives the lost form of its record at that
       offset in the window
   * - ``copy <state> <kept> <dropped> <lost>``
     - follows an event line. In copy state ``state`` the event, when sent,
       leads to state ``kept`` and loses the records whose offsets are the set
       bits of ``lost``, and when dropped leads to ``dropped`` (``-`` where it
       must be sent). The state is 0 after reset
   * - ``witness <state>``
     - follows an event line. In copy state ``state`` the event, when sent,
       would lose other records with a copy start of t(s) + 4. At least one
       event of the case must be sent in one of its witness states, or the
       copy start was not tested and the case fails
   * - ``ready_pulse <index>``
     - ``m_axis_tready`` is high in the block cycle 9 × block + phase given
       (decimal), also over a hold or before the ``ready`` block, and a beat
       must be transferred in that cycle

The header of block N must appear at t(N) + 54, where t(N) is the first cycle
of the block. Because blocking accesses may take wait states, expectations are
tied to blocks and not to absolute cycles. The testbench checks that the four
headers of a line carry the same crossing number and status and that each
header CRC matches its payload, so a malformed expectation fails the test.

Event lines are in the order of the accepts, their reset counts never
decrease, and the first beat of each is an event header (0xEB in bits 63:56).
Events have no fixed timing, so they are tied to neither blocks nor cycles. An
accept that the model drops has no line, and its number is missing from the
sequence.

Checks
------

Object links
~~~~~~~~~~~~

For every ``obj`` line the scoreboard checks ``obj_valid``, ``obj_sof`` and
the four ``obj_data`` words in the nine cycles from t(N) + 54. In every other
cycle ``obj_valid`` and ``obj_sof`` must be low. A frame is counted as checked
once its last word has been compared, and as exact when none of its 36 words,
``obj_valid`` or ``obj_sof`` differed.

The model refuses a stimulus in which the slot runs outside slot blocks, so
the slot is stopped in every ``idle``, ``end`` and blocking-access cycle. The
low check therefore also covers the frames that would follow those cycles,
for example the blocking accesses made after a restart has drained.

The first cycle of a reset, and every cycle whose outputs follow a sampled
reset, are not compared. The first cycle is skipped because the specification
sets the idle outputs only from the cycle after ``rst`` is sampled high. A
reset ends every expected frame still in flight, and such a frame is counted
as cut by reset.

Every object header seen near its due cycle is matched by its crossing number
against the expected headers of the recent blocks (within 27 cycles), and its
distance from the block start is recorded. A payload mismatch therefore does
not hide a timing error. The minimum and maximum over all headers must both
be 54. The crossing number is checked twice against the crossing count of the
stimulus, which restarts at 0 on a block with the crossing-zero bit at phase 0
and advances by one per block. The expected header and the header seen at
t(N) + 54 must both carry (N + 6) mod 4096. The header CRC of every complete
frame on every object link is recomputed from its payload.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Cycles
   * - ``obj_valid``, ``obj_sof``, ``obj_data``, ``m_axis_tvalid``,
       ``m_axis_tlast``, ``m_axis_tdata``, ``throttle``, ``irq``, ``prdata``
       and ``pslverr`` are 0
     - every cycle after one in which ``rst`` was high, which includes the
       first cycle after reset
   * - ``pready`` is 0
     - every cycle with ``rst`` high
   * - no unknown bit on any output (``prdata`` only with ``pready``)
     - from the second cycle after reset
   * - ``prdata`` and ``pslverr`` are 0 without ``pready``
     - from the second cycle after reset
   * - a control or shadow register access has ``pready`` in its first
       access cycle
     - every access to a listed control or shadow register
   * - ``pslverr`` and ``prdata`` match the access line
     - the access cycle with ``pready``
   * - ``m_axis_tvalid`` is low until an accept has been driven since the
       last reset
     - from the second cycle after reset
   * - ``m_axis_tvalid``, ``m_axis_tdata`` and ``m_axis_tlast`` hold while
       ``m_axis_tvalid`` is high and ``m_axis_tready`` low
     - from the second cycle after reset

An access waiting more than 1,000 cycles for ``pready`` is abandoned and
fails the test. Every completed access is checked against the wait states
given for its address, none for a control or shadow register, one to seven in
the readout and monitoring ranges and two to seven for a read of ``SPY_DATA``
or ``PATTERN``, with an access held through a reset counted from the first
cycle after it, and the ``apb`` report line gives the number checked and the
number of accesses to other addresses, which have no bound. An access in
flight when a reset starts is abandoned and counted, without a check.
``pprot`` steps through its eight values from one access to the next, because
the chip ignores it.

The sink drives ``m_axis_tready`` with one of three patterns: ``always``,
``random`` (a xorshift generator with a fixed seed, ready half of the time)
and ``stall`` (ready for 32 cycles out of every 512). The pattern comes from
the ``ready`` line of the case. Without one it follows from the test name
(``random`` for physics, reconfig, corners and restart, ``stall`` for
link_faults, wrap and reset_mid, ``always`` otherwise). ``+ready=<pattern>``
overrides both.

Readout stream
~~~~~~~~~~~~~~

When the case has a ``stream`` line, the sink collects every transferred beat
and closes an event at ``m_axis_tlast``. The event is matched by the number in
its header against the expected events of the same reset count, from the
first one not yet matched. The events passed over are counted as missing, and
an event whose number is not found there is counted as extra, which also
catches a duplicate. A matched event must equal its line beat for beat and in
length. The first differing beat is reported.

An event passed over that has a ``may_drop`` line is not missing. Instead the
sink adds up the crossings of the events it has seen whose last beat came at
or after the first cycle of the event's accept block, and the event must be
missing exactly when that sum is above the line's limit. The same check is
made for such an event that is seen. The report also counts the decisions
that would change if every last beat came one cycle earlier or later, which
are the only ones that test whether an event is held in the cycle of its last
beat. The sink also follows the ``copy``
states, from state 0 after reset, taking each event in turn as sent or
dropped. A seen event must use the lost form of the records that its state
loses and no other, and an event met in a state that its lines do not list
fails.

The first cycle of a reset ends the event in progress, which must then match
a ``partial`` line or be the first beats of an event with a ``reset_open``
line, and every event expected before the reset that was not seen is missing
unless it has a ``reset_open`` line. An event passed over by a later one is
missing in every case, so the events sent before a reset are always the first
ones of the list. The report counts the open events sent whole, cut and not
sent. After the last cycle, beats without ``m_axis_tlast`` and events not seen
fail the test.

The sink samples ``throttle`` in the first cycle of every slot block outside
reset and reports the fraction of blocks with ``throttle`` high. A
``throttle`` line makes it a check, and ``throttle_at`` lines check the value
block by block.

Verdict
~~~~~~~

The test passes when the case was read without error, the stimulus contained
a reset, every ``obj`` line was checked or cut by reset, every event line was
matched exactly, no check above failed, the latency was 54 for every header,
every APB access completed and the cycle watchdog did not fire. The watchdog
limit is the number of cycles the stimulus names, plus 64 cycles per blocking
access, plus 10,000.

A bound assertion of the design that fails stops Verilator with its own
``%Error`` message. There is then no verdict line, and the test runner counts
the run as failed.

Report
~~~~~~

The report follows the last cycle. Each line names a check, and a failing
check is marked ``<< fail`` and followed by its first ten messages.

.. list-table::
   :header-rows: 1

   * - Line
     - Content
   * - ``stimulus``
     - cycles, blocks, link frames sent, link words ended by reset, stimulus
       errors
   * - ``watchdog``
     - limit, or the cycle and command at which it fired
   * - ``frames checked``
     - frames checked, expected, exact, cut by reset and not finished
   * - ``mismatches``
     - object link differences with cycle, block, link, word, expected and
       seen value, and the cycles in which ``obj_valid`` was or was not
       checked low
   * - ``latency``
     - minimum and maximum of header cycle minus block start
   * - ``crossing numbers``
     - expected and seen headers that carry the input crossing number plus 6
   * - ``object crc``
     - frames seen and header CRC errors
   * - ``apb``
     - accesses, errors, accesses left over or abandoned, the longest wait,
       the accesses checked by the wait states of a key
   * - ``irq``
     - ``irq`` checks made and failed, and the ``force_flags`` lines applied
   * - ``events checked``
     - with a ``stream`` line: events exact, expected, seen, missing, extra
       and cut by reset, and the records of the exact complete events
   * - ``throttle``
     - slot blocks with ``throttle`` high at phase 0, their share, the limit
       of the ``throttle`` line and the blocks checked by ``throttle_at``
   * - ``apb idle``, ``axis``, ``reset values``, ``unknown bits``
     - the port checks

The last line printed by the testbench is ``TEST PASSED`` or ``TEST FAILED``.
Verilator adds its own summary lines, which start with ``-``.

Tests
-----

Every result in this document is that of the ``make ci`` run of commit cc14340
by ``.ci/run`` on a fresh clone with an empty ``HOME``, seed 1 and eight cores,
unless its section names another run. Later commits change documents only.

In that run every test ran once on the coverage build with assertions on, and
``build/test/results.tsv`` gives the run time of each. A test that fails stays
in its list, is entered in ``dv/known_failures.txt`` with its reason, and its
result reads "failed, listed in ``dv/known_failures.txt``".

Top-level tests
~~~~~~~~~~~~~~~

``dv/tb/tests.list`` names the top-level tests of the full build (ids
``top/<name>``). Each is the case of the model with the same name.

.. list-table::
   :header-rows: 1
   :widths: 18 38 30 14

   * - Test
     - Drives
     - Checks
     - Result
   * - ``smoke``
     - about twenty crossings of traffic on aligned links after reset and a
       crossing-zero
     - every frame exact, latency 54
     - passed
   * - ``physics``
     - 2,001 crossings with showers at every core position and on the
       core and halo edge, hadronic overlaps, jets, saturated towers and
       noise, links at skews 0 to 8
     - every frame exact, output crossing number equal to the input plus six
     - passed
   * - ``reconfig``
     - shadow commits at resyncs under traffic for every committed group,
       deferred commits and refused writes
     - every frame exact, so no crossing mixes two configurations
     - passed
   * - ``link_faults``
     - CRC errors, crossing-number mismatches, skews up to eight words,
       broken frames, frames one word early and nine words late, stray words,
       a link that drops and returns, masked links and a link mask commit
     - every frame exact with the link bad flags and region codes, the link
       realigned at the next crossing-zero
     - passed
   * - ``corners``
     - plateaus of equal super-tower sums, jets at the core edge, isolation
       rings in the halo, saturated towers, sum overflow and sums at the
       signed limits, CRC errors on halo links beside core showers,
       geometry-masked halo groups, sixteen equal e/γ candidates and twelve
       equal jets, towers at and below the sum threshold
     - every frame exact
     - passed
   * - ``wrap``
     - more than 4,096 crossings from one crossing-zero, then short orbits
     - every frame exact and every crossing number correct across the wrap
     - passed
   * - ``reset_mid``
     - a reset in mid-traffic, an APB access in the first cycle after reset
       and a new start
     - frames before the reset and after the new crossing-zero exact, reset
       values, the first access answered
     - passed
   * - ``regs``
     - reset values, access codes, byte strobes, unmapped addresses, counters
       and the commit rules
     - every access as the model gives it, every frame exact
     - passed
   * - ``restart``
     - ``CTRL.RESTART`` with its six drain slots, a commit made by a resync
       in the drain, crossing-zeros and restart writes ignored while draining
       and waiting, and the start at the next crossing-zero
     - every frame exact, no frame for the slots without a crossing
     - passed
   * - ``restart_edges``
     - restart writes completing at phase 0, with a crossing-zero and at phase
       8, a restart write completing with the crossing-zero that starts the
       slot, a crossing-zero and link frames in the stop cycle, blocking
       accesses while stopped
     - every frame exact, ``STATUS``, ``SLOT_INDEX``, ``CZ_IGNORED_COUNT`` and
       ``IRQ_STATUS`` as the model gives them
     - passed
   * - ``restart_stop``
     - accepts, test pulses, crossing-zeros, resyncs and commits sampled in the
       cycle the slot stops, commits pending or deferred at a stop, shadow
       writes around the stop and copy cycles
     - every frame, event, record and register read as the model gives it,
       refused writes with ``pslverr``
     - passed
   * - ``restart_slot_regs``
     - ``BCID`` and ``SLOT_INDEX`` read in every slot while running, in the
       six drain slots, in and after the stop cycle, while waiting in slot
       blocks and blocking accesses, and in the first slots after the new
       crossing-zero, for a restart completing at phase 7 and one completing
       at phase 0 with crossing-zeros in the drain and the stop cycle, then a
       reset while waiting
     - both registers counting on through the drain, holding the values of
       the last drained slot while stopped, ``BCID`` 0 with the next slot
       index after the new crossing-zero and both 0 after the reset
     - passed
   * - ``monitor_links``
     - CRC errors, crossing mismatches and both at once, skews 0 to 8 and
       every link at every other skew after restarts, a masked link, a link
       that loses the end of a frame and one that loses a header, each back at
       the next crossing-zero, ``IRQ_ENABLE.LINK_ERROR``
     - every frame exact, link counters, ``LINK_STATUS``, rates,
       ``IRQ_STATUS`` and ``irq`` as the model gives them
     - passed
   * - ``monitor_hot``
     - towers active in 16, 12, 11 and 8 of 16 crossings, a window and a
       threshold of 0, a ``HOT_CTRL`` write in mid-traffic
     - ``HOT_MAP``, ``OCCUPANCY``, ``IRQ_STATUS.HOT_TOWER`` and ``irq``
     - passed
   * - ``monitor_selfcheck``
     - self-check mode committed under traffic, then plane 2 forced low for a
       crossing with candidates
     - ``SELFCHECK_STATUS``, ``SELFCHECK_COUNT``, ``IRQ_STATUS.SELFCHECK``,
       ``irq`` and every frame
     - passed
   * - ``monitor_spy``
     - six captures (immediate, test pulse, first link error, from both
       sources), a disarm, a repeated arming, a capture across a restart
     - every ``SPY_DATA`` word, ``SPY_CTRL``, ``SPY_STATUS``,
       ``IRQ_STATUS.SPY_DONE`` and ``irq``
     - passed
   * - ``monitor_inject``
     - all 36 links injected on every crossing, a masked and a silent link
       among them, then half on test pulses, changes in mid-crossing, refused
       ``PATTERN`` writes
     - every frame exact, refused writes with ``pslverr`` and without effect
     - passed
   * - ``monitor_reset``
     - two resets in mid-traffic with the monitoring settings changed, a read
       in the first cycle after each reset, writes to read-only and unmapped
       addresses
     - every monitoring register at its reset value, refused writes with
       ``pslverr``, every frame exact
     - passed
   * - ``monitor_meet``
     - clearing writes swept a cycle at a time across counter steps and
       ``SELFCHECK_STATUS``, a ``HOT_CTRL`` write across a map update, a
       ``PATTERN`` write in the cycle after the write that clears ``ENABLE``
     - every read within the values that the two orders allow
     - passed
   * - ``monitor_meet_spy``
     - a keyed arming write swept over nine cycles before a test-pulse
       sample, so that with any count of one to seven wait states one point
       completes in the cycle of the sample. The spy buffer is read after the
       stop
     - each capture as the model gives it for the wait states seen: the pulse
       counted when the write completes before its sample and left out when
       the write completes in that cycle or later, so the capture starts
       after the next pulse
     - passed
   * - ``monitor_meet_inject``
     - ``INJECT_CTRL.ENABLE`` set and cleared 9 to 0 cycles before t(N) of a
       test-pulse crossing
     - every frame exact, ``HOT_MAP`` as the model gives it
     - passed
   * - ``monitor_meet_irq``
     - a clear of one ``IRQ_STATUS`` bit swept across a new ``LINK_ERROR`` or
       ``HOT_TOWER`` cause of the same and of the other bit
     - every read, and ``irq`` in every cycle the model pins down
     - passed
   * - ``monitor_meet_irq_mon``
     - the same for ``SELFCHECK`` and ``SPY_DONE``
     - as ``monitor_meet_irq``
     - passed
   * - ``monitor_meet_irq_ctl``
     - the same for ``COMMIT_DONE`` and ``CZ_IGNORED``
     - as ``monitor_meet_irq``
     - passed
   * - ``monitor_meet_irq_ro``
     - the same for ``WINDOW_ERROR`` and ``DERAND_OVERFLOW``, against each
       other and against ``CZ_IGNORED``
     - as ``monitor_meet_irq``, every event and the event counters
     - passed
   * - ``monitor_meet_select``
     - an ``INJECT_SELECT`` write that selects or deselects the tower's link,
       swept around t(N)
     - as ``monitor_meet_inject``
     - passed
   * - ``eg_priority``
     - the fourteen decoy patterns of `Cluster ET priority`_ at an inner and an
       edge region
     - every frame exact, so each region takes its assigning template
     - passed
   * - ``readout``
     - 10,000 crossings from a library of physics crossings, accepts one per
       40 crossings on average and at least 3 apart, W 1 to 3, ``random``
       ready
     - every event and record exact, ``throttle`` under 1% of the slots,
       every frame exact
     - passed
   * - ``readout_full_occupancy``
     - the same with every core tower nonzero and ``always`` ready
     - every event exact and none dropped
     - passed
   * - ``readout_orbit``
     - accepts at the first crossing-zero, short orbits, windows at the L and
       W limits, accepts in a restart drain
     - windows before the start or into drain slots in error, crossing numbers
       of every window slot
     - passed
   * - ``readout_links``
     - CRC errors, mismatches, a link down and back, masked links, in the
       crossings read out
     - every record with the model's statuses and bad towers at 0
     - passed
   * - ``readout_resync``
     - ``READOUT`` commits with accepts pending, W 0, a derandomizer filled to
       63 crossings
     - pending windows with their own L and W, drops, ``RO_DROP_COUNT``,
       ``IRQ_STATUS.DERAND_OVERFLOW`` and ``throttle``
     - passed
   * - ``readout_reset``
     - a reset while the stream is stalled in mid-event, an accept and an
       access in the first cycle after reset
     - the cut event, silence in and after the reset, events numbered from 0
     - passed
   * - ``readout_reset_access``
     - a reset with the stream stalled and ``throttle`` high, then an accept
       and a ``RO_WATERMARK`` read in the first cycle after reset
     - the cut event, outputs low through the reset, reset values, counters
       of the new accept only
     - passed
   * - ``readout_throttle``
     - W 3 accepts into a stream held from the start until 64 crossings are
       held with drops, ``RO_WATERMARK`` writes while the slot waits, a
       release and a clear of ``RO_THROTTLE_COUNT``, then marks H 6 and Lw 3
       at W 1 with the stream held again
     - ``throttle`` in every cycle of the checked blocks, ``RO_OCCUPANCY``
       and ``RO_THROTTLE_COUNT``
     - passed
   * - ``readout_midrun``
     - the stream held, released and held again in mid-run
     - drops, ``throttle`` and ``RO_OCCUPANCY`` where the model pins them
       down, every event
     - passed
   * - ``readout_lost``
     - accepts in every slot at L 480 and W 3, then 10 slots apart
     - every event and record, stream-decided drops, lost records from the
       copy sequence
     - passed
   * - ``readout_lost_mix``
     - the same at W 1 and W 2, and at W 3 one and two slots apart with
       window errors
     - as ``readout_lost``
     - passed
   * - ``readout_lost_restart``
     - the same burst through a restart request with an accept in every drain
       slot, then a new start
     - as ``readout_lost``, drain slots overwriting no row
     - passed
   * - ``readout_lost_restart_window``
     - accepts after a restart whose windows read crossings from before it
     - as ``readout_lost``, old records read with their own slot indices or
       lost
     - passed
   * - ``readout_lost_reset``
     - the same burst cut by a reset, then a second burst
     - as ``readout_lost``, the copy sequence and event numbers restarted
     - passed
   * - ``readout_restart``
     - accepts at least three slots apart whose windows lie before, across and
       after a restart and its drain
     - old crossings with their own slot indices, windows into drain slots in
       error
     - passed
   * - ``readout_inject``
     - accepts of injected crossings, every link and then half on test pulses
     - every event and record
     - passed
   * - ``restart_stop_irq``
     - 20 restarts, each with a commit copied in the cycle after the stop: a
       request pending from the drain, a commit deferred to the stop slot and
       a request that completes in the stop cycle. ``IRQ_ENABLE`` holds
       ``COMMIT_DONE``, one ``IRQ_STATUS`` read per stop completes 3 cycles
       before the copy to 4 after it, a ``CTRL`` read two cycles later
     - ``COMMIT_DONE`` clear before the copy and set from three cycles after
       it, ``CTRL`` 1 up to the copy cycle and 0 after it, ``irq`` in every
       cycle from the fourth drain slot to two slots after the stop (960
       cycles)
     - passed
   * - ``readout_release_edge``
     - L 1 and W 1, the stream held and the derandomizer filled with 64
       events, then single ready cycles two cycles before, one before, in and
       one after an accept
     - the accept kept when the last beat came before its cycle and dropped
       when it came in it or later, every event, the counters and
       ``throttle`` in every cycle
     - passed
   * - ``readout_copy_start``
     - L 480 and W 3, a restart after 520 crossings, then 27 accepts in every
       slot from the next crossing-zero, the first three with t(s) + 3 free
       of pipeline writes
     - every event and record as in ``readout_lost``, the 27th event losing
       records 0 and 1 (a copy start of t(s) + 4 loses record 2 as well),
       with a ``witness`` line for that copy state
     - passed
   * - ``readout_reset_held``
     - L 1 and W 1, marks of 6 and 3, the stream held, events sent by ready
       pulses so that ``throttle`` falls, and a reset with six events held
     - ``throttle`` in every cycle up to the reset and after it, 36 reads of
       ``RO_OCCUPANCY`` and ``RO_THROTTLE_COUNT`` in slot blocks, the held
       events not sent
     - passed
   * - ``readout_throttle_edge``
     - L 1 and W 1, marks of 5 and 2, the stream held throughout and all 11
       events sent by ready pulses, the marks moved five times while the slot
       waits
     - ``throttle`` in every cycle (855 block cycles) and the occupancy reads
       as the model gives them, five in-block count reads near a slot start
       with ``throttle`` high left unchecked
     - passed
   * - ``meet_start``
     - six starts from a crossing-zero, each after a commit request made
       while waiting that switches between two menus (jet seed, sum
       threshold, class thresholds and a masked link): requests completing 0,
       0, 1, 2 and 3 cycles before the crossing-zero, with a resync in the
       sample of the crossing-zero in three of them and a test pulse in one,
       and a ``CTRL`` write that sets ``COMMIT_REQUEST`` and ``RESTART``
       together. Pattern injection on a quarter of the links for test pulses,
       the spy buffer armed for a test pulse on input links
     - every frame exact, so crossing 0 under the old menu where the request
       completes with the crossing-zero and under the new one otherwise, the
       pending request committed by a later resync and the shadow write before
       it refused, no commit from the resync of a starting crossing-zero,
       crossing 0 injected by its test pulse, the capture from the next slot
       (``SPY_STATUS`` and the first and last slot of ``SPY_DATA``), the
       joint write committed in the cycle after the stop. ``CTRL``,
       ``STATUS``, ``COMMIT_COUNT`` and ``REFUSED_COUNT`` as the model gives
       them
     - passed
   * - ``meet_reset_access``
     - fourteen blocking accesses, each with its setup phase in the cycle
       before a reset of one or four cycles and its access phase held
       through it: writes of ``SCRATCH`` (one with byte 0 only),
       ``IRQ_ENABLE``, ``CTRL.COMMIT_REQUEST``, ``JET_SEED``, ``HOT_CTRL``,
       ``PATTERN`` and ``RO_WATERMARK``, reads of ``SCRATCH``, ``ID``,
       ``REFUSED_COUNT``, ``LINK_STATUS``, ``SPY_STATUS`` and
       ``RO_WATERMARK``, then traffic with two accepts
     - ``pready``, ``prdata`` and ``pslverr`` low in the first cycle after
       the reset, every control and shadow access complete in the second
       cycle, the readout and monitoring accesses after their wait states,
       each write in force afterwards on top of the reset values, the commit
       request made at once, each read with the reset value, every frame and
       event exact
     - passed
   * - ``meet_reset_drain``
     - a commit made by a resync, a second one deferred into the drain of a
       restart, injection on every crossing, a hot-tower window and the spy
       buffer armed, then a reset of four cycles in the second drain slot,
       before the deferred commit, and a start from a crossing-zero
     - ``CTRL``, ``STATUS``, the commit counters, the shadow, ``IRQ_STATUS``
       and the monitoring controls at their reset values, every crossing
       after the reset under the reset settings and not injected, every
       frame exact
     - passed
   * - ``meet_commit_copy``
     - ``COMMIT_REQUEST`` written again in the copy cycle t(k) + 1 of a
       resync commit in slot k, with a shadow write at t(k) + 7 and a resync
       in slot k + 2, then written again in the cycle t(k) of the resync
       sample of another commit, with a shadow write at t(k) + 7 and a resync
       in slot k + 7
     - both writes taken by the commit being made, so ``CTRL`` reads 0 after
       each, both shadow writes accepted, the later resyncs commit nothing and
       defer nothing, and the epoch of the frames flips twice. Every frame
       exact, ``COMMIT_COUNT``, ``DEFER_COUNT`` and ``JET_SEED`` as the model
       gives them
     - passed
   * - ``meet_irq_first``
     - a write of 1 to one ``IRQ_STATUS`` bit completing in the first cycle
       of the window of a new cause of that bit, for ``CZ_IGNORED`` (a
       crossing-zero at phase 4), ``COMMIT_DONE`` (the copy of a resync
       commit), ``WINDOW_ERROR`` (an accept at L 1), ``LINK_ERROR`` (a CRC
       error) and ``HOT_TOWER`` (a window of one crossing with threshold 1),
       ``IRQ_STATUS`` read once the window has passed
     - the bit set after each meet, because the cause comes in the cycle of
       the clear or later, and every frame and event exact. The model alone
       leaves these reads open
     - passed
   * - ``meet_counts``
     - clearing writes of ``CZ_IGNORED_COUNT``, ``COMMIT_COUNT`` and
       ``DEFER_COUNT`` swept one cycle at a time from three cycles before the
       first cycle of their window to five after it (nine points each),
       against a crossing-zero at phase 4, the copy of a resync commit and a
       deferring resync, and reads of ``CZ_IGNORED_COUNT``, ``BCID`` and
       ``SLOT_INDEX`` swept across their windows
     - each counter 1 after a clear that completes before its window or in
       its first cycle and 0 after one that completes past it, each read old
       before its window and new after it, and within the bits that both
       values share inside it (33 reads exact, 13 on shared bits). The
       generator checks every read outside a window against the model
     - passed
   * - ``meet_readout_counts``
     - L 1 and W 1, so every accept is a window error of one crossing, and the
       stream held until the end. Clearing writes of
       ``RO_WINDOW_ERROR_COUNT`` while the derandomizer fills, then of
       ``RO_ACCEPT_COUNT`` and ``RO_DROP_COUNT`` once every accept is dropped,
       each set up 9 cycles before to 4 cycles after the accept at t(s), 14
       points a counter. Each write is keyed, so with any count of one to seven
       wait states one point completes at t(s) + 1 and one at t(s) + 5. The
       counter is read in the next slot
     - each read as the model gives it for the wait states seen: 1 after a
       clear completing by t(s) + 1, 0 after one from t(s) + 5, and 0 or 1
       (all other bits checked) in between. 27 reads keyed, every event exact
     - passed
   * - ``meet_commit_stop``
     - a commit request pending when a drained slot stops, with
       ``COMMIT_REQUEST`` written again to complete at the stop, at stop + 1
       (the copy cycle) and at stop + 2, and a commit deferred to the stop
       slot, with the write at stop + 1 and stop + 2. Each run switches the jet
       seed, and crossing 0 of the next start shows it
     - the write in the copy cycle taken by the commit (``CTRL`` 0 after it
       and ``COMMIT_COUNT`` one lower than with the write at stop + 2, which
       makes a new request), ``STATUS`` and ``DEFER_COUNT`` as the model
       gives them, every frame exact
     - passed
   * - ``meet_pattern_hold``
     - one link injected on every crossing from a fixed pattern, ``ENABLE``
       cleared within the slot of crossing N, then a keyed ``PATTERN`` write
       to a link that is not selected, set up 18 to 28 cycles after t(N), so
       that with any count of two to seven wait states one point completes at
       t(N) + 28 and one at t(N) + 29. The word is read back four slots later
     - ``pslverr`` of each write and the word read back as the model gives
       them for the wait states seen: refused up to t(N) + 28 and taken after
       it. Every frame exact
     - passed
   * - ``meet_hot_release``
     - one core tower active in crossings N to N + 2 and silent otherwise,
       ``HOT_CTRL`` at window 0, then a keyed write of window 3 and
       threshold 3 set up 10 to 21 cycles after t(N), so that one point
       completes at the release t(N) + 20 and one at t(N) + 21 with any count
       of one to seven wait states. ``HOT_MAP`` is read between the update
       that would follow N + 2 and the next one, and window 0 is written back
     - the tower hot when the write completes by t(N) + 20, so that N is
       counted in the new window, and not hot when it completes later (six
       reads keyed), every frame exact
     - passed
   * - ``meet_status``
     - twice, with the reads one cycle apart the second time: ``STATUS``
       read across a start from a crossing-zero, a resync commit, a deferring
       resync, the deferred commit, the start of a drain, the stop and a
       commit while waiting, from two cycles before each change to past its
       window
     - every read outside the windows of the specification (Registers)
       exact (28), and every read inside one checked on the bits that the
       window leaves fixed (30)
     - passed
   * - ``meet_throttle_clear``
     - L 1 and W 1, marks H 3 and Lw 2, two one-beat events held and the
       stream held except in ready pulses. Fifteen points, each an accept
       that takes ``throttle`` high and a pulse at phase 3 of the next slot k
       that takes it low again, so ``throttle`` is high at t(k) alone. A
       keyed clear of ``RO_THROTTLE_COUNT`` is set up 9 cycles before to 5
       after t(k), so that with any count one point completes at t(k) + 1,
       and the count is read in slot k + 1
     - each read as the model gives it for the wait states seen: 1 after a
       clear completing by t(k) + 1, 0 after one from t(k) + 6, and 0 or 1
       (all other bits checked) in between. ``throttle`` exact in every
       cycle, every event exact
     - passed
   * - ``meet_watermark``
     - L 1 and W 1, eleven one-beat events held and the stream held except in
       ready pulses. Eleven points, each a keyed ``RO_WATERMARK`` write that
       lowers H to the occupancy, set up 12 to 2 cycles before t(k), so that
       with any count one point completes at t(k) − 3, t(k) − 2 and t(k) − 1.
       A pulse in slot k + 1 sends one event, so ``throttle`` falls under the
       new Lw. ``RO_THROTTLE_COUNT`` is read after slot k + 1 and then cleared
     - each read as the model gives it for the wait states seen: 2 when the
       write completes by t(k) − 3, 1 from t(k) − 1, and 1 or 2 at t(k) − 2,
       ``throttle`` exact wherever every count gives one level
     - passed
   * - ``meet_monitor_first``
     - the clearing writes of ``monitor_meet`` across the steps of the three
       link counters, ``EG_RATE[1]``, ``JET_RATE``, ``SELFCHECK_COUNT`` and
       ``SELFCHECK_STATUS``, each keyed, so that with any count one point
       completes in the first cycle of the step's window (t(N) + 21 or
       t(N) + 41)
     - each read as the model gives it for the wait states seen, with the
       step kept by a clear in the first cycle of its window (49 points) and
       taken by one after the window, every frame exact
     - passed
   * - ``soak``
     - a working day in two runs of 2,400 and 1,600 crossings: occupancy
       shifts, retunes, link faults, accepts with ``random`` ready,
       monitoring reads and clears, spy captures, a forced self-check
       mismatch, a restart
     - every frame, event, record, read and ``irq`` check as the model gives
       them
     - passed
   * - ``soak_short``
     - the same day generator with another seed, runs of 1,500 and 900
       crossings
     - as ``soak``
     - passed
   * - ``readout_stale``
     - 1,120 crossings alternating dense, sparse and empty one pipeline depth
       apart, W 1 to 3, CRC errors on sparse towers
     - every event and record, so nothing of the older crossing on a row
       shows
     - passed
   * - ``readout_reset_stale``
     - three runs separated by resets right after an accept, rows read that
       were last written before a reset
     - every event and record, windows before the new start in error, events
       numbered from 0 after each reset
     - passed
   * - ``readout_reset_stale_random``
     - as ``readout_reset_stale`` with ``random`` ready and another seed
     - as ``readout_reset_stale``
     - passed
   * - ``sparse``
     - dense crossings each followed by one with a single tower or none, runs
       of empty crossings, lone candidates and jets, a masked link and a bad
       link on otherwise empty crossings, commits between dense and empty
       crossings
     - every frame exact, latency 54
     - passed
   * - ``link_realign``
     - seven links with one fault each around crossing-zeros: a stray header
       word before the crossing-zero frame of a down link (with a gap and
       right before the header), a crossing-zero frame missing a payload word,
       an aligned link whose frames move later at a crossing-zero, one that
       goes silent and returns earlier at a crossing-zero, a front end that
       misses a crossing-zero for 10 crossings, ``link_sof`` on a payload word
     - the bad flags of every frame, ``LINK_STATUS``, the three link
       counters and ``IRQ_STATUS.LINK_ERROR``, and the status and skew the
       case means every link to have in every crossing
     - passed
   * - ``eg_retune``
     - 20 e/γ menu commits under traffic (class thresholds and modes, quiet
       bound, band edges, ratio cuts, plane enables, self-check, geometry
       mask, EM row factors), 8 of them deferred with a second resync while
       deferred, a refused shadow write with every commit
     - every frame exact, with every crossing within six of a menu change
       chosen so that its objects or region codes differ under the other
       menu, and ``EG_RATE``, the self-check registers and the commit
       counters at the end
     - passed
   * - ``monitor_hot_links``
     - every core tower active, CRC errors, crossing mismatches, a drop, a
       mask and an unmask on the link of the first core tower, one fault kind
       per window of 8 crossings at a threshold of 6
     - ``HOT_MAP`` in every window, ``OCCUPANCY``, ``IRQ_STATUS.HOT_TOWER``
       and the link registers, with the towers of a bad or masked link never
       active
     - passed
   * - ``monitor_spy_down``
     - the spy buffer armed on the first link error over input links 34, 35,
       0 and 1, links 35 and 1 taken down by a lost header and a lost payload
       word and later carrying a CRC error and a crossing mismatch while down,
       then a CRC error on link 0
     - no capture while only down links are bad, every ``SPY_DATA`` word of
       the capture that follows the CRC error, ``SPY_CTRL``, ``SPY_STATUS``,
       ``IRQ_STATUS.SPY_DONE``, ``irq`` and the link counters
     - passed
   * - ``physics_pileup``
     - the 2,001 crossings of ``physics`` with a uniform background of EM
       energy 1 on every tower, then 3 from crossing 1,000, CRC errors and
       crossing mismatches on about 0.4% of the link frames, link 35 masked,
       subtraction enabled (``QUIET_THRESHOLD`` 28, ``MIN_COUNT`` 100,
       ``PILEUP_FALLBACK`` 160) and ``JET_SEED`` 20
     - every frame exact with P, Nq and the fallback flag in word 24, jets
       reduced by P, dropped and flagged, latency 54, output crossing number
       equal to the input plus six
     - passed
   * - ``pileup_known``
     - 40 crossings of one uniform tower code on all 576 towers, 10 codes in
       turn, with up to 20 hot super-towers at least two apart in the core
       or the whole grid, pile-up subtraction committed before the
       crossing-zero
     - every frame exact, and P, Nq, the fallback flag and the eight jet
       words also worked out by the generator from the tower codes, the
       super-tower count and the estimate formula, apart from the model
     - passed
   * - ``pileup_min_count``
     - Nq one below, at and one above ``MIN_COUNT`` (96), twice each, then a
       ramp of 60 crossings in which the quiet sums rise and Nq falls from
       108 to 84 and back
     - every frame exact, with the fallback value and flag below
       ``MIN_COUNT`` and the estimate at and above it, and Nq of every
       crossing as the generator counts it
     - passed
   * - ``pileup_all_quiet``
     - every super-tower quiet at ``QUIET_THRESHOLD`` 4095 and ``MIN_COUNT``
       144, all 144 sums at 4094 (the largest Σq, giving P 36,846), at 4093
       and at 0, and random sums below the threshold
     - every frame exact, P and Nq 144 as the generator works them out
     - passed
   * - ``pileup_none_quiet``
     - every super-tower sum at or above ``QUIET_THRESHOLD`` 40 with
       ``MIN_COUNT`` 0 and ``PILEUP_FALLBACK`` 0xFFFF, among them every sum
       equal to the threshold, a jet whose only saturated tower is a HAD
       layer in the halo and whose W is below the fallback, then every sum
       one below the threshold
     - every frame exact, Nq 0 with the fallback value and flag, the
       saturated jet dropped and with it the saturated bit of the header
       status, then Nq 144 with the estimate
     - passed
   * - ``pileup_bad_links``
     - the three links of halo row pair 11 masked, their unmask committed
       at a resync and their realignment at a crossing-zero, CRC errors on
       link 18 and on links 30 and 6 of one row pair, link 25 silent for 10
       crossings and aligned again at a crossing-zero, and crossing-number
       mismatches on link 14, each in its own crossings, over random
       pile-up with showers and jets
     - every frame exact, every link status as the case means, and Nq of
       every crossing equal to 144 less the excluded and the busy
       super-towers as the generator counts them, with P
     - passed
   * - ``pileup_jet_flag``
     - link 15 masked and CRC errors on link 32 in every other crossing,
       jets centred beside each of them (super-tower rows 2 to 4 and 7 to 9)
       and jets one row past their windows (rows 5 and 6), quiet sums near
       32 and jet windows poorer and richer than 9 times that
     - every frame exact, and the eight jet words worked out by the
       generator: ET W − P, the excluded flag in bit 26 where a row pair of
       the window has a bad or masked link, and the jets with W ≤ P dropped,
       with jets kept with the flag and jets dropped beside each bad link,
       and jets kept without the flag one row past them
     - passed
   * - ``pileup_drop_all``
     - pile-up subtraction with the estimate from a quiet outer ring and with
       the fallback (a flat field at the quiet threshold): crossings where
       every jet has W ≤ P, crossings with 9 to 13 jets of which 1 to 7 are
       reported, and crossings with one jet at W = P + 1 beside one at W = P,
       a CRC error on one core link in every fourth crossing of the ring
     - every frame exact, the number of jets found and reported in every
       crossing as the case means, and the excluded flag on some reported
       jet
     - passed
   * - ``pileup_plateau``
     - ties of 2 to 11 jets at equal W above P, at P and at P + 1, equal W
       from a peak alone and from a peak with a partner, towers with a
       saturated HAD layer at the centre of a jet window and beside it
     - every frame exact, ties reported in position order, no jet at W = P,
       ET 1 at W = P + 1, the saturation flag on every saturated jet
     - passed
   * - ``pileup_limits``
     - ``QUIET_THRESHOLD`` 4,095 with every quiet S at 4,094, the count of
       quiet super-towers that gives the highest P (119, P 36,850), no quiet
       super-tower, ``MIN_COUNT`` 0 with one quiet super-tower and with none,
       ``MIN_COUNT`` 255, ``FALLBACK`` 65,535 with windows at 65,535 and
       65,536, ``FALLBACK`` 0, a core-edge jet dropped by the fallback with
       the only saturated tower in its halo, and Nq one below, at and one
       above a ``MIN_COUNT`` of 96
     - every frame exact, P 36,846 from Nq 144 and a quiet sum of
       144 × 4,094, the fallback flag where Nq is below the minimum, header
       status bit 1 clear where the only saturated jet is dropped
     - passed
   * - ``pileup_retune``
     - 13 commits of ``PILEUP_CTRL`` and ``PILEUP_FALLBACK`` under traffic
       that enable, disable and retune the quiet threshold, the minimum and
       the fallback, one of them made while subtraction is disabled, 5 of
       them deferred with a second resync while deferred, a refused shadow
       write with every commit, CRC errors on single links, then a restart
       with subtraction enabled and 12 crossings after the next crossing-zero,
       and a reset in mid-traffic after which the settings return through a
       commit
     - every frame exact, with every crossing within six of a commit chosen
       so that its frame differs under the settings across the commit, the
       model frame of each such crossing equal to the one under its own
       settings and not the other (equal to both around the commit made while
       disabled), and the estimate of every enabled crossing different from
       that of the crossing before
     - passed
   * - ``pileup_disabled``
     - 281 crossings of the ``physics`` traffic with random CRC errors and
       crossing mismatches, a link that drops and aligns again, masked links,
       ``ENABLE`` clear with nonzero quiet threshold, minimum and fallback,
       and two commits that change them
     - every frame exact, and every expected frame equal to the one the model
       gives for the same stimulus with the pile-up registers left at reset
     - passed

The generator of the ``pileup_drop_all``, ``pileup_plateau``,
``pileup_limits``, ``pileup_retune`` and ``pileup_disabled`` tests builds every
frame a second time from its own estimate, apart from the model, and stops when
the two differ.

Every readout test reads ``RO_ACCEPT_COUNT``, ``RO_DROP_COUNT``,
``RO_WINDOW_ERROR_COUNT``, ``RO_WATERMARK`` and ``IRQ_STATUS`` at the end.
``readout`` and ``readout_full_occupancy`` run 10,000 crossings in ``make
test`` and ``make ci``. ``READOUT_CROSSINGS`` in the environment of the
generator sets their length, and ``make readout-full`` runs both with 100,000
crossings in ``build/readout_full`` with a run time limit of two hours.

The monitoring tests compare every register read that the model pins down.
The model writes ``x`` for a read that may complete while its register
changes, and the case notes give the number of reads checked and left
unchecked. The soak generator (``dv/model/ilmodel/gen_soak.py``) lays out the
slot blocks of a day first and then books the accesses into them, and builds
the day twice from its seed so that ``irq`` is checked wherever the first run
of the model pins it down. Its readout counters are read in pairs around
every fourth accept whose neighbouring slots are free, one read completing by
t(s) and the other from t(s) + 5.

Reduced build
~~~~~~~~~~~~~

``dv/tb/tests_reduced.list`` names the tests of the reduced build (ids
``top_reduced/<name>``). Each is the case of the model with the same name
written with ``--geometry reduced``.

.. list-table::
   :header-rows: 1
   :widths: 18 38 30 14

   * - Test
     - Drives
     - Checks
     - Result
   * - ``smoke``
     - the smoke case at reduced size
     - every frame exact, latency 54
     - passed
   * - ``physics``
     - 2,001 crossings of the physics generator on the 6 by 6 grid
     - every frame exact, latency 54
     - passed
   * - ``eg_priority``
     - the decoy patterns on the one region, every decoy assigning into the
       halo
     - every frame exact
     - passed
   * - ``physics_eg``
     - 2,001 crossings with e/γ showers in the core
     - every frame exact
     - passed
   * - ``regs``
     - the full-build case, with the shadow registers that the reduced build
       does not use
     - every read back as written
     - passed
   * - ``restart_edges``
     - the full-build case at reduced size
     - as in the full build
     - passed
   * - ``restart_stop``
     - the full-build case with L 4 and W 1, and L 5 for the commits at the
       stop
     - as in the full build
     - passed
   * - ``restart_slot_regs``
     - the full-build case at reduced size
     - as in the full build
     - passed
   * - ``monitor_meet``
     - the full-build case at reduced size
     - as in the full build
     - passed
   * - ``monitor_meet_spy``
     - the full-build case at reduced size
     - as in the full build
     - passed
   * - ``monitor_meet_inject``
     - the full-build case at reduced size
     - as in the full build
     - passed
   * - ``monitor_meet_irq``
     - the full-build case at reduced size
     - as in the full build
     - passed
   * - ``monitor_meet_irq_mon``
     - the full-build case at reduced size
     - as in the full build
     - passed
   * - ``monitor_meet_irq_ctl``
     - the full-build case at reduced size
     - as in the full build
     - passed
   * - ``monitor_meet_irq_ro``
     - the full-build case, the derandomizer filled by 15 or 16 window errors
       at L 1, and by 16 accepts at L 4 and W 1 before the drops
     - as in the full build
     - passed
   * - ``monitor_meet_select``
     - the full-build case at reduced size
     - as in the full build
     - passed
   * - ``monitor_small``
     - link counters, hot towers, a spy capture from a wrapping link base,
       injection with readout, reads of planes and links the build lacks
     - every read and record as the model gives it
     - passed
   * - ``readout_small``
     - L 4 and W 1 with a held stream, drops, window errors, W 0, accepts in
       a restart drain
     - every event and record
     - passed
   * - ``readout_throttle``
     - accepts into a held stream at the reset marks until 16 crossings are
       held, a release, then only H written
     - ``throttle`` where the model pins it down, ``RO_OCCUPANCY``,
       ``RO_THROTTLE_COUNT`` and ``RO_WATERMARK``
     - passed
   * - ``readout_reset_access``
     - the full-build case with L 4, W 1 and marks of 2 and 1
     - as in the full build
     - passed
   * - ``soak``
     - the full-build day at reduced size with L 4 and W 1
     - as in the full build
     - passed
   * - ``soak_short``
     - the full-build day of ``soak_short`` at reduced size
     - as in the full build
     - passed
   * - ``readout_stale``
     - 240 crossings with the four-row pipeline, L 4 and W 1
     - as in the full build
     - passed
   * - ``readout_reset_stale``
     - five runs at L 4 and W 1, rows 0 to 3 read right after the resets
     - as in the full build
     - passed
   * - ``readout_reset_stale_random``
     - the same with ``random`` ready and another seed
     - as in the full build
     - passed
   * - ``sparse``
     - the full-build case on the 6 by 6 grid, 186 crossings
     - as in the full build
     - passed
   * - ``restart_stop_irq``, ``readout_release_edge``,
       ``readout_reset_held``, ``readout_throttle_edge``
     - the full-build cases at reduced size, the derandomizer of
       ``readout_release_edge`` filled by 16 events
     - as in the full build
     - passed
   * - ``meet_start``, ``meet_counts``, ``meet_reset_access``,
       ``meet_reset_drain``, ``meet_commit_copy``, ``meet_irq_first``,
       ``meet_readout_counts``, ``meet_commit_stop``, ``meet_pattern_hold``,
       ``meet_hot_release``, ``meet_status``, ``meet_throttle_clear``,
       ``meet_watermark``, ``meet_monitor_first``
     - the full-build cases at reduced size, the derandomizer of
       ``meet_readout_counts`` filled by 16 window errors
     - as in the full build
     - passed
   * - ``link_realign``, ``eg_retune``, ``monitor_hot_links``
     - the full-build cases at reduced size
     - as in the full build
     - passed
   * - ``monitor_spy_down``
     - the full-build case at reduced size, over input links 6, 7, 0 and 1
     - as in the full build
     - passed
   * - ``pileup_small``
     - 461 crossings over the nine super-towers: all quiet, a central jet,
       sums on the quiet threshold, busy grids on the fallback, none quiet, a
       CRC error or crossing mismatch on one link, a jet saturated by a halo
       tower, random mixtures, a link down for five crossings every 50, link
       4 injected on every tenth crossing (once while it is down), and
       ``PILEUP_FALLBACK`` raised from 200 to 65535 by a commit at a resync
     - every frame exact, with every Nq from 0 to 9, excluded super-towers,
       flagged and dropped jets, saturated jets dropped on the fallback with
       header status bit 1 clear, latency 54
     - passed
   * - ``pileup_known``, ``pileup_min_count``, ``pileup_all_quiet``,
       ``pileup_none_quiet``, ``pileup_bad_links``
     - the full-build cases on the 9 super-towers of the reduced build, with
       ``MIN_COUNT`` 2 in ``pileup_known``, 6 in ``pileup_min_count``, 9 in
       ``pileup_all_quiet`` and 4 in ``pileup_bad_links``, and the masked
       halo row pair on links 2, 5 and 8
     - as in the full build
     - passed
   * - ``pileup_disabled``
     - the full-build case at reduced size
     - as in the full build
     - passed
   * - ``pileup_limits``, ``pileup_retune``
     - the full-build cases at reduced size, 9 super-towers, a ``MIN_COUNT``
       of 6 in ``pileup_limits``, where the highest P is 36,846 from Nq 9
     - as in the full build
     - passed

Unit testbenches
~~~~~~~~~~~~~~~~

Every folder of ``dv/unit`` holds one testbench (id ``unit/<unit>``). Where a
``tb_reduced.f`` lies beside it, it builds the same testbench at reduced size
(id ``unit/<unit>_reduced``), and ``tb_layout.f`` of il_ro_buf builds it at
its layout size (``unit/ro_buf_layout``). Each testbench carries its own reference, written
from the specification, and binds the unit's checker modules.

.. list-table::
   :header-rows: 1
   :widths: 18 38 30 14

   * - Test
     - Drives
     - Checks
     - Result
   * - ``unit/ctl``
     - register access, byte strobes, unmapped and read-only addresses, the
       monitoring bus with wait states, resets of one cycle in every access
       phase and in a commit or restart, fast commands, crossing-zero off
       phase 0, the crossing wrap, commits, deferral, refused writes, restart
       and drain, ``BCID`` and ``SLOT_INDEX`` read in every cycle from the
       last drained slot through the stop cycle, a crossing-zero in it and
       the next start, clears meeting increments, ``irq``, counter
       saturation, ``PILEUP_CTRL`` and ``PILEUP_FALLBACK`` (reset, strobes,
       refusal, commit into both banks and into the idle bank, reads while
       waiting and running), then random traffic from three seeds
     - every output in every cycle against the cycle model
       ``tb_ctl_model.sv``
     - passed
   * - ``unit/eg_find``
     - single electrons, two-tower clusters, four neighbouring chips, halo
       rings, hadronic overlaps, a second quiet level, plane enables,
       self-check, random class maps, bank switches, resets in traffic, the
       priority decoys
     - every region code, cluster ET, saturation and quiet flag against the
       testbench's template function
     - passed
   * - ``unit/eg_find_reduced``
     - the same at 6 by 6 with two planes
     - as ``unit/eg_find``
     - passed
   * - ``unit/esum``
     - random crossings, every tower saturated, rounding of negative column
       sums, energy in the halo only, crossings right after reset, bank
       switches with two epochs in flight
     - ΣET, Ex, Ey and saturation against the testbench's sum rules
     - passed
   * - ``unit/esum_reduced``
     - the same at 6 by 6, where lane 1 carries no core column
     - as ``unit/esum``
     - passed
   * - ``unit/jet_find``
     - directed jets on the full and the 6 by 6 grid side by side (one
       super-tower, plateaus, saturation, core edge, energy below the e/γ
       thresholds), the seed at equality, epoch switches, resets, random maps
     - every jet beat against the testbench's jet rules and hand-written
       expectations
     - passed
   * - ``unit/lib``
     - random and same-address traffic on both RAM wrappers, clock gate
       enables changing in both clock phases
     - read data against reference memories, array clock edges only on
       accesses, no race between the gated and the main clock
     - passed
   * - ``unit/lnk_rx``
     - skews 0 to 8, CRC and crossing-number errors, frames one word early
       and nine words late, cut frames and holes, alignment frames with
       errors, orbits of 13 and 14, link mask commits, pattern injection,
       resets at every slot phase, restart, the crossing-counter wrap at skew
       0, random traffic
     - released towers and link statuses against the alignment reference,
       masked receivers holding still
     - passed
   * - ``unit/lnk_rx_reduced``
     - the same at reduced size
     - as ``unit/lnk_rx``
     - passed
   * - ``unit/mon``
     - register map, link counters, rates and self-check, hot towers, spy
       captures, pattern injection and its refusal window, reset in
       mid-traffic
     - every read, interrupt cause and injected selection against the
       testbench's reference
     - passed
   * - ``unit/mon_reduced``
     - the same at reduced size
     - as ``unit/mon``
     - passed
   * - ``unit/obj_sort``
     - all-equal keys, few candidates, saturated keys, a candidate at every
       group position, random keys at the chip's pace, resets, on 8 rows and
       1 row side by side
     - both object lists against a plain sort
     - passed
   * - ``unit/out_fmt``
     - 351 crossings of random objects, codes, sums and link statuses on two
       banks
     - every word of every frame from t(N) + 54 against the frame layout
     - passed
   * - ``unit/ro_buf``
     - 17 cases: registers at reset, windows before the start, full
       occupancy, random backpressure, a full derandomizer, an accept beside a
       last beat, throttle, ``RO_WATERMARK`` writes completing from four
       cycles before to one after a slot start, L and W changes with accepts
       pending, window limits, a restart drain, accepts closer than three
       slots, copies overtaken by writes, zero words, clears meeting
       increments, a reset in mid-event, an accept in the first cycle after a
       one-cycle reset
     - every event beat for beat against the predicted event, counters,
       ``throttle`` and the stream rules
     - passed
   * - ``unit/ro_buf_reduced``
     - the same cases at reduced size
     - as ``unit/ro_buf``
     - passed
   * - ``unit/ro_buf_layout``
     - the same cases at the size of ``make pnr BLOCK=il_ro_buf``
       (``ROWS=6 COLS=6 HALO=1 PIPE_DEPTH=512 DERAND_EVENTS=16``), where
       every pipeline row is one word of four towers
     - as ``unit/ro_buf``
     - passed
   * - ``unit/twr_cal``
     - every code against every factor on both layers, coder corners, the
       second quiet level, random traffic with resets and bank switches
     - every tower beat against the calibration formula and the class coder
     - passed

Model checks
~~~~~~~~~~~~

The model has its own checks, the ``check_*`` functions of the files in
``dv/model/tests``. ``make test`` runs them as two tests without a simulation.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - Runs
     - Result
   * - ``model/regs``
     - ``check_regs.py`` as a script (see `Register map`_)
     - passed
   * - ``model/selftest``
     - ``python3 -m ilmodel.selftest`` with ``PYTHONPATH=dv/model``, every
       ``check_*`` function of every file below
     - passed

.. list-table::
   :header-rows: 1
   :widths: 18 66 16

   * - File
     - Checks
     - Functions
   * - ``check_regs.py``
     - the register tables of the specification against
       ``include/il_l1calo_regs.h`` and ``regs.py``, full and reduced build
     - 3
   * - ``check_chip.py``
     - alignment window and status order, masked links, commit deferral,
       restart drain and stop, commands in the stop cycle, a deferred commit
       at the stop, reset of frames in flight, stimulus rules, text round
       trip, determinism
     - 12
   * - ``check_classes.py``
     - the class coder against a hand-worked menu, the reset menu, inclusive
       band edges
     - 3
   * - ``check_crc.py``
     - the CRC-16/CCITT-FALSE check value, word order, agreement of the two
       implementations, an empty payload
     - 4
   * - ``check_meet.py``
     - a commit request completing 0 to 3 cycles before the crossing-zero
       that starts the slot, with and without a resync in its sample, a
       request written again in the copy cycle of a resync commit and one
       cycle later, an access held through a reset and its text form
     - 5
   * - ``check_physics.py``
     - isolated towers, pairs across region rows, spoiled rings and quiet
       levels, disabled planes and self-check, halo assignment, jets, sum
       rounding, output words
     - 8
   * - ``check_pileup.py``
     - the estimate on a uniform background and around the quiet threshold,
       Nq below, at and above the minimum count, a minimum of 0, all and none
       quiet, an excluded halo row for every bad status, exclusion and the
       excluded flag against the link rule of the specification for every
       link, R(n) against exact fractions, the widths at their limits, the
       drop at the tail, jet words beside a CRC error, the disabled case and
       the reduced build
     - 12
   * - ``check_readout.py``
     - record layout, window edges, windows before a restart, drops while
       held and after a release, accepts too close, library frames, throttle
       while held, lost records, the copy sequence and its restart at a
       reset, a free stream at reset, the reduced layout, the
       ``RO_WATERMARK`` reset of each build, reads in a block, a counter clear
       meeting an accept
     - 17
   * - ``check_towers.py``
     - energy decode, layer ET, saturation, link and geometry overrides,
       payload packing, masks from NumPy values
     - 7
   * - ``check_trigger.py``
     - no two templates of one plane assign into one region, assigned towers
       two apart, the decoy combinations and priority patterns of
       `Cluster ET priority`_
     - 4

Cluster ET priority
-------------------

The specification orders the six templates that can assign into a region, and
the first of them that fires in the winning plane and assigns into the region
gives the cluster ET and saturation flag. Within one plane at most one of the
six ever assigns into a region, so the order never has to choose between two
assigning templates. The model check ``dv/model/tests/check_trigger.py`` shows
this by enumeration with the model's template function. For each pair of
positions, every tower of the two inner 2 by 2 blocks is set to E or Q and
every other tower to Q. Q is the most favourable value there, because the
template function reads a tower outside the inner block only through its Q
flag. A second enumeration sets E or Q on every tower of a block of four rows
and three columns, which holds the inner towers of any two templates whose
assigned towers could be neighbours. In every pattern the towers that two
fired templates assign to are at least two rows or two columns apart, and the
four towers of a region are neighbours.

.. list-table:: Pairs of priority positions that never assign into one region
   :header-rows: 1

   * - Positions
     - Second template offset (rows, columns)
     - Reason
   * - 1 and 2, 2 and 3, 4 and 5, 5 and 6
     - (1, 0)
     - the two templates never fire together
   * - 1 and 4, 2 and 5, 3 and 6
     - (0, 1)
     - the two templates never fire together
   * - 2 and 4, 3 and 5
     - (−1, 1)
     - the two templates never fire together
   * - 1 and 3, 4 and 6
     - (2, 0)
     - both fire only with their assigned towers at least two rows apart
   * - 1 and 5, 2 and 6
     - (1, 1)
     - as above
   * - 1 and 6
     - (2, 1)
     - as above
   * - 3 and 4
     - (−2, 1)
     - as above

The order still decides which templates are passed over. A template of the
winning plane may fire and assign into the region above or below, or into the
halo, and a template of a lower plane may fire as well. The directed cases put
such a decoy beside the assigning template in every combination that the
template function allows. The same model check finds these combinations by
enumerating class 0, the class of a lower plane and the class of the winning
plane on the inner towers of each pair of templates, on the one region of the
reduced build, whose six templates are all its templates. Positions 2 and 5
assign into the region whenever they fire, so they are never decoys.

.. list-table:: Decoy patterns
   :header-rows: 1

   * - Decoy position
     - Assigns to
     - Assigning positions
   * - 1
     - its B1, in the region above
     - 3, 5, 6
   * - 4
     - its B1, in the region above
     - 3, 6
   * - 6
     - its C1, in the region below
     - 1, 2

Each combination is used with the decoy in the winning plane and in a lower
plane, which gives fourteen patterns. In eight of them the decoy comes ahead
of the assigning template (1 before 3, 5 and 6, and 4 before 6). A design that
took the first fired template of the winning plane would report a decoy of
that plane, and one that took the first fired template of any plane would also
report a lower-plane decoy. In the other six patterns the decoy comes after the
assigning template (4 after 3, and 6 after 1 and 2), which catches the same
mistakes made with the order reversed. A design that only permutes the order
and keeps the assignment and plane conditions gives the same cluster ET in
every case, because at most one template assigns into a region. The inner sums
of the decoy and the assigning template differ, and one saturated tower lies in
exactly one of the two, so a wrong choice shows in the cluster ET and in the
saturation flag.

The unit testbench ``dv/unit/eg_find`` plays every pattern at an inner region
and at the core edge, where the decoy assigns into the halo, with the
saturated tower once in each template (56 crossings in the full build, 28 on
the one region of the reduced build). It checks with its own template function
that the decoy fires and assigns outside the region, and compares the region
with its reference and with the inner sum and flag of the assigning template.
The top-level test ``eg_priority`` does the same through the chip. There a
saturated EM layer is always coded to the class of the winning plane, so a
lower-plane decoy carries no saturated tower.

Every case written by the model has a note that counts, over its crossings,
the regions with a candidate, the regions with more than one template of the
winning plane assigning into them and their positions, the regions where a
template ahead of the assigning one fired in the winning plane and assigned
elsewhere, and those where one fired in another plane.

Register map
------------

The test ``model/regs`` (``dv/model/tests/check_regs.py``) compares the
register tables of the interface specification with the register header
``include/il_l1calo_regs.h`` and with the register definitions of the model
(``dv/model/ilmodel/regs.py``). It runs without a simulation and fails on any
difference in either direction. A table row, a header line or an expression
that it cannot read fails the test, and so does a header constant that it
cannot place.

.. list-table::
   :header-rows: 1

   * - Source
     - Compared
   * - control, shadow, readout and monitoring tables
     - name, address of every index, access, bit position and width of every
       field, reset value, values listed for a field
   * - header
     - every address macro over the index ranges of the specification, field
       shift and mask, reset (every nonzero reset must be stated), index
       ranges given in comments, the section and counter group of each
       register, sizes, the link and group bit helpers, the field value
       constants, the range bounds and the counter limit
   * - ``regs.py``, full build
     - addresses and names of the control and shadow registers, implemented
       bits, reset values, the bit constants of ``CTRL``, ``STATUS`` and
       ``IRQ_STATUS``, the read-only and counter lists, the range bounds
   * - ``regs.py``, reduced build
     - the same, against the shadow registers of the full build, which every
       build keeps and reads back as written

Where the specification names a field or value only by a symbol or in words,
the test holds the header's name for it.

.. list-table::
   :header-rows: 1

   * - Header name
     - Specification
   * - ``LINK_STATUS_CODE``
     - status of the last crossing (bits 2:0)
   * - ``RO_WATERMARK_HIGH``, ``RO_WATERMARK_LOW``
     - the marks H and Lw
   * - ``LINK_BCID_ERROR``
     - status crossing mismatch
   * - ``SPY_SOURCE_OUTPUT``
     - source 0, object links

A field described in words matches a header name whose words occur in order
in the description outside its parentheses (``SPY_CTRL`` bits 15:8, input
link select base B, match ``BASE``). Comments of the header are read only for
index ranges (``c = 1 to 6``), the section headings and the counter group.
The header states nothing of the reduced build, and the test fails if it
mentions it.

The test does not compare the following:

* The readout and monitoring registers of the model, which are defined in
  ``readout.py`` and ``monitor.py`` and not in ``regs.py``.

Bound checkers and formal properties
------------------------------------

The design carries its assertions in bound checker modules, listed in
``rtl/il_l1calo_chk.f`` and built into every top-level test with
``--assert``. The proofs run on the reduced build with SymbiYosys, and each
property is also written as concurrent SVA in a checker. Depths and results
are given under `Formal proofs`_.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit
     - Checker
     - Proof
   * - plane exclusivity: no two planes give an E-flag to one region
     - eg_find
     - ``il_eg_find_chk`` (``plane_exclusive``)
     - ``eg_exclusive.sby``
   * - alignment never mixes crossings
     - lnk_rx
     - ``il_lnk_rx_prop``
     - ``lnk_rx_align.sby``
   * - fixed latency: the output frame of crossing N starts at t(N) + 54
     - top
     - ``il_latency_prop``
     - ``latency.sby``
   * - readout in order, nothing lost or duplicated, every record of its own
       window slot and with its own crossing, ``m_axis_tlast`` on the last beat
     - ro_buf
     - ``il_ro_buf_prop``, ``il_ro_buf_record_prop``, ``il_ro_buf_chk``
     - ``ro_order.sby``
   * - atomic shadow commit
     - ctl
     - ``il_ctl_prop``
     - ``ctl_commit.sby``
   * - monitoring counters, status bits, spy capture and interrupt
     - mon, ctl
     - ``il_mon_prop``, ``il_mon_counter_prop``, ``il_mon_selfcheck_prop``,
       ``il_mon_hot_prop``, ``il_ctl_irq_prop``
     - ``mon.sby``
   * - register counters, each raised exactly by its cause
     - ctl, ro_buf
     - ``il_reg_counter_prop``, ``il_ctl_counter_prop``,
       ``il_ro_buf_counter_prop``
     - ``counters.sby``

Running
-------

``make test`` builds the testbench from ``dv/tb/tb.f`` and from
``dv/tb/tb_reduced.f``, generates each case with ``dv/tb/gen.sh`` and runs it
with random initial state, as described in the build flow. One test can be run
by hand from the repository root:

.. code-block:: none

   verilator --binary --timing --assert --x-assign unique --x-initial unique \
             -f dv/tb/tb.f --top-module tb_l1calo -Mdir build/tb/obj --build-jobs 2
   PYTHONPATH=dv/model python3 -m ilmodel.gen --test smoke --out build/tb/smoke
   build/tb/obj/Vtb_l1calo +verilator+rand+reset+2 +test=smoke +casedir=build/tb/smoke

The reduced build is run the same way with ``-f dv/tb/tb_reduced.f`` and
``--geometry reduced``.

``make test TESTS=model/regs`` runs the register map test alone, which takes
about two seconds.

.. list-table:: Plusargs
   :header-rows: 1

   * - Plusarg
     - Meaning
   * - ``+casedir=<dir>``
     - folder of the case, required
   * - ``+test=<name>``
     - test name for the report and the default ready pattern
   * - ``+ready=<pattern>``
     - ``always``, ``random`` or ``stall``

Formal proofs
-------------

The proofs run SymbiYosys on the reduced build (``ROWS`` = ``COLS`` = 6,
``HALO`` = 2, ``PLANES`` = 2). Each property is written once, as clocked
``assert property`` statements of one expression in a checker module in
``dv/formal``. A harness instantiates the design with free inputs and binds the
checker in, and the same checker is bound into the simulation builds through
``dv/formal/props.f``. A checker parameter selects the form. In a proof the
checker follows one link and skew, or one bit of the settings, chosen by the
solver, and in simulation it follows every link, every skew and every bit.
``read_slang`` ignores the ``anyconst`` attribute, so a solver choice is a
register that holds its unconstrained initial value.

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``il_slot_ref.sv``
     - reference model of the slot timing at the ports
   * - ``il_apb_assume.sv``
     - APB protocol assumptions for the harnesses
   * - ``il_l1calo_harness.sv``
     - ``il_l1calo`` at reduced size with free inputs
   * - ``il_lnk_rx_harness.sv``
     - ``il_ctl`` and ``il_lnk_rx`` wired as in ``il_l1calo``, any ``COLS``
   * - ``il_ctl_harness.sv``
     - ``il_ctl`` with free inputs
   * - ``il_lnk_rx_prop.sv``, ``il_lnk_rx_prop_frame.sv``
     - alignment checker and its frame chain for one skew
   * - ``il_latency_prop.sv``
     - latency checker
   * - ``il_ctl_prop.sv``
     - commit checker
   * - ``il_ro_buf_harness.sv``
     - ``il_ro_buf`` at reduced size with free inputs, or with ``RECORDS`` in
       the environment given under `Readout records`_. A register request is
       held with its address, direction, data and strobes until ``ready``, as
       ``il_ctl`` drives it. ``RESETS`` frees ``rst`` after the first cycle.
   * - ``il_ro_buf_prop.sv``
     - readout order, header and record framing checker
   * - ``il_ro_buf_clock_gate.sv``
     - ungated stand-in for ``il_clock_gate``, used by every proof that holds
       a RAM wrapper or a gated register bank of ``il_mon``, so that no proof
       has a derived clock
   * - ``il_l1calo_ungated.f``
     - the file list of ``rtl/il_l1calo.f`` with that stand-in, read by the
       alignment and latency proofs
   * - ``il_ro_buf_record_prop.sv``
     - record contents of one slot chosen by the solver, proofs only
   * - ``il_mon_harness.sv``
     - ``il_mon`` at reduced size with free inputs, a slot that starts and
       stops at will and releases at least a slot apart
   * - ``il_mon_prop.sv``
     - monitoring checker at the unit bus: link counters, link-error cause,
       spy capture and pattern write refusal
   * - ``il_mon_counter_prop.sv``, ``il_mon_selfcheck_prop.sv``,
       ``il_mon_hot_prop.sv``
     - checkers bound into every ``il_mon_counter``, into ``il_mon_rate`` and
       into ``il_mon_hot``
   * - ``il_ctl_irq_prop.sv``
     - ``IRQ_STATUS``, ``IRQ_ENABLE`` and ``irq`` checker at the APB port
   * - ``il_reg_counter_prop.sv``
     - counter checkers, one bound per counter register into ``il_ctl`` and
       into ``il_ro_buf_regs``
   * - ``il_ctl_counter_prop.sv``, ``il_ro_buf_counter_prop.sv``
     - causes of the control and readout counters at the ports of ``il_ctl``
       and ``il_ro_buf``, each feeding an ``il_reg_counter_prop``
   * - ``il_*_prop_bind.sv``
     - ``bind`` statements for simulation
   * - ``props.f``
     - the checkers and their ``bind`` files, for the simulation builds
   * - ``eg_exclusive.sv``
     - ``il_eg_find`` at reduced size with free inputs and the plane
       exclusivity assertion
   * - ``lnk_rx_align.sby``, ``latency.sby``, ``ctl_commit.sby``,
       ``ro_order.sby``, ``eg_exclusive.sby``, ``mon.sby``, ``counters.sby``
     - the proofs, with the ``bind`` statements of the proof form inline

Environment
~~~~~~~~~~~

``rst`` is high in the first cycle and free afterwards. The APB inputs follow
the protocol, which ``il_apb_assume`` states as assumptions. A setup phase is
followed by an access phase, and the address, data, strobes and direction hold
until ``pready``. Every
other input is free, including the link inputs, ``fast_cmd`` and the APB
addresses and data.

The port-level slot timing comes from a reference model, ``il_slot_ref``,
which follows the specification from ``fast_cmd``, ``rst`` and completed
writes of ``CTRL.RESTART``. It gives t(N), the crossing number, the slot index
and whether a crossing-zero was acted on. A restart takes effect at the first
phase 0 from the cycle in which its write completes, so a write completing at
phase 0 drains that slot, and a write completing in the cycle of the
crossing-zero that starts the slot is ignored. A crossing-zero in the cycle in
which the slot stops is ignored. The slot index after a restart continues with
the index of the last draining slot plus one. No restart or crossing-zero input
is left out of the proofs on ``il_l1calo``.

Proof results
~~~~~~~~~~~~~

Every task ran at its CI depth (``FORMAL_DEPTH=ci``) in the formal phase of
the CI run named under `Tests`_, with a limit of 3,600 s a task
(``build/formal/results.tsv``).

The 27 tasks of release 1.0 also ran at the depth of the fifth column with
``make formal JOBS=2`` (``FORMAL_DEPTH=full``) and the same limit on commit
7c7050a, before pile-up subtraction. All 27 passed in 762 s of wall time and
1,499 s of processor time. ``make formal`` has not run on the pile-up RTL, so
the last column gives that run, and ``not run`` for the three ``ctl_commit``
tasks ``bit1291``, ``bit1307`` and ``bit1327`` that probe the pile-up settings.
All 30 tasks passed at their CI depth in the CI run (1,680 s of wall time,
3,682 s of processor time).

A bounded task passes when no assertion fails up to its depth, an unbounded
task is proved, and a cover task passes when every cover statement is reached.
``build/formal/results.tsv`` gives the processor time of each task.

.. list-table::
   :header-rows: 1
   :widths: 13 15 25 11 9 9 9 9

   * - Task
     - Harness
     - Property
     - Engine
     - Depth, ``make formal``
     - Depth, CI
     - Result, CI
     - Result, ``make formal``
   * - ``lnk_rx_align`` ``link0``
     - ``il_l1calo_harness``
     - alignment never mixes crossings, link 0
     - abc bmc3
     - 45
     - 36
     - passed
     - passed
   * - ``lnk_rx_align`` ``link4``
     - ``il_l1calo_harness``
     - the same, link 4
     - abc bmc3
     - 45
     - 36
     - passed
     - passed
   * - ``lnk_rx_align`` ``link8``
     - ``il_l1calo_harness``
     - the same, link 8
     - abc bmc3
     - 45
     - 36
     - passed
     - passed
   * - ``lnk_rx_align`` ``any``
     - ``il_l1calo_harness``
     - the same, any of the nine links
     - abc bmc3
     - 30
     - 30
     - passed
     - passed
   * - ``lnk_rx_align`` ``wide4``
     - ``il_lnk_rx_harness``, ``COLS`` = 24
     - the same, link 4 with eight payload words in the grid
     - abc bmc3
     - 36
     - 30
     - passed
     - passed
   * - ``latency`` ``bmc``
     - ``il_l1calo_harness``
     - a header exactly at t(N) + 54 for every crossing and at no other time
     - abc bmc3
     - 130
     - 130
     - passed
     - passed
   * - ``ctl_commit`` ``bmc``
     - ``il_ctl_harness``
     - atomic shadow commit, a bit of the settings chosen by the solver
     - abc bmc3
     - 36
     - 24
     - passed
     - passed
   * - ``ctl_commit`` ``bit0``
     - ``il_ctl_harness``
     - the same for bit 0 of ``cfg_t``
     - abc pdr
     - unbounded
     - unbounded
     - proved
     - proved
   * - ``ctl_commit`` ``bit11``
     - ``il_ctl_harness``
     - the same for bit 11
     - abc pdr
     - unbounded
     - unbounded
     - proved
     - proved
   * - ``ctl_commit`` ``bit1086``
     - ``il_ctl_harness``
     - the same for bit 1086
     - abc pdr
     - unbounded
     - unbounded
     - proved
     - proved
   * - ``ctl_commit`` ``bit1290``
     - ``il_ctl_harness``
     - the same for bit 1290
     - abc pdr
     - unbounded
     - unbounded
     - proved
     - proved
   * - ``ctl_commit`` ``bit1291``
     - ``il_ctl_harness``
     - the same for bit 1291
     - abc pdr
     - unbounded
     - unbounded
     - proved
     - not run
   * - ``ctl_commit`` ``bit1307``
     - ``il_ctl_harness``
     - the same for bit 1307
     - abc pdr
     - unbounded
     - unbounded
     - proved
     - not run
   * - ``ctl_commit`` ``bit1327``
     - ``il_ctl_harness``
     - the same for bit 1327
     - abc pdr
     - unbounded
     - unbounded
     - proved
     - not run
   * - ``ro_order`` ``bmc``
     - ``il_ro_buf_harness``
     - readout in order, nothing lost or duplicated, dropped flag at every gap, header slot and W
     - abc bmc3
     - 17
     - 16
     - passed
     - passed
   * - ``ro_order`` ``small``
     - ``il_ro_buf_harness``, ``DERAND_EVENTS`` = 1
     - the same with a one-event derandomizer
     - abc bmc3
     - 18
     - 17
     - passed
     - passed
   * - ``ro_order`` ``records``
     - ``il_ro_buf_harness`` with ``RECORDS``, ``DERAND_EVENTS`` = 1
     - the same with records: each of its own window slot, lost records empty, bitmap and code lanes, ``m_axis_tlast`` on the last beat
     - abc bmc3
     - 74
     - 54
     - passed
     - passed
   * - ``ro_order`` ``contents``
     - as ``records``
     - every record of one slot chosen by the solver carries that slot's release
     - abc bmc3
     - 74
     - 54
     - passed
     - passed
   * - ``ro_order`` ``cover``
     - as ``records``
     - an event whose last record is not lost and has nonzero towers (cover, step 73 only)
     - smtbmc boolector
     - 74, step 73 only
     - 74, step 73 only
     - every cover reached
     - every cover reached
   * - ``eg_exclusive`` ``prove``
     - ``eg_exclusive``
     - no two planes give an E-flag to one region
     - abc pdr
     - unbounded
     - unbounded
     - proved
     - proved
   * - ``eg_exclusive`` ``cover``
     - ``eg_exclusive``
     - each plane flags a region in normal mode (cover)
     - smtbmc yices
     - 20
     - 20
     - every cover reached
     - every cover reached
   * - ``mon`` ``counters``
     - ``il_mon_harness``
     - the 31 monitoring counters stop at their maximum, and a clear meeting a step leaves the step
     - smtbmc yices, k-induction
     - unbounded, induction length 6
     - the same
     - proved
     - proved
   * - ``mon`` ``selfcheck``
     - ``il_mon_harness``
     - ``SELFCHECK_STATUS`` set only by a mismatch and cleared only by its write
     - abc pdr
     - unbounded
     - unbounded
     - proved
     - proved
   * - ``mon`` ``hot``
     - ``il_mon_harness``
     - hot-tower cause, ``HOT_CTRL`` write keeps the map and clears the counts
     - smtbmc bitwuzla, k-induction
     - unbounded, induction length 12
     - the same
     - proved
     - proved
   * - ``mon`` ``unit``
     - ``il_mon_harness``
     - link counters and ``LINK_STATUS`` of one link, link-error cause, spy capture rules, pattern write refusal
     - smtbmc yices, k-induction
     - unbounded, induction length 8
     - the same
     - proved
     - proved
   * - ``mon`` ``irq``
     - ``il_ctl_harness``
     - ``IRQ_STATUS`` set by its cause and cleared by a write of one, ``irq`` the OR of the enabled bits
     - abc pdr
     - unbounded
     - unbounded
     - proved
     - proved
   * - ``counters`` ``ctl``
     - ``il_ctl_harness``
     - the four control counters, and each steps exactly on its cause at the ports
     - smtbmc yices, k-induction
     - unbounded, induction length 8
     - the same
     - proved
     - proved
   * - ``counters`` ``ro_buf``
     - ``il_ro_buf_harness`` with ``RESETS``
     - the four readout counters, stepped by the unit's event nets
     - smtbmc yices, k-induction
     - unbounded, induction length 8
     - the same
     - proved
     - proved
   * - ``counters`` ``ro_buf_causes``
     - ``il_ro_buf_harness`` with ``RESETS``, ``DERAND_EVENTS`` = 1
     - each readout counter steps exactly with its cause at the unit inputs
     - abc bmc3
     - 16
     - 16
     - passed
     - passed
   * - ``counters`` ``ro_buf_cover``
     - as ``ro_buf_causes``
     - a drop, a window error, a throttled slot start and an event release (covers)
     - smtbmc yices
     - 16
     - 16
     - every cover reached
     - every cover reached


A task passes only on ``PASS`` from ``sby``, so a time-out, an undecided
result or a missing log fails it. The cover task of ``ro_order`` runs on
``smtbmc boolector``, because ``smtbmc yices`` did not reach its cover
statements within the CI time limit.

Checker assertions
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Checker
     - Assertions and covers
   * - ``il_lnk_rx_prop``
     - ``released_crossing_started``, ``released_good_has_frame``,
       ``released_good_header``, ``released_good_towers``,
       ``released_bad_zero``
   * - ``il_latency_prop``
     - ``header_exactly_at_latency``, ``header_with_valid``,
       ``no_header_in_reset``
   * - ``il_ctl_prop``
     - ``bank_quiet_in_flight``, ``epoch_fixed_in_slot``,
       ``commit_after_request``, ``shadow_held_while_pending``,
       ``stopped_commit_fills_both``, ``next_crossing_uses_copy``,
       ``next_crossing_flips_epoch``
   * - ``il_ro_buf_prop``
     - ``no_event_invented``, ``header_marked``, ``sent_in_accept_order``,
       ``dropped_flag_at_gap``, ``held_within_capacity``,
       ``header_slot_and_window``, ``header_last_only_if_error``,
       ``record_marked``, ``record_of_window_slot``, ``lost_record_empty``,
       ``lost_record_zero_beats``, ``bitmap_counts_towers``,
       ``code_lanes_filled``, ``last_on_event_end``, and the covers
       ``event_with_records`` and ``watched_record_sent``
   * - ``il_ro_buf_chk``
     - ``header_has_event``, ``header_in_accept_order``,
       ``drop_flag_marks_gap``
   * - ``il_ro_buf_record_prop``
     - ``record_after_release``, ``record_lost_only_if_overwritten``,
       ``record_statuses``, ``record_bitmap``, ``record_codes``
   * - ``eg_exclusive``
     - ``plane_exclusive``, and the covers ``first_plane_flag`` and
       ``last_plane_flag``
   * - ``il_mon_counter_prop``
     - ``count_held``, ``count_steps``, ``count_stops_at_max``,
       ``count_never_wraps``, ``clear_keeps_step``, in all 31 counters of the
       reduced build
   * - ``il_mon_selfcheck_prop``
     - ``selfcheck_set_by_mismatch``, ``selfcheck_rises_only_by_mismatch``,
       ``selfcheck_cleared_only_by_write``, ``selfcheck_cleared_by_write``,
       ``selfcheck_cause``
   * - ``il_mon_hot_prop``
     - ``hot_cause_with_new_tower``, ``hot_write_keeps_map``,
       ``hot_write_clears_counts``, ``hot_count_never_wraps``, and the
       induction helpers ``hot_count_within_window``,
       ``hot_window_count_bounded``, ``hot_full_window_ends``,
       ``hot_window_end_pending``
   * - ``il_mon_prop``
     - ``link_counter_read``, ``link_counter_clear_accepted``,
       ``link_status_read``, ``link_error_after_release``,
       ``link_error_raised``, ``spy_write_as_specified``,
       ``spy_quiet_when_frozen``, ``spy_rows_in_order``, ``spy_done_cause``,
       ``spy_status_read``, ``pattern_write_refusal``,
       ``pattern_read_allowed``, and the induction helpers
       ``link_counts_match``, ``released_state``, ``spy_state``,
       ``spy_reference_consistent``, ``inject_state``
   * - ``il_ctl_irq_prop``
     - ``irq_is_enabled_status``, ``irq_status_read``, ``irq_enable_read``,
       ``irq_write_accepted``
   * - ``il_reg_counter_prop``
     - ``count_held``, ``count_steps``, ``count_stops_at_max``,
       ``count_never_wraps``, ``clear_keeps_step``, ``count_read``,
       ``clear_accepted``, in ``CZ_IGNORED_COUNT``, ``DEFER_COUNT``,
       ``COMMIT_COUNT``, ``REFUSED_COUNT`` and the four readout counters,
       once with the unit's event net and once with the cause of
       ``il_ctl_counter_prop`` or ``il_ro_buf_counter_prop`` as the step
   * - ``il_ctl_counter_prop``
     - the induction helpers ``slot_state_matches``,
       ``drain_state_matches``, ``commit_state_matches``, ``steps_match``
   * - ``il_ro_buf_counter_prop``
     - the induction helpers ``occupancy_held``, ``window_state_matches``,
       ``occupancy_matches``, ``words_match``, and the covers
       ``drop_caused``, ``window_error_caused``, ``throttle_caused``,
       ``event_released``

Alignment
~~~~~~~~~

For each skew the checker follows the chain of frames that a link locked at
that skew would receive. A chain starts at a crossing-zero that the link can
align on (header in the crossing-zero's slot at that skew, nine consecutive
words with ``link_sof`` only on the header, crossing number 0, correct CRC).
It ends at a broken frame, a masked crossing, a reset or the stop after a
restart. The header of a frame at one skew falls in a payload cycle of the
frame at any other skew, so at most one chain is intact at a crossing, and its
frame is the one the specification assigns to the crossing. When
``il_lnk_rx`` releases a crossing on ``column``, the checker asserts that

* the reference started a crossing with that slot index and crossing number,
* a link released good has an intact chain, with a header crossing number
  equal to the crossing and a matching CRC,
* the towers of a good link equal the words of that frame, and the towers of
  a link that is not good are 0.

A link that the design reports down where the specification would align it is
not an error for this property. The link mask is read from the bank of the
crossing's epoch, as the slot interface gives it. Links selected for pattern
injection are not checked.

With the first crossing-zero in the cycle after reset, 45 cycles reach the
release of the first three crossings and the frames of the fourth, which reuse
the buffer of the first. 30 cycles reach the release of the first crossing.
Payload words whose column is ``COLS`` or more are not released, so in the
reduced build only words 1 and 2 reach ``column``. The ``wide4`` task checks
all eight words on ``il_ctl`` and ``il_lnk_rx`` alone with ``COLS`` = 24.

The proof leaves the CRC out of the chain and header checks (the checker's
``CRC`` parameter is 0), which keeps the depth within reach of the solver.
The simulation checker includes the CRC.

Latency
~~~~~~~

The checker keeps the crossings started by the reference model in the last 54
cycles and asserts that ``obj_sof`` is high exactly 54 cycles after each, with
``obj_valid``. A reset drops the crossings in flight. The first cycle of a
reset is not checked, because the outputs still show the state from before it.
The proof is bounded, because ``abc pdr`` does not converge on it. Its 130
cycles reach a restart, its six draining slots, the stop and the first
frame after the next crossing-zero.

Commit
~~~~~~

A crossing's life is six slots from its slot start. The checker asserts that a
bank changes only when no crossing of its epoch is alive, that the epoch of the
slot interface holds through each slot, that a commit follows a request, that
the shadow does not change between the request and the copy, that a commit
while stopped fills both banks and that the first crossing after a running
commit has the other epoch and reads a bank equal to the shadow as requested.

The settings record ``cfg_t`` has 1,328 bits. The bounded task compares one bit
chosen by the solver. Each unbounded task compares one fixed bit:
``readout_window[0]`` (bit 0), ``link_mask[0]`` (bit 11), ``selfcheck``
(bit 1086), the top bit of ``class_threshold[5]`` (bit 1290),
``pileup_fallback[0]`` (bit 1291), ``pileup_min_count[0]`` (bit 1307, reset
value 1) and ``pileup_enable`` (bit 1327, the top bit). All bits of a bank are
written together, so the timing assertions hold for the whole bank in the
unbounded tasks, while the copy assertions are unbounded only for those seven
bits.

A request written while one is pending is taken by that commit. A running
commit clears ``COMMIT_REQUEST`` one cycle before the bank is written, so a
request written in that cycle is a new one.

The tasks of ``ctl_commit`` were run again on the 1,328-bit record with
``FORMAL_DEPTH=ci bash scripts/formal.sh dv/formal/ctl_commit.sby``, one task
at a time. All eight passed in 484 s.

.. list-table::
   :header-rows: 1

   * - Task
     - Result
     - Time (s)
   * - ``bmc``, depth 24
     - passed
     - 180
   * - ``bit0``
     - proved
     - 41
   * - ``bit11``
     - proved
     - 36
   * - ``bit1086``
     - proved
     - 41
   * - ``bit1290``
     - proved
     - 50
   * - ``bit1291``
     - proved
     - 33
   * - ``bit1307``
     - proved
     - 54
   * - ``bit1327``
     - proved
     - 43

Monitoring
~~~~~~~~~~

``il_mon_harness`` gives ``il_mon`` the slot as ``il_ctl`` drives it, started
in any cycle and stopped at the end of any slot, with the test pulse free at
every slot start. A release sends column groups 0 and 1 on consecutive
cycles, and the next release comes at least nine cycles later. The unit bus
follows the control unit: a request holds its address, direction, data and
strobes until ready, drops in the cycle after ready and is low in reset. The
region, jet, link, object and injection request inputs and the
configuration banks are free. ``rst`` is high in the first cycle and free
afterwards.

The checkers keep references built from the unit's inputs and bus answers. A
write takes effect in its answer cycle. A link counter steps in the cycle
after the release, and a clearing write in that cycle leaves 1. The
link-error cause of a release may come in the release cycle or in the five
after it, which puts ``IRQ_STATUS.LINK_ERROR`` within t(N) + 21 to
t(N) + 26. The spy reference counts a slot start, a test pulse or a release
for an arming write answered in cycle c from c + 3, and starts the capture
at the first slot start after the trigger. An arming or disarming write in
the cycle of the last row wins, and no done cause is raised. The done cause
reaches the unit port one cycle after the last row. A pattern write
is refused while ``ENABLE`` is set and in the slot start of an injected
crossing and the 26 cycles after it, which ends the refusal at t(N) + 28.
``IRQ_STATUS`` is modelled at the APB port of ``il_ctl``, whose harness
leaves every interrupt cause free.

The k-induction tasks need helper assertions that compare each reference
with the unit's own registers (``link_counts_match``, ``spy_state``,
``inject_state``, the four hot-window helpers). They hold in the present
design and in simulation, but a design that encodes the same behaviour
differently would fail them. ``SPY_DATA`` contents, the pattern rows and
their presentation, the rates and the occupancy are not in the proofs.

Readout records
~~~~~~~~~~~~~~~

``il_ro_buf_prop`` keeps the event number, accept slot index s, first window
slot s − L and W of every kept accept, with L and W read from the bank of the
accept's epoch in the cycle before the unit sees the accept. At each event
header it checks the number, the dropped flag, s and W. It follows the records
by the header's W and each record's n, and checks the record marker and
offset, that the record's slot index is its window slot, that a lost record
has crossing number, n, statuses and bitmap 0, that the bitmap has n bits set,
that exactly the first n code lanes are nonzero, and that ``m_axis_tlast`` is
high on exactly the last beat of every event.

``il_ro_buf_record_prop`` is used in the proofs only. It follows one slot
index chosen by the solver, keeps the crossing number, statuses and core tower
codes of that slot's release on ``column``, and compares every record of that
slot that is not lost with them: crossing number, n, both status beats, the
bitmap and the codes. A record of that slot may be lost only after another
crossing of the same pipeline row (slot index modulo ``PIPE_DEPTH``) has been
released.

With every input free, the first accept whose window can be free of error
comes four slots after the first slot that carries a crossing, and its last
record beat leaves about 36 cycles after the accept, beyond the depth that
``abc bmc3`` reaches in the ``bmc`` and ``small`` tasks. The ``records``,
``contents`` and ``cover`` tasks set ``RECORDS`` in the harness, which assumes
the environment below. An accept at cycle 37 then sends its last record beat
at cycle 73, and the ``cover`` task reaches an event whose last record is not
lost and has nonzero towers (``event_with_records``,
``watched_record_sent``).

.. list-table::
   :header-rows: 1

   * - Assumption of ``RECORDS``
     - Source
   * - ``READOUT`` holds L = 4 and W = 0 or 1 in both banks
     - the only windows of the reduced build that are not in error, since
       U = 4 where ``PIPE_DEPTH`` is below 64
   * - slots of nine cycles, the first starting in the cycle after reset, and
       the slot index one higher at every slot start
     - slot timing of the specification
   * - accepts only at a slot start, the first one included
     - slot timing of the specification. ``il_ctl`` never accepts in the
       first cycle after reset, but the unit must read such an accept as a
       window before the start
   * - every slot that carries a crossing is released on ``column`` in its
       second and third cycle (groups 0 and 1) with the slot's tag and one set
       of statuses, and ``column`` is idle otherwise
     - ``il_lnk_rx`` holds the tag and statuses through a release. The release
       cycle is a choice of the harness.
   * - ``m_axis_tready`` changes only at slot starts
     - none. It keeps the depth within reach of the solver, so stalls of a
       single cycle during records are not in the proof.
   * - no register access
     - the registers set only the throttle marks, which do not reach the
       stream

With L = 4 = ``PIPE_DEPTH`` the window slot shares its pipeline row with the
accept's own slot. By the copy timing, the release in the second and third
cycle of that slot rewrites the row before the copy has read all four rows, so
the record is lost whenever the accept's own slot carries a crossing. The
cover trace reaches its record through an accept in a slot without one. No
cover shows a lost record.

The harness has a single reset of one cycle from a free start state, so the
carried flags hold any value in the reset cycle and the pipeline holds rows
that were never released. An accept in the first slot start, in the first
cycle after the reset, must be a window error.

Register counters
~~~~~~~~~~~~~~~~~

Each counter checker takes the clearing write from the bus and the step from
the unit's own event net (``zero_ignored``, ``defer``, ``commit`` and
``refuse`` in ``il_ctl``, ``accepted``, ``dropped``, ``window_error`` and
``throttle_slot`` in ``il_ro_buf``). A write to a control counter clears it
in the cycle its access completes with ``pready``. A write on the readout
bus clears in the cycle in which ``il_ro_buf`` raises ``ready``, and the
checker takes the access there. A read completing in cycle c must return the
count held in c, and a read never changes the count. Both harnesses leave
every other input free, so an induction state may hold any count, 0xFFFFFFFF
included. The readout tasks set ``RESETS``, which frees ``rst`` after the
first cycle.

``il_ctl_counter_prop`` gives the cause of every control counter from the
ports of ``il_ctl`` alone. Its reference follows the Slot timing, Restart and
Configuration commit sections of the specification from ``rst``,
``fast_cmd`` and the APB writes that complete, and each counter is checked a
second time with that cause as its step. So every step has its cause, and
every cause steps the counter unless it holds 0xFFFFFFFF. A crossing-zero
ignored in port cycle c, a deferred resync sampled at t(k) and a commit
decided in cycle c count in the cycle after, because ``il_ctl`` samples the
fast commands in a register. A refused shadow write counts in the cycle its
access completes. Every input is free, restart writes completing at a phase
0 or with the crossing-zero that starts the slot and crossing-zeros in the
cycle the slot stops included. For the
induction the reference is compared with the slot, drain, request, deferral
and spacing registers of the unit (``slot_state_matches``, ``drain_state_matches``,
``commit_state_matches``, ``steps_match``), so these helpers, unlike the
counter properties, depend on the unit's encoding.

``il_ro_buf_counter_prop`` gives the causes of the readout counters from the
inputs of ``il_ro_buf``. ``RO_ACCEPT_COUNT`` follows the accept. An accept
is in error when a slot of its window is nearer than four or further than U
slot starts back, or did not carry a crossing, with L and W of the cycle
before the unit sees the accept. Slots before the first slot start after a
reset carry no crossing. The reference keeps the occupancy from the kept
accepts and from the events that leave the stream, each taking the size
given by its header beat until its last beat, and an accept whose size does
not fit beside it is dropped. ``RO_THROTTLE_COUNT`` counts a slot start whose
previous cycle, port phase 0, had ``throttle`` high. Resets are free, and an
accept in the first cycle after a reset is in the proof.

The k-induction of these causes needs helpers that tie the reference to the
unit's window check, occupancy, event queue, output queue, stage and output
register (``window_state_matches``, ``occupancy_matches``,
``occupancy_held``, ``words_match``). Neither ``smtbmc yices`` nor ``abc pdr``
decides the induction step with them, so ``ro_buf_causes`` is bounded at 16
cycles with ``DERAND_EVENTS`` = 1. That depth reaches window errors, drops,
``throttle`` and the release of events without records (the
``ro_buf_cover`` task), but not the release of an event with records, about
36 cycles after its accept. In simulation the checkers and their helpers are
bound into every top-level test, where no counter comes near 0xFFFFFFFF.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

The bugs below are deliberate test bugs for the proofs. Each was applied by
hand to a copy of the RTL, never to ``rtl/``, and each was caught by the
proof. Seven were also run in simulation, where the concurrent assertion
fired. They are not part of ``make formal``, ``make mutants`` or ``make ci``,
and none was run again on the sources of the results in this document.

.. list-table::
   :header-rows: 1

   * - Copy of
     - Change
     - Proof result
     - Simulation
   * - ``il_lnk_rx.sv``
     - the released buffer is the one before the crossing's own
     - ``released_good_towers`` fails at cycle 22 (``link4``)
     - ``released_good_towers`` fires in ``top/smoke`` with the unit's own
       checkers removed, which catch it first otherwise
   * - ``il_out_fmt.sv``
     - frames launched at phase 6 instead of 7
     - ``header_exactly_at_latency`` fails at cycle 55
     - ``header_exactly_at_latency`` fires in ``top/smoke``
   * - ``il_ctl_commit.sv``
     - commits five slots apart instead of six
     - ``bank_quiet_in_flight`` fails at cycle 63 (``bit0``)
     - ``bank_quiet_in_flight`` fires in ``unit/ctl`` with
       ``il_ctl_chk`` removed, which catches it first otherwise
   * - ``il_ctl_regs.sv``
     - shadow writes not refused while the slot runs
     - ``shadow_held_while_pending`` fails at cycle 9 (``bit0``)
     - not run
   * - ``il_mon_counter.sv``
     - a clearing write drops the step of its cycle
     - ``clear_keeps_step`` fails at cycle 5 (``counters``)
     - not run
   * - ``il_mon_counter.sv``
     - the count wraps at its maximum
     - the induction of ``count_never_wraps``, ``count_steps`` and
       ``count_stops_at_max`` fails (``counters``), the base case passes
     - not run
   * - ``il_ctl_regs.sv``
     - a write of one to ``IRQ_STATUS`` wins over a cause in its cycle
     - ``irq_is_enabled_status`` fails at cycle 7 (``irq``)
     - ``irq_status_read`` fires in ``top_reduced/monitor_meet_irq``
   * - ``il_ctl_regs.sv``
     - ``irq`` follows ``IRQ_STATUS`` one cycle late
     - ``irq_is_enabled_status`` fails at cycle 4 (``irq``)
     - not run
   * - ``il_mon_spy.sv``
     - triggers count for an arming from c + 2
     - ``spy_write_as_specified`` fails at cycle 5 (``unit``)
     - ``spy_state`` fires in ``top_reduced/monitor_meet_spy``
   * - ``il_mon_spy.sv``
     - the buffer is written after done while the slot runs
     - the induction of ``spy_quiet_when_frozen`` and
       ``spy_write_as_specified`` fails (``unit``), the base case passes
     - not run
   * - ``il_mon_link.sv``
     - crossing mismatches raise no link-error cause
     - ``link_error_raised`` fails at cycle 7 (``unit``)
     - not run
   * - ``il_mon_link.sv``
     - a write to ``LINK_BCID_COUNT`` clears ``LINK_CRC_COUNT``
     - ``link_counts_match`` fails at cycle 5 (``unit``)
     - not run
   * - ``il_mon_link.sv``
     - ``LINK_STATUS`` reads the link number as its skew
     - ``link_status_read`` fails at cycle 3 (``unit``)
     - not run
   * - ``il_mon_inject.sv``
     - pattern writes accepted while ``ENABLE`` is set
     - ``pattern_write_refusal`` fails at cycle 6 (``unit``)
     - not run
   * - ``il_mon_inject.sv``
     - pattern writes refused for 25 cycles after the slot start
     - ``inject_state`` fails at cycle 6 (``unit``)
     - not run
   * - ``il_mon_rate.sv``
     - a clearing write wins over a self-check mismatch
     - ``selfcheck_set_by_mismatch`` fails at cycle 24 (``selfcheck``)
     - not run
   * - ``il_ctl_pkg.sv``
     - a clearing write drops the step of its cycle
     - ``clear_keeps_step`` fails at cycle 5 (``counters`` ``ctl``)
     - not run
   * - ``il_ctl_pkg.sv``
     - the counters wrap at their maximum
     - the induction of ``count_never_wraps``, ``count_steps`` and
       ``count_stops_at_max`` fails (``ctl``), the base case passes
     - not run
   * - ``il_ctl_regs.sv``
     - a write to ``COMMIT_COUNT`` also clears ``CZ_IGNORED_COUNT``
     - ``count_steps`` fails at cycle 6 (``ctl``)
     - not run
   * - ``il_ctl_regs.sv``
     - ``CZ_IGNORED_COUNT`` loads only on a write, so an ignored
       crossing-zero is not counted
     - ``count_steps`` fails at cycle 5 (``ctl``)
     - ``count_steps`` fires in ``top/regs``
   * - ``il_ro_buf_regs.sv``
     - a clearing write drops the step of its cycle
     - ``clear_keeps_step`` fails at cycle 3 (``ro_buf``)
     - not run
   * - ``il_ro_buf_regs.sv``
     - the counters wrap at their maximum
     - the induction of ``count_never_wraps``, ``count_steps`` and
       ``count_stops_at_max`` fails (``ro_buf``), the base case passes
     - not run
   * - ``il_ro_buf_regs.sv``
     - a write leaves ``RO_ACCEPT_COUNT`` as it is
     - ``clear_keeps_step`` fails at cycle 4 (``ro_buf``)
     - ``clear_keeps_step`` fires in ``top_reduced/soak_short``
   * - ``il_ro_buf_regs.sv``
     - a read of ``RO_THROTTLE_COUNT`` clears it
     - ``count_steps`` fails at cycle 7 (``ro_buf``)
     - not run
   * - ``il_mon_hot.sv``
     - a window of 0 still counts activity
     - ``hot_count_within_window`` fails at cycle 5 (``hot``)
     - not run
   * - ``il_ro_buf_copy.sv``
     - the copy reads the slot after the window slot
     - ``record_after_release`` fails at cycle 65 (``contents``)
     - not run
   * - ``il_ctl_slot.sv``
     - a crossing-zero at a phase other than 0 is not counted
     - ``steps_match`` fails at cycle 4 (``ctl``)
     - not run
   * - ``il_ro_buf_accept.sv``
     - a dropped accept with its window in error also counts as a window error
     - ``clear_keeps_step`` of ``RO_WINDOW_ERROR_COUNT`` with the cause as its
       step fails at cycle 8 (``ro_buf_causes``), the ``ro_buf`` task passes
     - not run
   * - ``il_ro_buf_zs.sv``
     - a record of 4k + 1 towers has one code beat too few
     - ``last_on_event_end`` fails at cycle 71 (``records``)
     - not run
   * - ``il_ro_buf_zs.sv``
     - the record header takes the crossing number one bit higher in the side
       row
     - ``record_after_release`` fails at cycle 65 (``contents``)
     - not run

Simulation
~~~~~~~~~~

``dv/formal/props.f`` is part of ``rtl/il_l1calo_chk.f``, so every
top-level test runs the properties of the proofs as concurrent assertions in
both builds. The unit testbenches do not include it. Both builds are clean in
Verilator ``-Wall`` and slang with it.

Running the proofs
~~~~~~~~~~~~~~~~~~

``make formal`` runs every task of every ``.sby`` file in ``dv/formal``,
``JOBS`` tasks at a time, and writes ``build/formal/<name>_<task>.log`` and
``build/formal/results.tsv``. The formal phase of ``make ci`` runs the same
tasks with ``FORMAL_DEPTH=ci``. One file or one task runs from the repository
root with

.. code-block:: none

   bash scripts/formal.sh dv/formal/latency.sby
   FORMAL_DEPTH=ci bash scripts/formal.sh dv/formal/ro_order.sby
   sby -f -d build/formal/lnk_rx_align_link4 dv/formal/lnk_rx_align.sby link4

A counterexample trace is ``engine_0/trace.vcd`` in the task folder.

Mutants
-------

The rows of ``dv/mutants/table.tsv`` are deliberate test bugs. Each row
changes one operator on one line of the RTL, and ``scripts/mutants.py``
applies it to a copy of the repository, never to ``rtl/``, and runs the
unit testbench that the row names on that copy. A row is killed when the test
fails or a bound assertion stops it. A row that survives is run through eqy
against the unchanged unit (``dv/mutants/eqy/<id>.eqy``), and is accepted only
when eqy proves the two equivalent or the row carries a written waiver (two at
most). A build error or a wall-clock time-out is not a kill. ``make mutants``
runs every row, and ``make mutants-ci`` runs the rows of the units whose
testbench passed in the test phase.

The rows were drawn by ``scripts/mutants.py --draw <unit>``, three a unit:
``shuf`` picks the lines among those that hold an operator of its fixed list
(two control lines and one data line, or the other way round, in turn), and
then the operator on each line. A unit already in the table is not drawn
again, so later draws only add rows. ``scripts/mutants.py --draw-changed
<commit>`` adds rows on the RTL lines added or changed since a commit, across
the units, control and data lines in turn (``--count``, five by default).
Rows whose line has moved are followed with ``scripts/mutants.py --renumber
<commit>``, which maps the line of each row through the change since the
commit at which the table was last right and keeps a row only where the
mapped line still holds its old text.

The results are those of the mutants phase of the CI run named under
`Tests`_ (``build/mutants/<id>/mutant.log``). Every unit testbench had passed
in its test phase, so every row ran.

.. list-table::
   :header-rows: 1
   :widths: 7 10 27 13 15 28

   * - Row
     - Unit
     - Line
     - Change
     - Test
     - Result
   * - M01
     - out_fmt
     - ``il_out_fmt.sv:384``
     - zero-to-one
     - ``unit/out_fmt``
     - killed
   * - M02
     - out_fmt
     - ``il_out_fmt.sv:387``
     - one-to-zero
     - ``unit/out_fmt``
     - killed
   * - M03
     - out_fmt
     - ``il_out_fmt.sv:228``
     - lt-to-le
     - ``unit/out_fmt``
     - killed
   * - M04
     - ctl
     - ``il_ctl_apb.sv:81``
     - and-to-or
     - ``unit/ctl``
     - killed
   * - M05
     - ctl
     - ``il_ctl_regs.sv:85``
     - zero-to-one
     - ``unit/ctl``
     - killed
   * - M06
     - ctl
     - ``il_ctl_regs.sv:225``
     - lt-to-le
     - ``unit/ctl``
     - killed
   * - M07
     - lnk_rx
     - ``il_lnk_rx_link.sv:157``
     - or-to-and
     - ``unit/lnk_rx``
     - killed
   * - M08
     - lnk_rx
     - ``il_lnk_rx_link.sv:153``
     - drop-not
     - ``unit/lnk_rx``
     - killed
   * - M09
     - lnk_rx
     - ``il_lnk_rx_link.sv:356``
     - lt-to-le
     - ``unit/lnk_rx``
     - survived, waived
   * - M10
     - twr_cal
     - ``il_twr_cal_tower.sv:173``
     - and-to-or
     - ``unit/twr_cal``
     - killed
   * - M11
     - twr_cal
     - ``il_twr_cal_tower.sv:212``
     - ne-to-eq
     - ``unit/twr_cal``
     - killed
   * - M12
     - twr_cal
     - ``il_twr_cal.sv:56``
     - eq-to-ne
     - ``unit/twr_cal``
     - killed
   * - M13
     - eg_find
     - ``il_eg_find.sv:388``
     - zero-to-one
     - ``unit/eg_find``
     - killed
   * - M14
     - eg_find
     - ``il_eg_find_region.sv:91``
     - bitor-to-bitand
     - ``unit/eg_find``
     - killed
   * - M15
     - eg_find
     - ``il_eg_find_template.sv:34``
     - bitor-to-bitand
     - ``unit/eg_find``
     - killed
   * - M16
     - jet_find
     - ``il_jet_find.sv:352``
     - and-to-or
     - ``unit/jet_find``
     - killed
   * - M17
     - jet_find
     - ``il_jet_find.sv:305``
     - lt-to-le
     - ``unit/jet_find``
     - equivalent (eqy, 100 partitions)
   * - M18
     - jet_find
     - ``il_jet_find.sv:77``
     - lt-to-le
     - ``unit/jet_find``
     - equivalent (eqy, 100 partitions)
   * - M19
     - esum
     - ``il_esum.sv:102``
     - add-to-sub
     - ``unit/esum``
     - killed
   * - M20
     - esum
     - ``il_esum.sv:23``
     - gt-to-ge
     - ``unit/esum``
     - equivalent (eqy, 75 partitions)
   * - M21
     - esum
     - ``il_esum.sv:108``
     - add-to-sub
     - ``unit/esum``
     - killed
   * - M22
     - obj_sort
     - ``il_obj_sort.sv:48``
     - ne-to-eq
     - ``unit/obj_sort``
     - killed
   * - M23
     - obj_sort
     - ``il_obj_sort_list.sv:303``
     - eq-to-ne
     - ``unit/obj_sort``
     - killed
   * - M24
     - obj_sort
     - ``il_obj_sort_list.sv:179``
     - lt-to-le
     - ``unit/obj_sort``
     - equivalent (eqy, 184 partitions)
   * - M25
     - ro_buf
     - ``il_ro_buf_zs.sv:164``
     - sub-to-add
     - ``unit/ro_buf``
     - killed
   * - M26
     - ro_buf
     - ``il_ro_buf_pipe.sv:143``
     - gt-to-ge
     - ``unit/ro_buf``
     - equivalent (eqy, 34 partitions)
   * - M27
     - ro_buf
     - ``il_ro_buf_zs.sv:147``
     - add-to-sub
     - ``unit/ro_buf``
     - killed
   * - M28
     - mon
     - ``il_mon.sv:158``
     - ge-to-gt
     - ``unit/mon``
     - killed
   * - M29
     - mon
     - ``il_mon_hot.sv:247``
     - eq-to-ne
     - ``unit/mon``
     - killed
   * - M30
     - mon
     - ``il_mon_spy.sv:86``
     - and-to-or
     - ``unit/mon``
     - killed
   * - M31
     - jet_find
     - ``il_jet_find_pileup.sv:263``
     - zero-to-one
     - ``unit/jet_find``
     - equivalent (eqy, 96 partitions)
   * - M32
     - jet_find
     - ``il_jet_find.sv:399``
     - or-to-and
     - ``unit/jet_find``
     - killed
   * - M33
     - obj_sort
     - ``il_obj_sort.sv:157``
     - and-to-or
     - ``unit/obj_sort``
     - killed
   * - M34
     - jet_find
     - ``il_jet_find_pileup.sv:124``
     - and-to-or
     - ``unit/jet_find``
     - killed
   * - M35
     - jet_find
     - ``il_jet_find_pileup.sv:50``
     - lt-to-le
     - ``unit/jet_find``
     - equivalent (eqy, 100 partitions)


Rows M31 to M35 were drawn by ``scripts/mutants.py --draw-changed a34c4de``
on the lines of pile-up subtraction and committed before they ran. M35 widens
a generate condition so that the full build also takes the short-grid test of
a beat, which is always true there. M31 resets the table enable of the
estimator to 1. That register is loaded before every read by the timing chain,
which reset clears, so ``M31.eqy`` takes neither it nor the chain as a match
point and proves the estimate through them at depth 8.

Two rows carry a waiver. M09 adds a loop pass that reads buffer 3, which
il_lnk_rx never selects because its buffer index runs 0, 1, 2 from reset, so
no test can reach it, and its eqy proof of il_lnk_rx_link alone fails exactly
at ``read_buffer == 3``. M03 adds a loop pass that reads the e/γ list one past
its last object, which synthesis leaves undefined, so its eqy proof fails on
the frame status and payload. Verilator gives that read a random value under
``--x-assign unique``, so ``unit/out_fmt`` kills M03 only when the value drawn
has its valid bit set. The waiver in ``dv/mutants/table.tsv`` gives seeds 1 and
4 as killing it and seeds 2, 3, 5 and 6 as not. CI uses seed 1, and the waiver
is kept for the other seeds (see `Limits of the tests`_).

Coverage
--------

``make coverage`` measures how much of the design the tests reach. It builds
every testbench of ``make test`` again with Verilator line and cover-point
coverage, runs every test, merges the data and checks it against the targets
below. Only files under ``rtl/`` are measured. The build steps are described
in ``doc/build.rst``.

``make ci`` does not build the tests twice. Its test phase builds every
testbench once with the coverage options added to those of ``make test``, runs
every test on that build with assertions on, the same seed and the same run
time limit, and the report is then made from the data in ``build/test``. The
coverage build adds counters and the cover modules of ``dv/coverage``, which
only observe the design. The mutants of ``make ci`` are built with the same
options.

Measures
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Measure
     - What is counted
     - Target
   * - line
     - a source line of a statement block, as listed in the ``DA`` records of
       ``build/coverage/coverage.info``. It is hit when any instance
       executed it in any test.
     - 90%, for every unit and for the whole design
   * - branch
     - every arm of an ``if``, ``case`` or ``?:`` that Verilator instruments
       (point types ``if``, ``else``, ``elsif``, ``case``, ``cond_then`` and
       ``cond_else`` in the merged data), summed over instances
     - 90%, for every unit and for the whole design
   * - cover point
     - a ``cover property`` of a module in ``dv/coverage``
     - every point hit at least once

Lines and branches are counted per source file and grouped by the folder
under ``rtl/``. ``rtl/il_l1calo.sv`` is reported as ``top`` and
``rtl/il_pkg.sv`` as ``pkg``. Code that no testbench elaborates, such as a
generate branch of another geometry or a parameter check, has no coverage
point and is not counted. Toggle coverage is not collected.

The branch figure is taken from the merged data and not from the ``BRDA``
records of the info file, because Verilator writes ``BRDA`` records only for
lines that hold more than one point, so a ``case`` item on its own line is not
listed there.

Exclusions
~~~~~~~~~~

Exclusions are listed in ``dv/coverage/exclusions.txt``, one path pattern per
line with an optional line range and its reason. An exclusion that matches no
point fails the target.

.. list-table::
   :header-rows: 1

   * - Pattern
     - Reason
   * - ``rtl/*/il_*_chk.sv``
     - bound checker modules, whose assertions watch the design and are not
       part of it

Cover points
~~~~~~~~~~~~

The cover points mark situations of the test plan that no check counts. They
are written in ``dv/coverage`` and bound into the units, never placed in the
RTL. A unit testbench that contains the unit collects its points too. The
report gives the number of points hit and names every point not hit. A point
whose module is bound to nothing in the tests that ran is named as not built
and counts as not hit.

.. list-table::
   :header-rows: 1
   :widths: 24 18 46 12

   * - Cover point
     - Bound into
     - Situation
     - Result
   * - ``crossing_zero_taken``
     - ``il_ctl_slot``
     - a crossing-zero acted on at phase 0
     - hit
   * - ``crossing_zero_ignored``
     - ``il_ctl_slot``
     - a crossing-zero ignored (not at phase 0, while draining or in the cycle
       the slot stops)
     - hit
   * - ``restart_taken``
     - ``il_ctl_slot``
     - a ``CTRL.RESTART`` accepted while the slot runs
     - hit
   * - ``restart_drained``
     - ``il_ctl_slot``
     - the last draining slot of a restart ends and the slot stops
     - hit
   * - ``crossing_number_wrap``
     - ``il_ctl_slot``
     - the crossing number passes from 4095 to 0
     - hit
   * - ``commit_at_resync``
     - ``il_ctl_commit``
     - a commit at a resync without deferral
     - hit
   * - ``commit_deferred``
     - ``il_ctl_commit``
     - a commit request at a resync deferred because the last commit is too
       close
     - hit
   * - ``deferred_commit_taken``
     - ``il_ctl_commit``
     - a deferred commit taken at a later slot start
     - hit
   * - ``commit_while_stopped``
     - ``il_ctl_commit``
     - a commit while the slot is stopped
     - hit
   * - ``link_acquire_failed``
     - ``il_lnk_rx_link``
     - the first frame after a crossing-zero fails its CRC or crossing number,
       so the link stays down
     - hit
   * - ``link_dropped``
     - ``il_lnk_rx_link``
     - an aligned link sees a broken frame while the slot runs
     - hit
   * - ``link_realigned``
     - ``il_lnk_rx_link``
     - a link that was aligned before aligns again at a crossing-zero
     - hit
   * - ``link_crc_error``
     - ``il_lnk_rx_link``
     - an aligned link receives a frame with a CRC error
     - hit
   * - ``link_crossing_mismatch``
     - ``il_lnk_rx_link``
     - an aligned link receives a frame with the wrong crossing number
     - hit
   * - ``readout_accept``
     - ``il_ro_buf_accept``
     - an accept sampled
     - hit
   * - ``derandomizer_drop``
     - ``il_ro_buf_accept``
     - an accept dropped because its event does not fit in the derandomizer
     - hit
   * - ``window_error_event``
     - ``il_ro_buf_accept``
     - an event kept with a window error
     - hit
   * - ``throttle_raised``
     - ``il_ro_buf_accept``
     - ``throttle`` high
     - hit
   * - ``record_lost``
     - ``il_ro_buf_zs``
     - a record issued with the lost flag
     - hit
   * - ``stream_stall``
     - ``il_ro_buf_zs``
     - ``m_axis_tvalid`` high with ``m_axis_tready`` low
     - hit
   * - ``stream_event_end``
     - ``il_ro_buf_zs``
     - the last beat of an event transferred
     - hit
   * - ``stream_beat_from_queue``
     - ``il_ro_buf_zs``
     - a beat sent from the output queue after a stall
     - hit
   * - ``link_error_released``
     - ``il_mon``
     - a crossing released with a link in CRC error or crossing mismatch
     - hit
   * - ``selfcheck_mismatch``
     - ``il_mon``
     - a self-check crossing with a plane that differs from plane 1
     - hit
   * - ``hot_tower_update``
     - ``il_mon``
     - a map update that makes a tower hot that was not hot before
     - hit
   * - ``spy_capture_done``
     - ``il_mon``
     - the spy buffer completes a capture
     - hit
   * - ``injected_crossing``
     - ``il_mon``
     - a crossing with pattern injection
     - hit
   * - ``pattern_write_refused``
     - ``il_mon``
     - a ``PATTERN`` write refused with ``pslverr``
     - hit
   * - ``apb_wait_state``
     - ``il_l1calo``
     - an APB access phase without ``pready``
     - hit
   * - ``apb_error``
     - ``il_l1calo``
     - an access answered with ``pslverr``
     - hit
   * - ``irq_raised``
     - ``il_l1calo``
     - ``irq`` high
     - hit
   * - ``pileup_fallback_used``
     - ``il_l1calo``
     - a pile-up estimate with the fallback flag set, because Nq is below
       ``PILEUP_CTRL.MIN_COUNT``
     - hit
   * - ``pileup_largest_estimate``
     - ``il_l1calo``
     - an estimate (fallback flag clear) of 36,850, the largest of the full
       build, where Nq is 118 or 119 and every quiet S is 4094
     - hit
   * - ``pileup_jet_dropped``
     - ``il_l1calo``
     - a crossing with subtraction enabled in its bank that reports fewer jets
       than the lesser of eight and the number found, so an entry of the
       ordered list had W ≤ P
     - hit
   * - ``pileup_excluded_jet``
     - ``il_l1calo``
     - a reported jet object with the excluded flag set
     - hit

Verilator does not check the sequence operators ``or``, ``within`` and
``[->N]``, so every point is a single expression, with a state register in the
cover module where a history is needed (``link_realigned``, and
``pileup_jet_dropped``, which counts the jets of each crossing on the jet
interface by the two low bits of the slot index).

The four pile-up points are written on the ``pileup``, ``jet``, ``objects``
and ``cfg`` interfaces of ``il_l1calo`` and do not read unit internals. They
were added after the coverage run given below and have not been measured by
``make coverage``.

Results
~~~~~~~

The figures below are those of the coverage phase of the CI run named under
`Tests`_ (``build/coverage/report.txt``). The data came from the 158
simulation tests of its test phase, every one of which passed
(``model/regs`` and ``model/selftest`` have no coverage data). The target was
met.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines hit
     - Lines
     - Branches hit
     - Branches
   * - ctl
     - 297 of 297
     - 100.0%
     - 155 of 155
     - 100.0%
   * - eg_find
     - 280 of 299
     - 93.6%
     - 90 of 92
     - 97.8%
   * - esum
     - 128 of 142
     - 90.1%
     - 47 of 49
     - 95.9%
   * - jet_find
     - 295 of 302
     - 97.7%
     - 110 of 113
     - 97.3%
   * - lib
     - 16 of 16
     - 100.0%
     - 10 of 11
     - 90.9%
   * - lnk_rx
     - 240 of 253
     - 94.9%
     - 124 of 125
     - 99.2%
   * - mon
     - 435 of 436
     - 99.8%
     - 184 of 186
     - 98.9%
   * - obj_sort
     - 275 of 281
     - 97.9%
     - 111 of 114
     - 97.4%
   * - out_fmt
     - 204 of 204
     - 100.0%
     - 72 of 72
     - 100.0%
   * - ro_buf
     - 450 of 453
     - 99.3%
     - 205 of 209
     - 98.1%
   * - twr_cal
     - 179 of 179
     - 100.0%
     - 73 of 73
     - 100.0%
   * - overall
     - 2,799 of 2,862
     - 97.8%
     - 1,181 of 1,199
     - 98.5%

The exclusion removed 316 lines and 100 branches of the checker modules. The
63 lines and 18 branches not hit are listed by file and line in
``build/coverage/missed.txt``. They lie in ``il_eg_find``, ``il_esum``,
``il_jet_find``, ``il_jet_find_recip_pkg``, ``il_ram_1p``, ``il_lnk_rx``,
``il_lnk_rx_link``, ``il_mon``, ``il_mon_spy``, ``il_obj_sort_list``,
``il_ro_buf_load`` and ``il_ro_buf_regs``.

All 35 cover points were hit. The merged data (``build/coverage/merged.dat``)
shows each of them hit in every instance, two for the unit points and one for
those of ``il_l1calo``. It also holds the five covers of the proof checkers
that simulation reaches (``drop_caused``, ``event_released``,
``throttle_caused``, ``window_error_caused`` and ``event_with_records``), which
are not coverage targets. All five were hit.

Limits of the tests
-------------------

Each limit below says what the tests and proofs do not drive or decide. Where
a test accepts either of two outcomes, the reason is the specification's.

Simulation limits
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Limit
     - Detail
   * - Two-state simulation
     - Verilator simulates two-state values, so the testbench's unknown-bit
       checks and the X assertions of the wrappers never fire. Random initial
       state (``+verilator+rand+reset+2``) together with the reset-value
       checks stands in for them.
   * - Reduced build
     - The reduced build runs only the tests of
       ``dv/tb/tests_reduced.list``.
   * - Pile-up stimulus
     - The ``pileup_`` generators other than ``pileup_disabled`` lay out
       super-tower sums under the reset row factors, where every tower ET up
       to 4,030 has a code. Sums above about 27,000 are not made.
       ``pileup_drop_all`` and ``pileup_retune`` are the only pile-up tests
       with bad links, and those are CRC errors on single core links, so the
       excluded flag is set on few reported jets (3 crossings in
       ``pileup_drop_all``, 8 in ``pileup_retune``). Masked links and down links
       are driven only in ``pileup_disabled``, with subtraction disabled. The
       flag of a dropped jet cannot be seen at the ports.
   * - Pile-up timing
     - The estimate of a crossing is checked only through the frames. In
       ``pileup_retune`` every enabled crossing has an estimate (P, Nq and
       the fallback flag) that differs from that of the crossing before, so
       an estimate applied to the wrong crossing changes the frame. The cycle
       at which the estimate leaves il_jet_find is not seen at the ports, and
       commits are never placed within two slots of a crossing-zero.
   * - ``pileup_disabled``
     - The expected frames are compared with a second run of the same model
       with the pile-up registers left at reset, which shows that the model
       ignores the settings while subtraction is disabled. The match with
       release 1.0 itself rests on the frame that the generator builds from
       the jets of the release and on the existing tests passing unchanged.
   * - Stream contents
     - Only cases with a ``stream`` line compare the readout stream. The
       others check the stream rules and silence before the first accept.
   * - Drops
     - The model predicts drops only while the stream is held from cycle 0
       and under a hold schedule where its two occupancy bounds agree.
       Elsewhere every accept is taken as kept. The generators of the soak
       tests and of the three stale tests place their accepts for a sink that
       takes one beat in two cycles (three with ``random`` ready) and starts
       each event 64 cycles after its accept, and stop unless the
       derandomizer would hold every event with it. The specification does
       not time the stream, so this is an assumption of the tests.
   * - Events at a reset
     - The specification does not bound the time the chip takes to send an
       event. With a free stream, an event is expected whole before a reset
       only when the sink above would have taken it by then, and the others
       may be sent whole, cut or not at all (``reset_open``). Under a hold
       schedule an event is open at a reset when no drained block lies
       between its accept and the reset. In ``readout_lost_reset`` the 80
       events before the reset are open, so the sink decides no drop among
       those not sent.
   * - ``throttle`` and occupancy
     - ``throttle``, ``RO_OCCUPANCY`` and ``RO_THROTTLE_COUNT`` depend on
       the stream timing. They are compared only where the stream is held or
       drained by a named block (``readout_throttle``, ``readout_midrun``)
       or sent one event at a time by ready pulses (``readout_throttle_edge``,
       ``readout_reset_held``, ``readout_release_edge``). The first two fail if the stream has not drained within the idle
       time the generator leaves, which the specification does not require.
       Elsewhere ``throttle`` is measured against a limit. It never rises in
       ``readout`` and ``readout_full_occupancy``.
   * - Accepts closer than three slots
     - At the top level such accepts, and therefore lost records, are made
       only in the five ``readout_lost`` tests and ``readout_copy_start``, in
       the full build, with L 480 and ``always`` ready. ``unit/ro_buf`` makes
       them in two of its cases, and loses records in one of them at full
       size. The reduced build cannot lose a record, because U = 4 allows
       only W = 1, whose four rows fit in the five free cycles of a slot. At
       L 480 no window of these tests reaches a drain slot, and
       ``readout_lost_restart`` makes no accept after its new
       crossing-zero.
   * - Copy start
     - While every slot carries a crossing, t(s) + 3 is a pipeline write
       cycle, so the copy start of the specification is told from t(s) + 4
       only by ``readout_copy_start``, whose first accepts follow the slots
       of a restart drain. It does so for the drops the sink saw (none with
       seed 1), and fails when the drops seen lead to no witness state.
   * - End of an event's hold
     - No drop that the sink decides from the stream in the ``readout_lost``
       tests would change if every last beat came one cycle earlier or
       later. The cycle in which an event stops being held is tested by
       ``readout_release_edge`` only, whose one-beat events leave in single
       ready cycles next to accepts with the derandomizer full. The
       ``ready_pulse`` tests assume that the chip offers the next held event
       by the pulse, which comes at least two slots after the accept and the
       previous pulse, because the specification does not time the beats.
   * - Register meets
     - The meet tests sweep an access one cycle at a time across the window
       in which the chip changes a register, because the specification gives
       each change as a window and a monitoring access one to seven wait
       states. A read is exact where the order is pinned and is otherwise
       compared on the bits that both orders agree on. A wrong winner in the
       meet cycle itself cannot be seen for the same ``IRQ_STATUS`` bit, for
       the monitoring causes of ``IRQ_STATUS``, or for ``INJECT_CTRL`` and
       ``INJECT_SELECT`` at t(N), except where a write completes in
       the first cycle of the window (``meet_irq_first`` for five
       ``IRQ_STATUS`` causes, ``meet_counts`` for the three control
       counters, ``meet_readout_counts`` and ``meet_throttle_clear`` for the
       readout counters, ``meet_monitor_first`` for the link, rate and
       self-check counters and ``SELFCHECK_STATUS``). ``irq`` is checked in
       every pinned cycle only in the four ``monitor_meet_irq`` tests and
       ``restart_stop_irq``.
   * - Meets checked in part
     - A monitoring or readout access may take one to seven wait states, so
       the meets with such a write are made by keyed accesses. Each write is
       swept over setup cycles such that, with any count of wait states, one
       point completes in the cycle of the meet, and the testbench checks
       what follows against the model's outcome for the count it saw. In
       the runs made, no access took more than two wait states (the ``apb``
       line of the report), and ``il_mon`` and ``il_ro_buf`` answer every
       access that is not held through a reset with two, so only the outcomes
       of those counts were checked.
       ``meet_readout_counts`` clears the three event counters in the first
       cycle of an accept's window and after it, but a clear at t(s) + 2 to
       t(s) + 4 is checked only as 0 or 1, because the specification places
       the step anywhere from t(s) + 1 to t(s) + 4. In the same way
       ``meet_throttle_clear`` clears ``RO_THROTTLE_COUNT`` at t(k) + 1 of a
       slot k with ``throttle`` high and after t(k) + 5, and a clear at
       t(k) + 2 to t(k) + 5 is checked only as 0 or 1. ``meet_watermark``
       writes ``RO_WATERMARK`` to complete three, two and one cycles before
       a slot start, and because the marks apply from c + 1 or c + 2, only
       the first and the last are pinned. Only writes that lower the marks
       at a steady occupancy, so that ``throttle`` rises, are made at the top
       level. ``unit/ro_buf`` also raises them so that ``throttle`` falls.
       Its model follows both cycles from which a write may apply, accepts
       either level where they differ and then keeps the one the unit showed.
       ``meet_monitor_first`` clears the link counters, two rate
       counters, ``SELFCHECK_COUNT`` and ``SELFCHECK_STATUS`` in the first
       cycle of a step's window. A clear later inside the window is checked
       only on the bits both orders share, and the monitoring causes of
       ``IRQ_STATUS`` are not keyed. ``meet_pattern_hold`` and
       ``meet_hot_release`` make the ``PATTERN`` write at t(N) + 28 and the
       ``HOT_CTRL`` write at a release.
       ``meet_status`` reads ``STATUS`` inside its windows, where only the
       bits that no window covers are checked. ``meet_commit_stop`` writes
       ``COMMIT_REQUEST`` in the copy cycle of a commit made at the stop of a
       drained slot. The copy cycle of a commit started by a request while the
       slot waits or is stopped cannot be met at the ports, because the copy
       follows the completing write by one cycle and the next access completes
       two cycles after it at the earliest. ``monitor_meet_spy`` keys an
       arming ``SPY_CTRL`` write that completes in the cycle of a test-pulse
       sample. An arming write meeting an immediate trigger at phase 0 or a
       link-error release is not keyed. A write at the last recorded word of
       a capture cannot be placed, because that word is recorded somewhere in
       a window of ten cycles. An ``INJECT_CTRL`` or ``INJECT_SELECT`` write
       at t(N) is not keyed, because the frames would then depend on the
       wait states, which the keyed runs do not allow. An
       unkeyed monitoring write is still placed by the model from the cycle
       after its earliest completion, so its reads allow both orders in that
       cycle. Accesses held through a reset (``meet_reset_access``) are made
       only while the slot waits.
   * - Monitoring reads
     - Interrupt and monitoring behaviour is checked only through the reads
       and ``irq`` lines that a case contains, and the monitoring cases rely
       on the limit of seven wait states on a monitoring access. No case
       reads ``SPY_DATA`` or ``PATTERN`` held through a reset, for which the
       testbench expects two to seven wait states where the specification
       allows one. The model also places a ``PATTERN`` write after two to
       seven wait states, and ``meet_pattern_hold`` keys it so, where the
       specification allows one. No test writes byte 1 of ``SPY_CTRL`` alone
       during a capture, and the model stops the generator at such a write.
       An access to an unmapped address outside the readout and monitoring
       ranges is not checked for completion in its first access-phase cycle,
       because the testbench bounds the wait states of listed registers and
       of those ranges only.
   * - Counter saturation
     - In simulation a counter reaches 0xFFFFFFFF only for
       ``LINK_CRC_COUNT[0]`` in ``unit/mon`` and ``COMMIT_COUNT`` in
       ``unit/ctl``, each loaded close to it by a ``force``. The other
       counters stop at their maximum only in the proofs, in the reduced
       build.
   * - ``readout_reset_access``
     - The read in the first cycle after reset is of ``RO_WATERMARK`` only.
       The event counters are read from the next block on, because the
       accept of that first cycle changes them within the wait states of a
       read started there. In that test ``RO_OCCUPANCY`` and
       ``RO_THROTTLE_COUNT`` are not read in slot blocks and ``throttle``
       before the reset is checked at phase 0 of each block only.
       ``readout_reset_held`` reads both in slot blocks and checks
       ``throttle`` in every cycle up to and after a reset, with a held
       stream.
   * - Commits at a stop
     - A commit still requested or deferred when a drained slot stops is
       driven by ``restart_stop`` and ``restart_stop_irq``. The second reads
       ``IRQ_STATUS`` from three cycles before the copy to four after it and
       ``CTRL`` around the copy cycle over 20 stops, and checks ``irq`` in
       every cycle the model pins down there. In ``restart_stop`` the two stops with a resync or all four fast
       commands pending keep a shadow equal to the bank in use, so their
       commits change no setting.
   * - Soak tests
     - The self-check mismatch of ``soak`` and ``soak_short`` is made by
       forcing the region flags of plane 2 inside the chip
       (``force_flags``), because in self-check mode every plane has the same
       threshold and is enabled, so no setting makes the planes differ at the
       ports. While the slot runs, the readout event counters are read only
       around every fourth accept, and ``RO_OCCUPANCY`` and
       ``RO_THROTTLE_COUNT`` are not read.
   * - Stale rows
     - ``readout_stale`` reads each crossing against the one written a
       pipeline depth earlier within one run from reset. In the reset tests
       the first pipeline depth of crossings after the first reset is read
       against whatever the macros hold. In the reduced build the accept in
       the first cycle after a reset reads at the reset value of ``READOUT``
       (L 100), which lies beyond U = 4, so it is in error either way and only
       the full build tests that the window check sees the reset. The reduced
       core has four towers, so a sparse crossing there holds one of four.
       ``sparse`` makes no accepts and checks the object links only.
   * - Skipped input words
     - That a masked receiver of il_lnk_rx may skip its input word rests on
       il_ctl never writing the bank of the running epoch. The checker
       assertion ``skipped_word_unused`` checks it in simulation only,
       because no proof reads the unit checkers.
   * - Gate-level replay
     - ``make gate`` replays ``smoke`` only, and the clock-gate latches get no
       random start value.
   * - Mutant M03
     - ``unit/out_fmt`` kills M03 only when the random value that Verilator
       gives an undefined read has its valid bit set, which is so at seed 1
       and not at every seed.
   * - Pile-up checks in the generators
     - The estimate, Nq, the jet words and the excluded flag that
       ``gen_pileup.py`` works out are written from the specification in
       Python, as the model is, so a reading that both share would not be
       seen. The excluded flag is worked out from the row pairs of the
       window and the model takes it from the excluded super-towers.
   * - Pile-up directed tests
     - ``pileup_jet_flag`` runs in the full build only, because the reduced
       build has one jet position. No pile-up directed test injects a
       pattern on a link that is bad or masked, so the rule that an injected
       link is not excluded is not driven by them. Every pile-up setting of
       these tests is committed before the crossing-zero and does not change
       under traffic.

Proof limits
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Limit
     - Detail
   * - Bounded proofs
     - The alignment, latency, readout order and readout cause proofs and the
       commit proof with the solver's bit are bounded. The latency proof is
       bounded because ``abc pdr`` does not converge on it, and its 130
       cycles reach a restart, its six drain slots, the stop and the first
       frame after the next crossing-zero. The copy assertions of the commit
       proof are unbounded only for the four fixed bits.
   * - CI depths
     - CI runs nine bounded tasks below their full depth (see
       `Proof results`_). These are ``ctl_commit`` ``bmc``, ``lnk_rx_align``
       ``link0``, ``link4``, ``link8`` and ``wide4``, and ``ro_order``
       ``bmc``, ``small``, ``records`` and ``contents``. At 36 cycles
       ``link0``, ``link4`` and ``link8`` end six cycles after the release of
       the first crossing at every skew, before the fourth crossing reuses
       the buffer of the first. At 54 cycles
       ``records`` and ``contents`` end before the first record beat, so in
       CI no proof checks a record beat and the ``cover`` task only reaches
       one. The full depths are run only by ``make formal``.
   * - Readout records
     - With every input free, ``ro_order`` ``bmc`` and ``small`` end before
       any event with records. Events with records are proved only in the
       environment of ``RECORDS`` (L = 4, W = 0 or 1, slots of nine cycles,
       releases in the second and third cycle of a slot, ``m_axis_tready``
       changing only at slot starts, no register access) and only up to the
       first complete event at cycle 73. Each further cycle of a free run
       takes about 2.5 times as long as the one before, and an induction
       needs helper invariants on the queues that are not written. Stalls of
       a single cycle during records, windows of two and three slots, later
       events and the full build are checked in simulation only, by
       ``il_ro_buf_prop`` and ``il_ro_buf_chk``.
   * - Windows of two and three slots
     - They cannot carry records in the reduced build, because U = 4 puts
       every slot other than s − 4 out of reach. A proof of them needs
       ``PIPE_DEPTH`` = 64 and would pass 90 cycles.
   * - Lost records
     - The ``cover`` task reaches its record through an accept in a slot
       without a crossing, because with L = 4 = ``PIPE_DEPTH`` the record is
       lost whenever the accept's own slot carries one. No cover shows a lost
       record.
   * - Readout counter causes
     - ``ro_buf_causes`` is bounded at 16 cycles, because the induction step
       with its helpers was not decided. It reaches window errors, drops,
       ``throttle`` and the release of events without records, but not the
       release of an event with records.
   * - Alignment links and CRC
     - ``link0``, ``link4`` and ``link8`` follow one link of each column and
       row pair to 45 cycles in ``make formal``, and ``any`` covers the other
       six links to 30 cycles. The CRC is left out of the chain and header
       checks (the checker's ``CRC`` parameter is 0), and the simulation
       checker includes it. In the reduced build only payload words 1 and 2
       reach the released columns, and ``wide4`` checks all eight on il_ctl
       and il_lnk_rx alone.
   * - Pattern injection
     - Links selected for injection are left out of the alignment proof.
       Injection is checked in simulation only (``monitor_inject``,
       ``readout_inject``, ``unit/mon`` and ``unit/lnk_rx``).
   * - Induction helpers
     - The k-induction tasks ``mon`` ``counters``, ``hot`` and ``unit`` and
       ``counters`` ``ctl`` need helper assertions that compare the checker's
       reference with the unit's own registers. They hold in the present
       design and in simulation, but a design that encodes the same behaviour
       differently would fail them. ``mon`` ``unit`` follows one link chosen
       by the solver.
   * - Monitoring not proved
     - ``SPY_DATA`` contents, the pattern rows and their presentation, the
       injection selection, the rates and ``OCCUPANCY`` are not in any
       proof.
   * - Clock gates
     - Every proof that holds a RAM wrapper or a gated register bank of
       il_mon replaces ``il_clock_gate`` with the ungated stand-in
       ``il_ro_buf_clock_gate.sv``, so that no proof has a derived clock and
       the gating itself is not in those proofs.
