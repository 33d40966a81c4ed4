il_lnk_rx
=========

``il_lnk_rx`` receives the 36 input links, aligns each of them, checks the frame
of every crossing and releases the payload as a column stream, one payload word
index per cycle. One ``il_lnk_rx_link`` is placed per link. The alignment rules,
the status codes and their precedence are those of the specification, sections
"Link frame" and "Link alignment and status".

Receiver
--------

Each receiver registers its link word, ``link_valid`` and ``link_sof`` once, so
the receiver sees every word one cycle after the port. A header word goes to the
header registers (crossing number and CRC) and a payload word to the input word,
so the input word keeps the last payload word while a header passes. Its state
is down, acquiring or aligned, with a frame position of 0 for the header and 1
to 8 for the payload words. An aligned link expects a header at position 0 and
payload words after it, and a missing or misplaced word, or a masked crossing at
the header position, takes it down.

A link acquires on the first header of a crossing-zero slot when it is not
masked and not aligned for the crossing of that slot. The acquiring frame is
taken as good, and the link becomes aligned, only if its CRC matches and its
header carries the crossing number of the slot. An acquisition window flag
opens at the start of a crossing-zero slot and closes at the first header
tried, at the header position of an aligned link, at the end of the slot and
while the slot is stopped. A link that is aligned for the crossing therefore
never acquires in its slot, even when that frame is broken, and a link whose
first header fails stays down until the next crossing-zero.

The frame of the slot before can still be in progress when a crossing-zero slot
starts. If it is broken there, the link is down for that crossing and the
window stays open. A header that breaks it is then the first header of the
slot, and the receiver starts to acquire on it in the same cycle.

The CRC runs over the payload words as they arrive and is compared with the
header after the eighth word. At that word the verdict of the frame (good, CRC
error, crossing mismatch or down) is stored for the buffer of the crossing. The
header crossing number is compared with the crossing of the slot when the header
is accepted. The running CRC register holds only the part that the payload words
contribute, which starts at zero and stays zero while the words are zero. The
CRC is linear, so the part of ``CRC_INIT`` after eight words is a constant
(``ZERO_PAYLOAD_CRC``), and it is added to the result at the compare.

Buffers and release
-------------------

Every receiver holds three buffers, and the buffer index counts slots (0, 1, 2
and again 0). It ignores the crossing number, because a crossing-zero or the
wrap from 4095 to 0 would otherwise put two live crossings in one buffer. A
slot start reopens its buffer, which sets the stored verdict to down until the
last word of a frame lands there. Payload words whose column lies at ``COLS`` or
beyond are checked by the CRC but not stored.

At phase 8 of a slot the crossing of the slot before is released. Its status
and skew are latched from the buffer, masked taking precedence over the stored
verdict, and the eight payload words are read on the next eight cycles. At skew
0 the header of crossing N + 3 reopens the buffer of N ten cycles after the
verdict of N is latched and two cycles after its last word is read. The release
points are those of the latency budget in the specification.

Column stream
-------------

A beat carries three tower columns of ``ROWS`` towers, payload word g + 1 of
every link, with the link status and the tag of the crossing. Towers of a link
that is not good are sent as zero with a clear nonzero flag. A link selected for
pattern injection sends the pattern row instead and reports good. Pattern rows
are requested one cycle ahead of their beat, and the selection is taken at group
0 and held for the crossing. Beats whose column lies at ``COLS`` or beyond carry
zero.

The tower codes of the beat register load per tower, and the nonzero flags per
group of eight rows of a column, only when a new or held value is nonzero.

Storage and clock gating
------------------------

Synthesis gates the clock of every group of at least eight flip-flops that
share one load enable. The receiver is written so that each of its wide
registers has such an enable, and so that a register loads only when its
content would change.

.. list-table::
   :header-rows: 1

   * - Register, per link
     - Flip-flops
     - Enable groups
     - Loads when
   * - ``word``
     - 32
     - two halves of 16
     - a valid payload word arrives, the receiver is not quiet, and the half
       or its new value is nonzero
   * - ``header_bcid``, ``header_crc``
     - 12 + 16
     - one
     - a valid header arrives and the receiver is not quiet
   * - ``payload``
     - 3 × 8 × 2 × 16 in the full build
     - one per word
     - its payload word is accepted and one of its two towers is nonzero
   * - ``payload_nonzero``
     - 3 × 16 in the full build
     - one per buffer
     - a flag of the buffer changes
   * - ``header_skew``
     - 3 × 4
     - one
     - an accepted header comes at another phase than the one stored for its
       buffer
   * - ``frame_status``
     - 3 × 3
     - one
     - a stored verdict changes
   * - ``crc``
     - 16
     - one
     - a payload word is accepted and the register or the word is nonzero, or
       a header is accepted and the register is nonzero

A tower register keeps its old value when a zero tower arrives, and the read
port returns zero behind a clear flag. At low occupancy the payload words, the
input word and the CRC therefore hold still, and the CRC logic sees constant
inputs. The header registers load once per crossing, and at zero payload only
the bits of the crossing number change.

A receiver is quiet when its link is masked in the next cycle and it stays
down, because it can then neither accept the next word nor break a frame. A
quiet receiver does not load its input word, so a masked link holds still
whatever it carries. The bank in use by a running slot is never written, so
within a slot the mask of the next cycle is the current one. At phase 8 the
next slot may take the other bank, and a link then counts as masked only if
both banks mask it. While the slot is stopped no receiver is quiet.

The valid and start-of-frame registers, the state, the acquisition window
flag, the position, the header crossing check and the window buffer index are
each narrower than eight flip-flops and are not gated. The position changes in
every cycle of an aligned link.

Reset
-----

Reset takes every link down, closes its acquisition window and clears the input
word, the header registers, the CRC, the nonzero flags, the stored verdicts (to
down), the header phases, the released status and skew, the read sequence and
the column stream. The input word, the CRC, the flags, the verdicts and the
header phases are reset because their enables compare against the stored value,
which must therefore never be unknown.

The registers below are read only behind a flag and are always written before
that flag is set, but they feed comparators and the load enables of kept
state. Synthesis can fold the flag into that logic, and a start-up X held
behind a clear flag could then reach the state or the column stream in a
simulation of the netlist from X. They are therefore reset as well, which does
not change when they load.

.. list-table::
   :header-rows: 1

   * - Register
     - Read behind
     - Reaches
   * - ``header_bcid``
     - an accepted header
     - the crossing number compare
   * - ``header_crc``, ``header_mismatch``
     - the last payload word
     - the CRC compare, the alignment state and the stored verdict
   * - ``window_buffer``
     - an accepted payload word or the last one
     - the buffer decode in the load enables of the tower data, the nonzero
       flags and the stored verdicts
   * - ``release_buffer`` (``il_lnk_rx``)
     - the read sequence
     - the buffer decode of the read port of every receiver, and from it the
       load enables of the column stream

The tower data and the release tag are not reset. A tower is read behind its
own nonzero flag by AND and OR terms only, with no adder or comparator before
the column stream register, and the flags are reset, so a word held from
before a reset is never read. The release tag loads at every release and is
read one cycle later, only into the tag of the column stream.

Checkers
--------

``il_lnk_rx_chk`` is bound to every ``il_lnk_rx`` and ``il_lnk_rx_link_chk``
to every receiver.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``beat_on_schedule``, ``beat_group_on_schedule``, ``beat_tag_of_crossing``
     - a column beat comes 19 + g cycles after the internal slot start of a
       valid crossing, with group g and the tag of that crossing, and never
       otherwise
   * - ``pattern_read_on_schedule``, ``pattern_row_on_schedule``
     - pattern row g is read 17 + g cycles after the internal slot start
   * - ``status_code_legal``, ``status_constant_in_crossing``
     - status codes are 0 to 4 and do not change within the beats of a crossing
   * - ``nonzero_matches_code``
     - a tower nonzero flag is set exactly when its code is nonzero
   * - ``never_mixes_frames``
     - a released good, CRC error or crossing mismatch verdict rests on the nine
       words of one frame whose header came in the slot released
   * - ``no_write_to_read_buffer``, ``no_clear_of_read_buffer``,
       ``no_write_at_release``, ``no_clear_of_finishing_frame``
     - a buffer is never written or reopened while it is read or released
   * - ``skipped_word_unused``
     - no word is accepted in the cycle after a quiet receiver skipped its load
   * - ``position_in_frame``, ``status_code_legal`` (receiver)
     - the frame position stays within 0 to 8, and the released status within
       0 to 4

Testbench
---------

``tb_lnk_rx`` runs the full build and, as ``lnk_rx_reduced``, the 6 by 6 grid
of the formal build, against a model of the receivers written from the
specification. It checks every beat, status and skew. Directed cases cover
skews 0 and 8 side by side with frames from the first cycle after reset, every
skew, CRC errors, crossing-number bit errors, frames one word early and nine
words late, a link dropped in mid-frame and back with another skew, failed
alignment frames, a stray header word two cycles before the frame of a
crossing-zero, frames of an aligned link that move at a crossing-zero from skew
2 to 6 and from skew 8 into the payload of the frame before at skew 3, odd
orbit lengths, link masks changed at commits, pattern injection, reset in
mid-traffic, one-cycle resets in each of the nine phases of a slot with links
at every skew, restart with drain and stop, and the crossing-counter wrap at
skew 0. Random traffic follows on a fixed seed. The test fails if a phase of a
running slot had no one-cycle reset.

Throughout the run, the receiver of a link that is masked in both banks and is
down must keep its input word, header registers, nonzero flags, tower data and
header phases from one cycle to the next. The test fails if no such link is
offered a nonzero word.
