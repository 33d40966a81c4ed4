il_ro_buf
=========

``il_ro_buf`` writes the raw core towers, link statuses and tags of every
crossing into the readout pipeline, turns each accept into an event, copies the
window of the event from the pipeline into the derandomizer, and sends the
event over AXI4-Stream with zero suppression. The rules it follows are those of
the specification, section "Readout".

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``il_ro_buf``
     - unit top, wiring of the parts below
   * - ``il_ro_buf_pipe``
     - staging register, pipeline banks and their write schedule
   * - ``il_ro_buf_accept``
     - window check, event numbers, occupancy, drops and ``throttle``
   * - ``il_ro_buf_fifo``
     - event queue and copy queue on ``il_ram_1r1w``
   * - ``il_ro_buf_copy``
     - copy engine from the pipeline to the derandomizer
   * - ``il_ro_buf_derand``
     - derandomizer array and its port arbitration
   * - ``il_ro_buf_load``
     - fetch of one crossing from the derandomizer and its tower ranks
   * - ``il_ro_buf_zs``
     - beat sequence, lane select and stream output
   * - ``il_ro_buf_regs``
     - readout registers and interrupt causes
   * - ``il_ro_buf_chk``
     - bound checker of the unit
   * - ``il_ro_buf_pipe_chk``
     - bound checker of the zero flags

Pipeline
--------

A crossing is stored as four rows of 1024 code bits and 34 side bits, at row
address 4 (x mod ``PIPE_DEPTH``) + q for slot index x. Row q holds core towers
64q to 64q + 63 in tower-index order (tower q alone in the reduced build), the
order of the bitmap and code beats of the record, so the suppressor never has
to transpose a crossing. The side rows together hold the statuses of links 0 to
35 (3 bits each, links that do not exist are 0), the crossing number and the
full slot index, with the slot index in the side row of row 3.

.. list-table::
   :header-rows: 1

   * - Bits of the 136 side bits
     - Content
   * - 107:0
     - status of link L in bits 3L + 2 to 3L
   * - 119:108
     - crossing number
   * - 135:120
     - slot index

The code bits of a row are split into words of 16 towers (256 bits), four in
the full build. A row of fewer than 16 towers is a single word, which is one
tower in the reduced build and four towers at the layout size with a halo of
one. Rows are grouped into banks of 256 rows, and every word of a bank is an
``il_ram_1p`` of its own with its own enable, mapped to one 256 by 256 macro.
The full build has eight banks and 32 code arrays, the reduced build one bank
of 16 rows. A crossing lies in one bank, and only arrays of that bank are
accessed.

Every row also has a side word, which holds its 34 side bits and one zero flag
per code word (38 bits in the full build). The side words of all rows are kept
in one ``il_ram_1p`` of ``4 * PIPE_DEPTH`` words (2048 by 38, one
``fakeram7_2048x39`` macro), which is accessed in every pipeline write and
read cycle.

.. list-table::
   :header-rows: 1

   * - Bits of a side word
     - Content
   * - 33:0
     - side bits 34q + 33 to 34q of the crossing, for row q
   * - 34 + w
     - zero flag of code word w (towers 64q + 16w to 64q + 16w + 15)

A row write always writes the side word and writes only the code words that
hold at least one nonzero tower. The flag of every other word is set. A read
accesses every code word of the bank together with the side word, and a word
whose flag is set reads as zero, so the data that an older crossing left in a
word that was not written never reaches the copy engine. At low occupancy most
code words of a row are not written.

A tower-index row needs every core column, so the column stream is first
collected in a staging register of 256 codes. Each code register loads only
with its own column group, and only when its new or its held code is nonzero,
so a quiet tower holds still. The code registers are reset, because a tower
that is zero in every crossing never loads and would otherwise keep its start
value. The side bits load with the first core column.
The four rows are written in the four cycles after the last core column (group
6 in the full build, group 1 in the reduced build), which ends before the first
core column of the next crossing reloads the staging register and well before
an accept four slots later can read the crossing. Writes are never delayed. A
slot that carries no crossing has no column stream and writes nothing.

Accepts and events
------------------

A carried-a-crossing flag per slot age, shifted at every slot start, tells which
of the last U slots carried a crossing. Flags reset to 0, so slots before the
start read as empty. In every cycle the window check is evaluated for both
configuration banks, and its registers reload whenever a result differs from
the stored one, so at the slot start the settings of the accept's sample cycle
are used. A window is in error when L is above U, when L − W + 1 is below 4, or
when one of its slots did not carry a crossing.

The U flags (480 in the full build) form a shift register of single
flip-flops with a synchronous reset. A generation count or a reset counter
would save only the reset gate of each flip-flop and would add a compare to
every lookup, so the flags keep their reset. The check registers have no reset. They reload in every reset cycle, in
which the flags still hold their old values, so the check result of a reset
cycle is an error for both banks. An accept seen in the first cycle after a
one-cycle reset is therefore a window error, with L and W of the reset cycle's
settings, and never copies rows written before the reset. ``il_ctl`` samples
no accept in the reset cycle, so this case arises in the unit alone. The
registers also reload in the first cycle after reset, because the settings of
a one-cycle reset at power-up are unknown and a reload on a difference alone
would keep them unknown in a simulation from X.

At an accept the event takes the next event number and needs one crossing of
space for a window error, W otherwise. It is dropped when the occupancy plus
that need is above ``4 * DERAND_EVENTS``. A kept event enters the event queue
with its number, accept slot, first window slot, W, error flag and the dropped
flag, which is set when an accept was dropped since the last kept one. A kept
event without error also enters the copy queue with its first slot and W. Both
queues are ``4 * DERAND_EVENTS`` deep, which is enough because every held event
counts at least one crossing.

Copy
----

The copy engine takes the windows in order and reads one pipeline row in every
cycle that no pipeline write uses, five of every nine cycles. The row passes
through one register and is written into the derandomizer in the following
cycle. A crossing therefore needs four free cycles, and one accept every three
slots at W = 3 asks for four of the five. Copy writes take the derandomizer port
before any suppressor read, because the pipeline row behind them can be
overwritten.

The crossings of the derandomizer form a ring of ``4 * DERAND_EVENTS`` places,
filled by the copy engine and emptied by the suppressor in the same order, so
no address is kept with an event. The occupancy rule guarantees a free place
for every crossing that is copied.

A window slot is lost when its rows were overwritten before they were read. The
four writes of a crossing are consecutive and the copy reads the rows in order,
so a copy that read any row of a later crossing also read row 3 of it, and the
slot index stored in row 3 then differs from the window slot. The suppressor
makes that comparison and sends the lost record.

Suppressor
----------

``il_ro_buf_load`` reads the four rows of the next copied crossing into a
buffer of 256 codes, then computes in two registered steps the rank of every
nonzero tower (the number of nonzero towers before it): prefix counts within
groups of 16 towers, then the bases of the groups and the count n. The next
fetch starts in the cycle the buffer is handed on.

``il_ro_buf_zs`` holds the crossing being sent and completes the ranks as it
takes it over. Its sequencer issues one beat per cycle: the event header, then
per record the record header, two status beats, four bitmap beats and
ceil(n / 4) code beats. Code beat k takes the towers with rank 4k to 4k + 3,
lane rank mod 4, so the compaction is a select on precomputed ranks and has no
loop over cycles. The select is split over two stages: the first steers every
tower to its lane and reduces each group of 16 towers, the second merges the
16 groups. A record whose stored slot index differs from its window slot is
sent as a lost record. The event header is issued only once every crossing of
its window is in the derandomizer or the buffers.

Beats enter a queue of 16 words behind the output register, and a beat is
issued only when the queue has a place for it, so nothing in the pipeline
stalls. The first beat of an event leaves only when 12 beats or the whole event
are queued. The margin covers the fetch of the next crossing of the window,
which copy writes can delay, so that an event normally goes out without a gap
while ``m_axis_tready`` is high. The output register holds its beat while
``m_axis_tready`` is low, and reset clears it.

Occupancy and throttle
----------------------

The accept is seen one cycle after its sample, so the internal occupancy is
that of the specification one cycle later. The release of an event, from the
cycle of its last transfer, is delayed by one cycle to match, and ``throttle``
is decided from the next occupancy value, which gives the port timing of the
specification. ``RO_THROTTLE_COUNT`` counts slot starts whose preceding cycle,
the port phase 0, had ``throttle`` high.

An ``RO_WATERMARK`` write is taken in the ready cycle, one cycle before the
access completes at the port. The throttle compare reads ``high_mark_q`` and
``low_mark_q``, copies of the marks that load in the cycle after the write, so
a write completing in cycle c applies to the occupancy from c + 1 and moves
``throttle`` from c + 2. Reset sets the copies to the reset marks together
with the register.

Registers
---------

``il_ro_buf_regs`` takes every access in two request cycles. The first
registers the decoded word as a one-hot select, with the error and the
direction, and holds ``ready`` low. The second raises ``ready``, drives
``read_data`` from the registers through the select and acts on a write.
``il_ctl`` completes the access at the port in the cycle after ``ready``, so a
readout access takes two wait states, or one when it was held through a reset.
Because the decode and the answer are registered, no output of ``il_ro_buf``
depends on an input port within a cycle, which the unit layout needs with its
1100 ps of input and output delay.

.. list-table::
   :header-rows: 1

   * - Cycle
     - ``il_ro_buf_regs``
     - Port
   * - a (first request)
     - select, error and direction registered, ``ready`` low
     - access phase
   * - a + 1
     - ``ready``, ``read_data`` and ``error``, write taken
     - wait state
   * - a + 2
     - request dropped
     - ``pready``, access completes

A read returns the register of cycle a + 1, the cycle before the completion,
and a write changes the register from a + 2. Counters stop at their maximum,
and an increment that meets a clearing write leaves 1. Unlisted addresses and
writes to ``RO_OCCUPANCY`` answer with an error.

A drop pulses ``irq_event[IRQ_DERAND_OVERFLOW]`` and a kept window error pulses
``irq_event[IRQ_WINDOW_ERROR]`` at t(s) + 2, the cycle after the unit sees the
accept. The pulses are registered because the drop and the window error are
decided from ``slot.accept`` and ``slot.tag.epoch`` of the cycle in which the
accept is seen. ``IRQ_STATUS`` then holds the cause from t(s) + 3, and the
three event counters hold their step from t(s) + 2.

The reset marks of ``RO_WATERMARK`` are taken from ``DERAND_EVENTS`` of the
instance, and elaboration stops with an error when one of them does not fit
its 8-bit field.

Storage and clock gating
------------------------

Synthesis gates the clock of every group of at least eight flip-flops that
share one load enable. The wide registers (staging register, load buffer, held
crossing, lane select stages and output queue words) load only with their
data. The control registers below are written so that each group shares one
enable and loads only when its content can change. Their next values are formed
without a multiplexer back from the register, because synthesis would split
such a register off the group with an enable of its own.

.. list-table::
   :header-rows: 1

   * - Registers
     - Module
     - Flip-flops
     - Loads when
   * - ``pre_error``, ``pre_window``, ``pre_latency``
     - ``il_ro_buf_accept``
     - 24
     - a window check result differs from the stored one, in every reset
       cycle and in the first cycle after reset
   * - ``occupancy``
     - ``il_ro_buf_accept``
     - 8
     - an event is kept or a release is due
   * - ``high_mark_q``, ``low_mark_q``
     - ``il_ro_buf_regs``
     - 16
     - in the cycle after an ``RO_WATERMARK`` write
   * - ``write_pointer``, ``read_pointer``, ``stored``, ``valid``
     - ``il_ro_buf_fifo``, per queue
     - 20
     - a push, a load of the output word or a pop
   * - ``queue_head``, ``queue_tail``, ``queue_count``, ``queue_lasts``
     - ``il_ro_buf_zs``
     - 18
     - a beat enters or leaves the output queue

Synthesis takes ``queue_head`` into the read port of the output queue, where
its four flip-flops stay without a gate. Groups of fewer than eight
flip-flops with no partner on their enable keep the enable multiplexer: the
sequencer states, the row and crossing counters of ``il_ro_buf_copy`` and
``il_ro_buf_load``, ``available``, ``release_size_q`` and the single-bit flags.
The figures of il_ro_buf in ``make synth`` are in ``README.md`` (Measured
results) for the full build and in ``syn/README.rst`` (Measured figures) at
the layout size.

Checks
------

``il_ro_buf_pipe_chk`` is bound into every pipeline. It checks that the zero
flags written with a row match its code words and that a flagged word is read
as zero.

``il_ro_buf_chk`` is bound into every instance. It checks the stream hold and
reset rules, the bounds of both queues, of the occupancy and of the copied
crossings, and that event headers leave in accept order with nothing lost or
duplicated and with the dropped flag exactly at a gap. The same ordering
property is proved by ``dv/formal/ro_order.sby`` (see the verification plan).
