Ilish-L1Calo interface specification
====================================

Ilish-L1Calo is a level-1 calorimeter trigger processor. Every bunch crossing it
receives 576 towers on 36 input links, and exactly 54 clock cycles after the
reference point of that crossing it sends, on four object links, the twelve
highest isolated e/γ candidates, the eight highest jets, the scalar and missing
transverse-energy sums, the 64 region codes and the per-link bad flags of its
16 by 16 tower core. Accepted crossings are read out of a 512-crossing pipeline
over AXI4-Stream. The chip is configured over APB4 and timed by a 4-bit
fast-command port.

The chip has one clock (``clk``, 360 MHz) and one synchronous, active-high
reset (``rst``). A bunch crossing occupies a slot of nine cycles. Every input is
sampled on the rising edge of ``clk`` and every output is driven from a
register, except ``pready`` (see `APB4 slave`_).

This document states what is seen at the ports and in the registers. Cycle
numbers are port cycles.

Parameters and builds
---------------------

The top module ``il_l1calo`` has the parameters below. Two builds are shipped.
Every number in this document is given for the full build. The reduced build
follows the same rules with the sizes derived from its parameters.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Meaning
     - Full build
     - Reduced build
   * - ``ROWS``
     - tower rows (η) of the grid, halo included
     - 24
     - 6
   * - ``COLS``
     - tower columns (φ) of the grid, halo included
     - 24
     - 6
   * - ``HALO``
     - halo width on every side
     - 4
     - 2
   * - ``PLANES``
     - e/γ threshold planes
     - 6
     - 2
   * - ``PIPE_DEPTH``
     - readout pipeline depth in crossings
     - 512
     - 4
   * - ``DERAND_EVENTS``
     - derandomizer capacity in events of three crossings
     - 16
     - 4

Derived sizes: the link count is ``LINKS = 3 * ROWS / 2`` (36), the core is
``CORE = ROWS - 2 * HALO`` towers square (16), there are ``(CORE/2)^2`` regions
and jet positions (64) and ``(ROWS/2) * (COLS/2)`` geometry-mask groups (144).
The reduced build has one region and one jet position. In the reduced build
planes 1 and 2 exist and the plane-enable bits and region codes of planes 3 to 6
are unused. Every control and shadow register exists in both builds and reads
back as written, and the settings of rows, columns, links, groups and planes
that the reduced build does not have are unused.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - clock, 360 MHz
   * - ``rst``
     - in
     - 1
     - synchronous reset, active high
   * - ``link_data``
     - in
     - 36 x 32
     - input link words, ``link_data[L]`` for link L
   * - ``link_valid``
     - in
     - 36
     - word qualifier per link
   * - ``link_sof``
     - in
     - 36
     - start of frame per link, high with the header word
   * - ``obj_data``
     - out
     - 4 x 32
     - object link words, ``obj_data[K]`` for object link K
   * - ``obj_valid``
     - out
     - 1
     - object word qualifier, common to the four object links
   * - ``obj_sof``
     - out
     - 1
     - object start of frame, common to the four object links
   * - ``fast_cmd``
     - in
     - 4
     - fast commands: bit 0 crossing-zero, bit 1 resync, bit 2 accept, bit 3 test pulse
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 16
     - APB4 byte address, bits 1:0 ignored
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 byte strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``pready``
     - out
     - 1
     - APB4 ready
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pslverr``
     - out
     - 1
     - APB4 error
   * - ``m_axis_tdata``
     - out
     - 64
     - readout stream data
   * - ``m_axis_tvalid``
     - out
     - 1
     - readout stream valid
   * - ``m_axis_tready``
     - in
     - 1
     - readout stream ready
   * - ``m_axis_tlast``
     - out
     - 1
     - last beat of an event
   * - ``throttle``
     - out
     - 1
     - derandomizer above its high-water mark
   * - ``irq``
     - out
     - 1
     - interrupt, level, active high

Reset
~~~~~

From the cycle after ``rst`` is first sampled high up to and including the
first cycle after it falls, every output is at its idle value: ``obj_valid``,
``obj_sof``, ``obj_data``, ``m_axis_tvalid``, ``m_axis_tlast``,
``m_axis_tdata``, ``throttle``, ``irq``, ``prdata`` and ``pslverr`` are 0.
``pready`` is 0 in every cycle in which ``rst`` is high, the first one
included, so no access completes while the registers are being reset.
Link and fast-command inputs sampled while ``rst`` is high are ignored. Reset
returns every register, configuration included, to its reset value, stops the
slot and marks every link down. The chip has one clock domain, so there is no
partial reset.

In the first cycle after ``rst`` falls the chip accepts an APB setup phase, a
crossing-zero on ``fast_cmd`` (which starts the slot) and a link header word
(which is captured if it belongs to the crossing-zero's crossing). Object frames
start once the first crossing has been processed, at t(0) + 54.

Slot timing and fast commands
-----------------------------

After reset the slot is stopped. The first port cycle in which ``fast_cmd[0]``
(crossing-zero) is sampled high starts it: that cycle is t(0), phase 0 of the
slot of crossing 0. Phases then run 0 to 8, and t(N + 1) = t(N) + 9. The
crossing number is 12 bits and wraps from 4095 to 0. The slot index is a 16-bit
count of slots since the slot was first started after reset. It advances every
slot, wraps at 65535, and is never reloaded by a crossing-zero or a restart.

While the slot runs, ``fast_cmd`` is sampled at phase 0 of every slot. The
commands sampled at t(k) belong to slot k, and the bits act independently, so
any combination in one sample has the effect of each bit alone.

.. list-table::
   :header-rows: 1

   * - Bit
     - Command
     - Effect when sampled at phase 0 of slot k
   * - 0
     - crossing-zero
     - the crossing number of slot k becomes 0, and links that are down try to
       align on this crossing
   * - 1
     - resync
     - commits the shadow registers if a commit has been requested (see
       `Configuration commit`_)
   * - 2
     - accept
     - reads the readout window of slot k (see `Readout`_)
   * - 3
     - test pulse
     - triggers pattern injection and the spy buffer where they are armed for it

A crossing-zero sampled while the slot runs at a phase other than 0 is ignored,
counted in ``CZ_IGNORED_COUNT`` and raises ``IRQ_STATUS.CZ_IGNORED``. The other
three bits are ignored at phases other than 0. Before the slot has started they
are ignored too, except in the cycle of the crossing-zero that starts it, which
is phase 0 of slot 0.

Restart
~~~~~~~

Software restarts the slot by writing 1 to ``CTRL.RESTART``. The request takes
effect at the next phase 0, slot k + 1. A write whose access phase completes in
the port cycle of a phase 0 takes effect at that phase 0, so that slot already
carries no crossing. Slots k + 1 to k + 6 keep the old phase
but carry no crossing, so every crossing already started leaves the chip intact.
During these six slots ``STATUS.DRAINING`` is set, crossing-zeros are ignored
and counted, and the other fast commands act as usual. At the cycle that would
be phase 0 of slot k + 7 the slot stops, ``STATUS.WAITING`` is set and every
link is marked down. A crossing-zero in that cycle is ignored and counted. The
other fast commands in that cycle are ignored as while the slot waits, so an
accept takes no event number, a resync commits nothing and a test pulse
triggers nothing. The
next crossing-zero starts the slot again as after reset, as crossing 0, and the
links align on it. The slot index is not reloaded, so the first slot after the
restart has the index that slot k + 7 would have had. A restart request while
draining or waiting is ignored. This includes a write that completes in the
cycle of the crossing-zero that starts the slot, because the slot is still
waiting in that cycle.

Latency
~~~~~~~

The reference point of crossing N is t(N), phase 0 of its slot. The output
frame of crossing N starts at exactly t(N) + 54, on all four object links, and
its header carries the crossing number (N + 6) mod 4096, computed from N. At
skew 0 each object word leaves 54 cycles after the input word in the same frame
position, and the skew of a link does not move the output. A slot that carries
no crossing produces no output frame. The budget below gives the cycle, after
t(N), at which each unit delivers its last result for crossing N.
Only the last row is a port-level requirement.

.. list-table::
   :header-rows: 1

   * - Point
     - Cycle after t(N)
   * - last input word at skew 8, at the port
     - 16
   * - lnk_rx: CRC verdict latched, payload word w released (w = 1 to 8)
     - 19 + w
   * - twr_cal: calibrated payload word w
     - 23 + w
   * - eg_find, jet_find, esum: last region column, jet column and sums
     - 40
   * - jet_find: pile-up estimate P, Nq and fallback flag
     - 37
   * - obj_sort: sorted lists, pile-up subtracted
     - 49
   * - out_fmt: frame and CRC complete
     - 53
   * - output header on the object links
     - 54

Link frame
----------

Each input link carries one frame per crossing, nine consecutive words with
``link_valid`` high: a header word with ``link_sof`` high, then eight payload
words with ``link_sof`` low. Between frames ``link_valid`` may be low. A header
is a word with ``link_sof`` and ``link_valid`` both high.

.. list-table:: Header word
   :header-rows: 1

   * - Bits
     - Field
   * - 31:20
     - crossing number of the frame
   * - 19:16
     - front-end status, carried but not interpreted
   * - 15:0
     - CRC-16 of the eight payload words

The CRC uses the polynomial 0x1021 with initial value 0xFFFF, no reflection and
no final inversion. It is computed over the eight payload words in order, each
word from bit 31 down to bit 0. This equals CRC-16/CCITT-FALSE over the payload
taken as 32 bytes, most significant byte of each word first.

A payload word holds two towers of one column. Bits 15:0 hold the even row and
bits 31:16 the odd row. Each tower is a 16-bit raw code with the EM code in its
low byte and the HAD code in its high byte.

The object links use the same framing: a header with ``obj_sof`` high, then
eight payload words, with ``obj_valid`` high for the nine cycles. The header
holds the output crossing number in bits 31:20, the output status in bits 19:16
and the CRC-16 of that object link's eight payload words in bits 15:0.

Geometry
--------

Towers are indexed by row η (0 to 23) and column φ (0 to 23). The core is rows
and columns 4 to 19. The halo is the four rows or columns around the core on
every side, and it only supplies neighbours: no object or sum is reported for a
halo position.

Link L (0 to 35) carries rows 2(L mod 12) and 2(L mod 12) + 1. Its payload word
w (1 to 8) carries column 3(w − 1) + floor(L / 12). The 36 payload words of one
word index therefore hold three adjacent columns. In general the link count per
column is ``ROWS / 2`` and the column is ``3(w − 1) + floor(L / (ROWS/2))``.
Payload words whose column is ``COLS`` or more are framed and covered by the CRC
and are otherwise ignored (this happens in the reduced build only).

.. list-table:: Derived indices
   :header-rows: 1

   * - Item
     - Towers
     - Index
   * - core tower
     - (η, φ) with 4 ≤ η, φ ≤ 19
     - t = 16(η − 4) + (φ − 4), 0 to 255
   * - region
     - 2 by 2, rows 4 + 2ρ and 5 + 2ρ, columns 4 + 2κ and 5 + 2κ, ρ and κ 0 to 7
     - r = 8ρ + κ, 0 to 63
   * - super-tower (i, j)
     - 2 by 2, rows 2i and 2i + 1, columns 2j and 2j + 1, i and j 0 to 11
     - (i, j)
   * - jet position
     - super-tower (i, j) with 2 ≤ i, j ≤ 9
     - p = 8(i − 2) + (j − 2), 0 to 63
   * - geometry-mask group
     - super-tower (i, j), halo included
     - g = 12i + j, 0 to 143
   * - core column
     - φ = 4 + c
     - c, 0 to 15

Link alignment and status
-------------------------

Every link is down after reset and after a restart. A link that is down aligns
at a crossing-zero: if, in the slot of the crossing-zero, its header arrives
at t + s with s from 0 to 8, the nine words are consecutive with
``link_valid`` high, the header crossing number is 0 and the CRC is correct,
the link is aligned with skew s from that crossing on, and that crossing is
good. The first header in that slot decides.
Otherwise it stays down, with status down for that crossing, until the next
crossing-zero.

An aligned link with skew s expects the frame of crossing N with its header at
t(N) + s and its payload words at t(N) + s + w. The frame of crossing N is
broken when ``link_sof`` or ``link_valid`` is low in its header cycle, when
``link_valid`` is low in one of its payload cycles, or when ``link_sof`` is high
in one of its payload cycles. A header at any other phase (a frame early or
late) breaks the frame of the crossing whose expected frame window contains that
cycle, and when it falls between frames it breaks the frame of the next
crossing. A broken frame takes the link down: that crossing and every later
crossing report the link down until it aligns again. A crossing-zero does not
change the skew of a link that is aligned. When the frame of the crossing-zero's
own crossing is broken, the link is down from that crossing and does not align
in that slot. A link taken down by the frame of the crossing before may align on
the first header of the slot.

The status of link L for crossing N is decided by its own frame, in this order
of precedence:

.. list-table::
   :header-rows: 1

   * - Code
     - Status
     - Condition
     - Towers of the link
     - Counter (mon)
   * - 4
     - masked
     - the link is masked in the configuration of crossing N
     - raw code 0
     - none
   * - 3
     - down
     - the link is down, or the frame of N is broken
     - bad
     - ``LINK_DOWN_COUNT``
   * - 1
     - CRC error
     - the CRC of the frame does not match its header
     - bad
     - ``LINK_CRC_COUNT``
   * - 2
     - crossing mismatch
     - the header crossing number differs from N
     - bad
     - ``LINK_BCID_COUNT``
   * - 0
     - good
     - none of the above
     - as received
     - none

A link is bad for a crossing when its status is down, CRC error or crossing
mismatch. A CRC error or a crossing mismatch affects that crossing only and does
not take the link down. A masked link ignores its inputs and is taken down, so
once it is unmasked it reports down until it aligns at a crossing-zero. Towers
of a bad link reach every consumer as bad towers (see `Tower calibration`_),
never partly.

Pattern injection replaces the payload of the selected links in an injected
crossing and reports those links good whatever their own status and mask (see
`Monitoring`_).

Tower calibration
-----------------

The 8-bit code of each layer has a 3-bit exponent e (bits 7:5) and a 5-bit
mantissa m (bits 4:0). Its linear energy is E = m when e is 0, and
E = (32 + m) << (e − 1) otherwise, at most 4032. The layer's transverse energy is

   ET = (E × k + 512) >> 10

with k the 10-bit factor of the tower's row and layer (``ROW_FACTOR``), so ET is
at most 4028. Code 0xFF is the saturation marker: that layer's ET is 4095 and the
tower is saturated. The tower's total is ET_tower = EM ET + HAD ET (13 bits).

Class coder
~~~~~~~~~~~

Each code c from 1 to 6 has a mode (electron or quiet) and a 12-bit threshold
T_c (``CLASS_CFG``). The five band edges B_0 to B_4 and six ratio cuts R_0 to
R_5 are 12 and 8 bits. With EM and HAD the two layer ETs:

1. The band b (0 to 5) is the number of band edges B_i with EM ≥ B_i. The ratio
   cut passes when HAD × 256 ≤ EM × R_b.
2. If the ratio cut passes and EM ≥ T_c for at least one electron-mode code c,
   the class is the highest such c.
3. Otherwise, if EM + HAD < ``QUIET_BOUND``, the class is 0.
4. Otherwise, the class is the lowest quiet-mode code c with T_c > EM + HAD, if
   there is one.
5. Otherwise the class is 7.

Overrides
~~~~~~~~~

Each tower then has four values: the e/γ class, the e/γ EM ET with its
saturation flag, and the tower ET (EM + HAD) with its saturation flag, set when
either layer is saturated. The overrides apply in this order:

.. list-table::
   :header-rows: 1

   * - Condition
     - e/γ class
     - e/γ EM ET
     - tower ET
   * - link bad
     - 7
     - 0, not saturated
     - 0, not saturated
   * - link masked
     - 0
     - 0, not saturated
     - 0, not saturated
   * - geometry-mask bit of the tower's group set
     - 0
     - 0, not saturated
     - unchanged

The geometry mask applies after the link overrides, so a masked group on a bad
link has e/γ class 0. Jets and sums see the tower ET of a geometry-masked
tower.

e/γ identification
------------------

Each plane p (1 to ``PLANES``) has a threshold t_p, which is p in normal
running. In self-check mode every plane uses ``PLANE_CTRL.SELFCHECK_THRESHOLD``
and every plane is enabled, whatever ``PLANE_CTRL.ENABLE`` holds. A plane
decodes each tower to Q (e/γ class < t_p) and E (e/γ class = t_p). A disabled
plane produces no flags.

Templates
~~~~~~~~~

A template T(η0, φ0) is the 4 by 4 block of rows η0 − 1 to η0 + 2 and columns
φ0 − 1 to φ0 + 2. Its rows are named A to D and its columns 0 to 3, so the
inner 2 by 2 is B1 = (η0, φ0), B2 = (η0, φ0 + 1), C1 = (η0 + 1, φ0) and
C2 = (η0 + 1, φ0 + 1). Templates are placed at every η0 from 3 to 19 and every
φ0 from 4 to 19 (in general from ``HALO − 1`` to ``ROWS − HALO − 1`` and from
``HALO`` to ``COLS − HALO − 1``). A template fires in plane p when
F = C1 · C2 · C3 · C4 · ¬D · ¬N, the evaluation function of *Isolated Electron
Pattern Logic*, section 4.2, figure 7, with BOTTOM and RIGHT held at 0 because
the halo supplies every neighbour::

   C1 = QA0·QA1·QB0 + ¬EB1·QA1·QB0 + ¬EB1·QA1·¬EC1 + ¬EB1·QB0·¬EB2 + ¬EB1·¬EB2·¬EC1
   C2 = QD0·QD1·QC0 + ¬EC1·QD1·QC0 + ¬EC1·QD1·¬EB1 + ¬EC1·QC0·¬EC2 + ¬EC1·¬EC2·¬EB1
   C3 = QD3·QD2·QC3 + ¬EC2·QD2·QC3 + ¬EC2·QD2·¬EB2 + ¬EC2·QC3·¬EC1 + ¬EC2·¬EC1·¬EB2
   C4 = QA3·QA2·QB3 + ¬EB2·QA2·QB3 + ¬EB2·QA2·¬EC2 + ¬EB2·QB3·¬EB1 + ¬EB2·¬EB1·¬EC2
   D  = QB1·QC1 + QB1·QB2
   N  = ¬EB1·¬QB1 + ¬EB2·¬QB2 + ¬EC1·¬QC1 + ¬EC2·¬QC2

A fired template assigns its candidate to B1 when EB1 is set and to C1
otherwise (F implies that one of them is E). An assignment to a tower outside
the core is dropped, because the neighbouring chip makes the same assignment
from the same towers and reports it.

Regions
~~~~~~~

A region's E-flag in plane p is the OR of the plane's assignments into its four
towers. Its Q-flag is set when its four towers have e/γ class 0. Its code is
t_p of the highest-numbered enabled plane whose E-flag is set, otherwise 0 when
its Q-flag is set, otherwise 7. In self-check mode the code is therefore the
self-check threshold wherever a plane finds a candidate.

The region's cluster ET (14 bits) is the sum of the e/γ EM ET of the inner
2 by 2 of one template of the winning plane, and its saturation flag is the OR
of those four towers' e/γ saturation flags. For the region with top-left tower
(ηa, φa), six templates can assign into it. The first of them, in the order
below, that fires in the winning plane and assigns into the region is used:

1. T(ηa − 1, φa), through its C1
2. T(ηa, φa), through B1 or C1
3. T(ηa + 1, φa), through its B1
4. T(ηa − 1, φa + 1), through its C1
5. T(ηa, φa + 1), through B1 or C1
6. T(ηa + 1, φa + 1), through its B1

With the evaluation function above, no two of these templates fire in one
plane and both assign into the region, so at most one of them qualifies and the
order never has to decide. The order is the rule wherever it could.

A region with code 0 or 7 has cluster ET 0 and no saturation flag. No two
planes can give an E-flag to the same region in one crossing (plane
exclusivity), because a tower that is E in one plane is neither Q nor E in every
lower plane.

Jets
----

Super-tower sums S(i, j) (15 bits) are the sums of the tower ET of their four
towers. For each jet position (i, j) the window sum W(i, j) (19 bits) is the sum
of S over i − 1 to i + 1 and j − 1 to j + 1. The position holds a jet when

* S(i, j) ≥ ``JET_SEED``,
* S(i, j) > S of (i − 1, j − 1), (i − 1, j), (i − 1, j + 1) and (i, j − 1), and
* S(i, j) ≥ S of (i, j + 1), (i + 1, j − 1), (i + 1, j) and (i + 1, j + 1).

The jet's ET is W(i, j) and its saturation flag is the OR of the tower
saturation flags of the 36 towers of the window. Sums are never clamped, and a
19-bit field holds every possible W.

Energy sums
-----------

A core tower contributes when its tower ET is at least ``SUM_THRESHOLD``
(13 bits). For each core column c the column sum C_c (17 bits) is the sum of
the tower ET of its contributing towers. Then

   ΣET = Σ C_c
   Ex = Σ ((C_c × cos_c + 512) >>> 10)
   Ey = Σ ((C_c × sin_c + 512) >>> 10)

where cos_c and sin_c are the signed 12-bit factors of ``COL_FACTOR`` in units
of 2^−10, the product is exact and >>> is an arithmetic shift (rounding toward
minus infinity after adding 512). The rounding is applied once per column. The
sums are saturated when any contributing tower is saturated. ΣET needs 22 bits
and Ex and Ey 25 bits signed, and they are narrowed only in the output fields.

Object selection
----------------

The e/γ candidates are the regions with codes 1 to 6, with key cluster ET. The
jet candidates are the jet positions that hold a jet, with key jet ET. Within
each list a higher key comes first and equal keys are ordered by the lower
region index or jet position first. The twelve e/γ and eight jet objects are the
first entries of the ordered lists. An unused object is a word of zeros.
With pile-up subtraction enabled, the jet objects are then changed as given in
`Pile-up subtraction`_.

Pile-up subtraction
-------------------

Pile-up subtraction is enabled for a crossing by ``PILEUP_CTRL.ENABLE`` in the
configuration of that crossing. It is disabled after reset. While it is
disabled, every jet object is as given in `Object selection`_, and P, Nq and the
fallback flag are 0 in the frame, so the frame does not depend on the other
pile-up settings.

Quiet super-towers
~~~~~~~~~~~~~~~~~~

Every super-tower of the grid takes part, halo included: 144 in the full build
and 9 in the reduced build. Super-tower (i, j) holds towers of columns 2j and
2j + 1 of row pair i, which come from links (ROWS/2)·(2j mod 3) + i and
(ROWS/2)·((2j + 1) mod 3) + i. A super-tower is excluded when one of these two
links has the status CRC error, crossing mismatch, down or masked in the
crossing (see `Link alignment and status`_). A link replaced by pattern
injection is reported good and is not excluded. A super-tower that is not
excluded is quiet when its sum S is less than ``PILEUP_CTRL.QUIET_THRESHOLD``.
Nq is the number of quiet super-towers of the crossing and Σq the sum of their S.

Estimate
~~~~~~~~

The pile-up of a jet window is

   R(n) = (9 × 65536 + floor(n / 2)) div n, for n = 1 to the number of super-towers

   P = (Σq × R(Nq) + 32768) >> 16

which differs from nine times the mean S of the quiet super-towers, rounded to
the nearest integer, by at most 4, and by at most 1 while that mean is 100 or
less. When Nq is
less than ``PILEUP_CTRL.MIN_COUNT``, or Nq is 0, the estimate is not used: P is
``PILEUP_FALLBACK`` and the fallback flag of the crossing is set. A
``MIN_COUNT`` of 0 therefore acts as 1. Nq is the count of quiet super-towers
whether or not the fallback is used. Σq is at most 144 × 4094 and fits in
20 bits, R(n) fits in 20 bits, the product is less than 2^32, and the estimate
is at most 36,850 (Nq of 119 with every quiet S at 4094), which fits in 16
bits. S and the quiet test do not depend on the geometry mask, which acts on
e/γ only. P, Nq and the fallback flag are sent in payload word 24 of every
crossing (see `Object link payload`_).

Jets
~~~~

Jets are found and ordered on the window sums W exactly as without
subtraction, so the jet rule, the seed and the order do not change. Jet object k
(0 to 7) is then taken from entry k of the ordered jet list:

* when the entry's W is greater than P, the object has ET W − P, and its
  position and saturation flag are those of the entry,
* when W ≤ P, or there is no entry k, the object is a word of zeros.

Because P is the same for every jet of a crossing, the jets that are dropped
are the last ones of the list, and the result equals subtracting P from every
jet, dropping those at or below zero and ordering the rest. Fewer than eight
jets may be reported even when more than eight positions hold a jet.

A jet whose window holds an excluded super-tower has the excluded flag set in
its word. A window spans six tower columns, which come from all three links of
each of its three row pairs, so the flag of the jet at super-tower (i, j) is
set exactly when one of the nine links (ROWS/2)·m + i', with m 0 to 2 and i'
from i − 1 to i + 1, is bad or masked in the crossing. The ET of such a jet lacks the energy of the
towers of that link and is still reduced by the full P, because P is one value
for the crossing. A correction per window would change the order of the jets
after they have been selected. The flag is 0 while subtraction is disabled.

``ΣET``, Ex and Ey, the region codes, the readout and ``JET_RATE`` do not
depend on pile-up subtraction. ``JET_RATE`` counts the jets found by the jet
rule, before any is dropped.

Object link payload
-------------------

The 32 payload words of a crossing are numbered k = 0 to 31. Word k is payload
word (k mod 8) + 1 of object link floor(k / 8).

.. list-table::
   :header-rows: 1

   * - k
     - Content
   * - 0 to 11
     - e/γ objects 0 to 11
   * - 12 to 19
     - jets 0 to 7
   * - 20
     - ΣET
   * - 21
     - Ex
   * - 22
     - Ey
   * - 23
     - bad flags of links 0 to 31 in bits 31:0
   * - 24
     - bad flags of links 32 to 35 in bits 3:0, pile-up P in bits 19:4, Nq in
       bits 27:20, fallback flag in bit 28, bits 31:29 0
   * - 25 to 31
     - region codes, word 25 + m holding regions 10m to 10m + 9, region 10m + n
       in bits 3n + 2 to 3n, bits 31:30 0 (word 31 holds regions 60 to 63)

.. list-table:: e/γ object word
   :header-rows: 1

   * - Bits
     - Field
   * - 31
     - valid
   * - 30:24
     - 0
   * - 23:21
     - region code (1 to 6)
   * - 20:15
     - region index
   * - 14
     - saturated
   * - 13:0
     - cluster ET

.. list-table:: Jet word
   :header-rows: 1

   * - Bits
     - Field
   * - 31
     - valid
   * - 30:27
     - 0
   * - 26
     - excluded: the window holds a super-tower of a bad or masked link, with
       pile-up subtraction enabled
   * - 25:20
     - jet position
   * - 19
     - saturated
   * - 18:0
     - jet ET, W − P with pile-up subtraction enabled

.. list-table:: Sum words
   :header-rows: 1

   * - Bits
     - ΣET word
     - Ex and Ey words
   * - 31:22
     - 0
     - 0
   * - 21
     - overflow: ΣET > 1,048,575
     - overflow: value outside −524,288 to 524,287
   * - 20
     - saturated
     - saturated
   * - 19:0
     - ΣET, limited to 1,048,575
     - two's complement, limited to −524,288 and 524,287

The output header status, the same on all four links, is:

.. list-table::
   :header-rows: 1

   * - Bit
     - Meaning
   * - 0
     - at least one link bad in the crossing
   * - 1
     - a saturated or overflow bit is set somewhere in the payload
   * - 2
     - configuration epoch of the crossing
   * - 3
     - self-check mode of the crossing's configuration

Bit 1 is taken from the payload as sent, so the saturation flag of a jet
dropped by pile-up subtraction does not set it.

In the reduced build the payload layout is the same, with one region code, at
most one e/γ object and one jet, and nine link bad flags. Word 24 carries P, Nq
and the fallback flag in the same bits, and its bits 3:0 are 0.

Configuration commit
--------------------

The committed settings are written by software into shadow registers and take
effect only through a commit, so that every crossing is processed wholly under
one configuration. The chip keeps two banks of committed settings and an epoch
bit. Every crossing carries the epoch in force at its slot, and every stage
that reads a setting for that crossing reads the bank selected by it. Both banks
and the shadow registers reset to the same values, and the epoch resets to 0.

Software writes the shadow registers, then sets ``CTRL.COMMIT_REQUEST``. From
that write until the commit has been made, writes to shadow registers are
refused with ``pslverr`` and counted in ``REFUSED_COUNT``, so a commit never
takes a half-written menu. Reads of shadow registers always return the shadow.

While the slot runs, a resync sampled at t(k) with ``COMMIT_REQUEST`` set
commits when at least six slots have passed since the slot of the previous
commit (k ≥ j + 6 for a previous commit in slot j, or no previous commit since
the slot started). The shadow is copied into the bank not in use, the epoch
flips for crossings k + 1 onward, ``COMMIT_REQUEST`` clears, ``COMMIT_COUNT``
counts and ``IRQ_STATUS.COMMIT_DONE`` is set. The copy is made in cycle
t(k) + 1. A shadow write whose access completes at t(k) + 1 or earlier is
refused, and a ``COMMIT_REQUEST`` write completing there is taken by the commit
being made. A ``COMMIT_REQUEST`` write completing at t(k) + 2 or later makes a
new request, and ``COMMIT_REQUEST`` reads 0 from t(k) + 2 unless such a write
sets it again. A resync that comes sooner than six slots after the previous
commit is deferred: ``DEFER_COUNT`` counts, ``STATUS.COMMIT_DEFERRED`` is set,
and the commit is made as above at slot j + 6, without another resync. A
resync while a commit is deferred, or with ``COMMIT_REQUEST`` clear, has no
effect. The six-slot spacing guarantees that no crossing of the bank being
overwritten is still in the chip.

While the slot is stopped or waiting, setting ``COMMIT_REQUEST`` commits at
once: the shadow is copied into both banks in the next cycle,
``COMMIT_REQUEST`` clears, ``COMMIT_COUNT`` counts and ``IRQ_STATUS.COMMIT_DONE``
is set. The epoch does not change. This is how the chip is configured before
the first crossing-zero. A crossing-zero sampled in the cycle of the copy or
later starts the slot under the copied settings, so crossing 0 is processed
wholly under them. A ``COMMIT_REQUEST`` write that completes in the cycle of
the crossing-zero that starts the slot is taken as a request made while the
slot runs, and its commit waits for a resync. A resync sampled with the
crossing-zero that starts the slot therefore commits nothing. A commit still
requested or deferred when a drained slot stops is made in the same way in the
cycle after the stop, and the deferral ends.

Readout settings (``READOUT``) are taken from the bank of the accept's slot when
the accept is sampled, so pending accepts keep the window they were accepted
with.

Registers
---------

Registers are 32 bits wide at word addresses. Bits not listed read 0 and ignore
writes. Writes honour ``pstrb`` per byte. An access to an address not listed
completes with ``pslverr`` high, ignores the write and reads 0. A write to a
read-only register completes with ``pslverr`` high and has no effect. A write
to a counter (access RC) clears it and completes without ``pslverr``.

Access codes: RW read and write, RO read only, W1C write 1 to clear, W1S write 1
to set, RC read only and cleared by any write, SH shadowed (read and write,
committed at a resync).

.. list-table:: Control registers
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Access
     - Reset
     - Description
   * - 0x0000
     - ``ID``
     - 31:0
     - RO
     - 0x494C4331
     - chip identifier
   * - 0x0004
     - ``CTRL``
     - 0 ``COMMIT_REQUEST``, 1 ``RESTART``
     - W1S
     - 0
     - commit request (reads 1 until committed), restart request (reads 0)
   * - 0x0008
     - ``STATUS``
     - 0 running (also while draining), 1 draining, 2 waiting, 3 commit
       pending, 4 commit deferred, 5 epoch
     - RO
     - 0x04
     - slot and commit state
   * - 0x000C
     - ``IRQ_STATUS``
     - 0 ``COMMIT_DONE``, 1 ``CZ_IGNORED``, 2 ``LINK_ERROR``, 3 ``SELFCHECK``,
       4 ``DERAND_OVERFLOW``, 5 ``WINDOW_ERROR``, 6 ``SPY_DONE``, 7 ``HOT_TOWER``
     - W1C
     - 0
     - sticky interrupt causes
   * - 0x0010
     - ``IRQ_ENABLE``
     - 7:0
     - RW
     - 0
     - ``irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``
   * - 0x0014
     - ``BCID``
     - 11:0
     - RO
     - 0
     - crossing number of the current slot
   * - 0x0018
     - ``SLOT_INDEX``
     - 15:0
     - RO
     - 0
     - slot index of the current slot
   * - 0x001C
     - ``CZ_IGNORED_COUNT``
     - 31:0
     - RC
     - 0
     - crossing-zeros ignored (off phase or while draining)
   * - 0x0020
     - ``DEFER_COUNT``
     - 31:0
     - RC
     - 0
     - deferred resyncs
   * - 0x0024
     - ``COMMIT_COUNT``
     - 31:0
     - RC
     - 0
     - commits made
   * - 0x0028
     - ``REFUSED_COUNT``
     - 31:0
     - RC
     - 0
     - shadow writes refused while a commit was pending
   * - 0x002C
     - ``SCRATCH``
     - 31:0
     - RW
     - 0
     - free for software

.. list-table:: Shadow registers (access SH)
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Reset
     - Description
   * - 0x0100 + 4(c − 1), c = 1 to 6
     - ``CLASS_CFG[c]``
     - 11:0 threshold T_c, 16 electron mode (1) or quiet mode (0)
     - T_c = 16c, electron
     - class coder code c
   * - 0x0118
     - ``QUIET_BOUND``
     - 11:0
     - 8
     - code-0 quiet bound
   * - 0x0120 + 4i, i = 0 to 4
     - ``BAND_EDGE[i]``
     - 11:0
     - 64(i + 1)
     - band edge B_i
   * - 0x0140 + 4b, b = 0 to 5
     - ``RATIO_CUT[b]``
     - 7:0
     - 64
     - ratio cut R_b
   * - 0x0160
     - ``PLANE_CTRL``
     - 5:0 ``ENABLE`` (bit p − 1 for plane p), 8 ``SELFCHECK``, 18:16
       ``SELFCHECK_THRESHOLD``
     - 0x3F, 0, 1
     - planes and self-check mode
   * - 0x0164
     - ``JET_SEED``
     - 14:0
     - 32
     - jet seed threshold
   * - 0x0168
     - ``SUM_THRESHOLD``
     - 12:0
     - 0
     - sum tower threshold
   * - 0x016C
     - ``READOUT``
     - 8:0 ``LATENCY`` L, 17:16 ``WINDOW`` W
     - 100, 1
     - readout window
   * - 0x0170, 0x0174
     - ``LINK_MASK[0..1]``
     - link L in bit (L mod 32) of word floor(L / 32)
     - 0
     - masked links
   * - 0x0180 + 4i, i = 0 to 4
     - ``GEOM_MASK[i]``
     - group g in bit (g mod 32) of word floor(g / 32)
     - 0
     - geometry-mask groups
   * - 0x01A0
     - ``PILEUP_CTRL``
     - 0 ``ENABLE``, 15:8 ``MIN_COUNT``, 27:16 ``QUIET_THRESHOLD``
     - 0, 1, 16
     - pile-up subtraction
   * - 0x01A4
     - ``PILEUP_FALLBACK``
     - 15:0
     - 0
     - P of a crossing with fewer than ``MIN_COUNT`` quiet super-towers
   * - 0x0200 + 4η, η = 0 to 23
     - ``ROW_FACTOR[η]``
     - 9:0 EM factor, 25:16 HAD factor
     - 1023, 1023
     - per-row ET scale
   * - 0x0280 + 4c, c = 0 to 15
     - ``COL_FACTOR[c]``
     - 11:0 cos_c, 27:16 sin_c (signed)
     - 0, 0
     - per-column factors

Readout registers (0x8000 to 0x80FF) and monitoring registers (0x1000 to
0x7FFF) are listed in `Readout`_ and `Monitoring`_.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - software write to a shadow register and a commit
     - the write is refused (see `Configuration commit`_)
   * - counter increment and a clearing write
     - the counter is cleared and the increment is counted, so it reads 1
   * - ``IRQ_STATUS`` set by an event and cleared by a write
     - the bit stays set
   * - several fast-command bits in one slot
     - each acts as if alone
   * - ``CTRL.RESTART`` and a crossing-zero at the next phase 0
     - the restart wins and the crossing-zero is ignored and counted
   * - ``COMMIT_REQUEST`` written in the cycle of a resync sample
     - the request is not yet set, so the resync has no effect
   * - ``COMMIT_REQUEST`` written in the cycle of the crossing-zero that starts
       the slot
     - the request waits for a resync
   * - the copy of a commit made while waiting and the crossing-zero that
       starts the slot
     - the slot starts under the copied settings
   * - ``COMMIT_REQUEST`` written in the cycle of the copy of a commit, made
       while the slot runs, waits or is stopped
     - the write is taken by that commit and makes no new request
   * - ``COMMIT_REQUEST`` and ``RESTART`` set by one ``CTRL`` write
     - each acts as if written alone
   * - a reset and a commit requested or deferred, a restart being drained or
       an armed spy buffer
     - the reset wins: the request is dropped and every register, both banks
       included, takes its reset value
   * - a reset and an access held in its access phase
     - the access is taken as a new one after the reset (see `APB4 slave`_)

Counters are 32 bits and stop at 0xFFFFFFFF.

The chip changes the control registers below in one cycle of a window after
the cause. A read completing before the window returns the old value and one
completing after it the new value. A read completing inside the window may
return either. A clearing write completing before the window or in its first
cycle leaves the count of the cause, one completing after the window clears it
too, and one completing later inside the window may do either.

.. list-table::
   :header-rows: 1

   * - Register
     - Cause
     - Window
   * - ``BCID``, ``SLOT_INDEX``
     - phase 0 of slot k, at t(k)
     - t(k) to t(k) + 1
   * - ``STATUS`` bits 0 to 2, and bit 4 (clear) at a stop
     - the phase 0 that starts the slot, starts draining or stops the slot
     - that cycle to the next
   * - ``STATUS`` bit 3 (clear)
     - the copy of a commit in cycle c
     - c to c + 1
   * - ``STATUS`` bit 4 (set)
     - a resync sampled at t(k) that defers a commit
     - t(k) to t(k) + 2
   * - ``STATUS`` bit 4 (clear) and bit 5
     - a commit made at t(k) while the slot runs or drains
     - t(k) + 1 to t(k + 1) + 1
   * - ``CZ_IGNORED_COUNT``
     - an ignored crossing-zero sampled in cycle z
     - z to z + 2
   * - ``DEFER_COUNT``
     - a resync sampled at t(k) that defers a commit
     - t(k) to t(k) + 2
   * - ``COMMIT_COUNT``
     - the copy of a commit in cycle c
     - c to c + 2

``BCID`` and ``SLOT_INDEX`` change at phase 0 of every slot, the six slots
that drain after a restart included, and in those six slots ``BCID`` goes on
counting by one a slot because their crossing-zeros are ignored. No slot starts
from the stop to the crossing-zero that starts the slot again, so both
registers hold the values of the last drained slot until that crossing-zero.

``STATUS`` bit 3 and ``CTRL.COMMIT_REQUEST`` are set from the cycle after the
write that sets the request. ``REFUSED_COUNT`` has counted a refused write
by the time the next access completes.

An ``IRQ_STATUS`` bit is set in one cycle of a window after its cause.
``COMMIT_DONE`` is set in one cycle from the cycle in which the shadow is
copied to two cycles after it, and ``CZ_IGNORED`` in one cycle from the cycle
in which the ignored crossing-zero is sampled to two cycles after it. The
readout and monitoring causes take the windows given in `Readout`_ and
`Monitoring`_. A write completing in cycle c clears a bit from c + 1, so a
clear that completes in the first cycle of a cause's window leaves the bit
set. In cycle c, ``irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE`` as held in
one of the cycles c − 3 to c.

APB4 slave
~~~~~~~~~~

Every access outside the readout and monitoring ranges, to a register or to an
unmapped address, completes in its first access-phase cycle: ``pready`` is high
in the access phase (``psel`` and ``penable`` high) unless ``rst`` is high in
that cycle. Accesses to the readout and monitoring ranges take at least one wait
state and at most seven. An access held in its access phase through a reset is
taken as one whose setup phase is the first cycle after the reset. An access
outside those ranges then completes in the second cycle after the reset, with
``pready`` high there, an access to the readout or monitoring range completes
one to seven wait states later, and a write acts on the reset values.
``pslverr`` and ``prdata`` are valid in the cycle in which ``pready`` is high
and are 0 otherwise, except in the first cycle of each reset, where they are
undefined. A read returns the value the register holds in the cycle of
the completing access phase, except that in the readout and monitoring ranges a
read completing in the cycle of a change may return the old or the new value.
``pprot`` is ignored.

Readout
-------

Every crossing is written into the readout pipeline, addressed by its slot
index modulo ``PIPE_DEPTH``: the 256 raw core tower codes, the 36 link
statuses, the crossing number and the slot index. Towers of links whose status
is not good are stored as 0. Injected links are stored with their pattern.

An accept sampled at t(s) reads the window of slots s − L to s − L + W − 1,
where L and W come from ``READOUT`` of the bank of slot s and W = 0 is read as
1. The window is in error when any of its slots x does not satisfy
4 ≤ s − x ≤ U, or did not carry a crossing (a slot index before the first start
after reset, or a draining slot). Slots of crossings before a restart keep
their indices and stay readable. U is ``PIPE_DEPTH`` − 32 (480), or 4 where
``PIPE_DEPTH`` is below 64, as in the reduced build. An accept is sampled like
every fast command, at phase 0 while the slot runs or drains, so accepts in the
slots of a restart drain read their windows as usual.

Every accept sampled takes the next event number, counted from 0 after reset
(24 bits, wrapping), and produces one event unless it is dropped. Events are
sent in accept order, and the numbers of the events sent show the gap left by
a dropped one.

The derandomizer holds ``4 * DERAND_EVENTS`` crossings (64). Its occupancy is
the number of crossings of the events it holds, where an event with a window
error counts as one. An event is held in every cycle from the one after its
accept is sampled to the one in which its last beat is transferred. An accept
sampled at t(s) whose event does not fit beside the occupancy of cycle t(s) is
dropped: it is counted in ``RO_DROP_COUNT``, raises
``IRQ_STATUS.DERAND_OVERFLOW``, and the next event sent has its dropped flag
set. A dropped accept counts only as a drop, also when its window is in
error. Stored events are never overwritten.

``throttle`` follows the occupancy with the marks H and Lw of
``RO_WATERMARK``. It is high in the cycle after one in which the occupancy is
H or more, low in the cycle after one in which the occupancy is Lw or less and
below H, and otherwise holds its value. ``RO_THROTTLE_COUNT`` counts the slots
with ``throttle`` high at phase 0. It counts slot k in one cycle from
t(k) + 1 to t(k) + 5. Marks written by an access that completes in cycle c
apply to the occupancy from cycle c + 1 or c + 2. ``throttle`` asks the source
of the accepts to hold them back, and it does not change how an accept is
handled: an accept sampled while ``throttle`` is high is kept or dropped by the
occupancy rule above, like any other.

A crossing is held in the pipeline as four rows. The crossing of slot N is
written in the four cycles t(N) + 27 to t(N) + 30 (t(N) + 22 to t(N) + 25 in
the reduced build), and a slot that carries no crossing writes nothing. Kept
events without a window error are copied into the derandomizer in accept order,
one row per cycle, in the cycles that pipeline writes leave free. A pipeline
write always takes its cycle, and no row is read in it. Dropped events and
windows in error are not copied and take no cycles.

The rows to copy form one sequence: the events in accept order, the slots of
each window in increasing order and the rows of each slot in order. A row is
read in the first cycle that satisfies all of the following:

* no pipeline write takes the cycle,
* the cycle comes after the one in which the previous row of the sequence was
  read,
* the cycle is t(s) + 3 or later, where s is the accept slot of the row's
  event.

A reset clears the sequence. Window slot x is lost when the last of its four
rows is read after the writes of a later slot x' that carried a crossing and
has the same index modulo ``PIPE_DEPTH``, that is in a cycle after t(x') + 30
(t(x') + 25 in the reduced build). Because the four writes of a crossing are
consecutive and the rows are read in order, no earlier row of x can have been
overwritten unless the last one was. A lost record is sent with the lost flag
set, n = 0, and statuses and bitmap 0, so a record never carries the towers of
another crossing. While accepts are at least three slots apart, every copy ends
long before its rows can be overwritten, so no record is lost.

Whether an accept is dropped can depend on how fast the stream took the events
before it. The stream shows every drop, because the event numbers sent skip the
number of each dropped accept and the next event sent has its dropped flag set.
The kept events, and with them the copy sequence and every lost record, follow
from the accepts and the event numbers seen.

An event is a sequence of 64-bit beats with ``m_axis_tlast`` on its last beat.
Beats have no fixed timing. One beat is transferred in every cycle in which
``m_axis_tvalid`` and ``m_axis_tready`` are both high.

.. list-table:: Event header beat
   :header-rows: 1

   * - Bits
     - Field
   * - 63:56
     - 0xEB
   * - 55
     - window error (no records follow)
   * - 54
     - one or more earlier events dropped since the previous event sent
   * - 53:52
     - W as read (1 to 3)
   * - 47:32
     - accept slot index s
   * - 23:0
     - event number

Each slot of the window then gives one record, in increasing slot order:

.. list-table:: Record
   :header-rows: 1

   * - Beat
     - Content
   * - 0
     - 63:56 0xCB, 55:54 offset in the window, 53 lost, 51:40 crossing
       number, 39:24 slot index, 8:0 number n of nonzero towers
   * - 1
     - statuses of links 0 to 20, link L in bits 3L + 2 to 3L
   * - 2
     - statuses of links 21 to 35, link L in bits 3(L − 21) + 2 to 3(L − 21)
   * - 3 to 6
     - occupancy bitmap, bit b of beat 3 + q set when tower 64q + b is nonzero
   * - 7 onward
     - the n nonzero raw codes in increasing tower index, four per beat, the
       m-th of a beat in bits 16m + 15 to 16m, unused lanes 0

Fields not listed are 0. A lost record carries the slot index of its window
slot and crossing number 0. The reduced build keeps every beat in place: the
statuses of links that do not exist, and bitmap bits of towers that do not
exist, are 0, and the core tower index is t = CORE(η − HALO) + (φ − HALO).
``m_axis_tdata`` and ``m_axis_tlast`` are held
while ``m_axis_tvalid`` is high and ``m_axis_tready`` is low.

A reset discards every pending accept and held event. ``m_axis_tvalid`` is low
from the cycle after ``rst`` is first sampled high up to and including the
first cycle after it falls, so an event cut by a reset is never completed.

.. list-table:: Readout registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x8000
     - ``RO_WATERMARK``
     - RW
     - H 3 * ``DERAND_EVENTS`` (bits 7:0), Lw 2 * ``DERAND_EVENTS`` (bits 23:16)
     - throttle marks in crossings, 48 and 32 at reset in the full build
   * - 0x8004
     - ``RO_OCCUPANCY``
     - RO
     - 0
     - crossings held in the derandomizer
   * - 0x8008
     - ``RO_ACCEPT_COUNT``
     - RC
     - 0
     - accepts sampled
   * - 0x800C
     - ``RO_DROP_COUNT``
     - RC
     - 0
     - events dropped
   * - 0x8010
     - ``RO_WINDOW_ERROR_COUNT``
     - RC
     - 0
     - windows in error
   * - 0x8014
     - ``RO_THROTTLE_COUNT``
     - RC
     - 0
     - slots with ``throttle`` high at phase 0

The three event counters and the interrupt causes of an accept sampled at t(s)
change in one cycle from t(s) + 1 to t(s) + 4. A read of ``RO_OCCUPANCY``
returns the occupancy of one of the two cycles before the completing access
phase.

Monitoring
----------

The monitoring unit watches the released crossings and the object links. It
never changes what the trigger path computes, except through pattern
injection, which software enables.

Every crossing N is released by the link receivers at t(N) + 20, with the
status of every link (see `Link alignment and status`_) and its raw tower
codes. A link counter, ``LINK_STATUS`` and ``IRQ_STATUS.LINK_ERROR`` follow
crossing N in one cycle from t(N) + 21 to t(N) + 26. ``HOT_MAP``,
``OCCUPANCY`` and ``IRQ_STATUS.HOT_TOWER`` follow it in one cycle from
t(N) + 21 to t(N) + 30, because its last core column is released at
t(N) + 26. The rate counters and the self-check follow it in one cycle from
t(N) + 41 to t(N) + 50. A read completing in the cycle of a change may return
the old or the new value.

Link counters and status
~~~~~~~~~~~~~~~~~~~~~~~~

Each released crossing adds 1 to ``LINK_CRC_COUNT``, ``LINK_BCID_COUNT`` or
``LINK_DOWN_COUNT`` of every link whose status is CRC error, crossing mismatch
or down. Good and masked crossings are not counted, and neither is an injected
link, which is released as good. ``IRQ_STATUS.LINK_ERROR`` is set when a
crossing is released with at least one link in CRC error or crossing mismatch.

``LINK_STATUS`` holds the released status of the last crossing in bits 2:0 and
the skew at which the link received that crossing in bits 11:8. The skew reads
0xF when the link's own status, before injection, was down or masked.

Rate counters
~~~~~~~~~~~~~

``EG_RATE[p]`` adds the number of regions whose E-flag is set in plane p, and
``JET_RATE`` the number of jet positions that hold a jet, for every crossing.
A disabled plane adds 0. In self-check mode each plane counts its own flags.
Planes that the build does not have read 0.

Hot towers
~~~~~~~~~~

A core tower is active in a crossing when its raw code as released is nonzero.
Every core tower has a 16-bit activity count. A window of
``HOT_CTRL.WINDOW`` released crossings starts after reset, after every write
to ``HOT_CTRL`` and after every map update. When the window's crossing count
reaches ``WINDOW``, ``HOT_MAP`` is replaced: a tower is hot when its count,
this crossing included, is at least ``HOT_CTRL.THRESHOLD`` and the threshold
is not 0. The counts then clear. ``IRQ_STATUS.HOT_TOWER`` is set by an update
that makes a tower hot that was not hot before. A window of 0 crossings never
ends, and the map keeps its value. A crossing released before the cycle in
which a ``HOT_CTRL`` write completes adds nothing to the new window, and one
released in that cycle or later is counted in it.

``OCCUPANCY`` is the number of active core towers of the last released
crossing that are not hot in the current map. The crossing that ends a
window is counted against the map before its update. ``OCCUPANCY`` is a gauge
and is not cleared by writes.

Self-check
~~~~~~~~~~

For a crossing whose configuration has self-check mode set, the region flag
word of every plane p from 2 to ``PLANES`` is compared with that of plane 1.
A plane that differs in at least one region sets its bit p − 1 of
``SELFCHECK_STATUS``, the crossing adds 1 to ``SELFCHECK_COUNT`` and sets
``IRQ_STATUS.SELFCHECK``. Crossings in normal running are not compared.
Every plane then decodes the same towers with the same threshold, so a
mismatch shows a fault in a plane and cannot be provoked by settings or by
injection.

Spy buffer
~~~~~~~~~~

The spy buffer records 16 consecutive slots of four 32-bit links: the four
object links (``SPY_CTRL.SOURCE`` 0) or the input links B to B + 3 with B the
select base in ``SPY_CTRL`` bits 15:8 (source 1). Word i (0 to 8) of slot q
(0 to 15) of link n is the port value of that link in cycle t(k + q) + i,
where k is the first recorded slot, whatever ``link_valid`` or ``obj_valid``
show. A base above ``LINKS`` − 4 is taken modulo ``LINKS`` link by link.

Writing ``SPY_CTRL`` with bit 0 set arms the buffer, clears ``SPY_STATUS.DONE``
and sets ``SPY_STATUS.ARMED``. The first recorded slot k depends on the
trigger:

.. list-table::
   :header-rows: 1

   * - Trigger
     - First recorded slot k
   * - 0 immediate
     - the first slot whose phase 0 comes after the arming write completes
   * - 1 test pulse
     - the slot after the first slot, after arming, whose fast-command sample
       has the test pulse
   * - 2 first link error
     - the first slot to start after a crossing is released with a link in CRC
       error or crossing mismatch, after arming

When slot k + 15 has been recorded, ``ARMED`` clears, ``DONE`` is set and
``IRQ_STATUS.SPY_DONE`` is set. A word of port cycle c is recorded in one cycle
from c to c + 9, and these three change in one cycle from d to d + 9, where d is
the port cycle of the last word of slot k + 15. Writing ``SPY_CTRL`` with bit 0
clear disarms the buffer and ends a capture in progress without ``DONE``. A
write with bit 0 set during a capture starts over with the new settings, and a
write whose byte 0 is not written neither arms nor disarms the buffer. A write
of byte 1 alone changes B for a capture in progress from the word of the cycle
in which it completes. While the slot is stopped or waiting no slot is recorded,
and a capture that meets a stop goes on with the slots after the next start, so
slot k + q is the q-th slot to start after slot k. ``SPY_DATA`` reads the
recorded words at any time, and words not yet recorded read what the buffer held
before.

Pattern injection
~~~~~~~~~~~~~~~~~

Crossing N is injected when ``INJECT_CTRL.ENABLE`` is set and either
``INJECT_CTRL.MODE`` is 1 or the fast-command sample at t(N) has the test
pulse. ``INJECT_CTRL`` and ``INJECT_SELECT`` are taken for crossing N as they
are after every write that completes in cycle t(N) or earlier. In an injected
crossing, every selected link is released as good with payload word w + 1
equal to ``PATTERN[w][L]``, whatever its own status, mask or alignment, so the
pattern passes through the whole trigger and the readout. The links
themselves are received as usual, and their alignment and skew are not
changed.

A write to ``PATTERN`` is refused with ``pslverr`` and has no effect while
``INJECT_CTRL.ENABLE`` is set, and up to and including cycle t(N) + 28 for
the last injected crossing N. Reads of ``PATTERN`` are always allowed.

.. list-table:: Monitoring registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x1000 + 16L
     - ``LINK_CRC_COUNT[L]``
     - RC
     - 0
     - crossings with status CRC error
   * - 0x1004 + 16L
     - ``LINK_BCID_COUNT[L]``
     - RC
     - 0
     - crossings with status crossing mismatch
   * - 0x1008 + 16L
     - ``LINK_DOWN_COUNT[L]``
     - RC
     - 0
     - crossings with status down
   * - 0x100C + 16L
     - ``LINK_STATUS[L]``
     - RO
     - 0x0F03
     - status of the last crossing (bits 2:0) and skew (bits 11:8)
   * - 0x1400 + 4(p − 1)
     - ``EG_RATE[p]``
     - RC
     - 0
     - regions with an E-flag in plane p, summed over crossings
   * - 0x1420
     - ``JET_RATE``
     - RC
     - 0
     - jets found
   * - 0x1500
     - ``HOT_CTRL``
     - RW
     - 0x0800_1000
     - 15:0 ``WINDOW`` in crossings, 31:16 ``THRESHOLD``
   * - 0x1504 + 4q, q = 0 to 7
     - ``HOT_MAP[q]``
     - RO
     - 0
     - hot flags of towers 32q to 32q + 31
   * - 0x1530
     - ``OCCUPANCY``
     - RO
     - 0
     - active core towers that are not hot, last crossing
   * - 0x1600
     - ``SELFCHECK_STATUS``
     - W1C
     - 0
     - bit p − 1 set when plane p differed from plane 1 in self-check mode
   * - 0x1604
     - ``SELFCHECK_COUNT``
     - RC
     - 0
     - crossings with a self-check mismatch
   * - 0x1700
     - ``SPY_CTRL``
     - RW
     - 0
     - 0 arm, 2:1 trigger (0 immediate, 1 test pulse, 2 first link error,
       3 never), 3 source (0 object links, 1 input links), 15:8 input link
       select base B
   * - 0x1704
     - ``SPY_STATUS``
     - RO
     - 0
     - 0 ``ARMED``, 1 ``DONE``
   * - 0x1800
     - ``INJECT_CTRL``
     - RW
     - 0
     - 0 ``ENABLE``, 1 ``MODE`` (0 on test-pulse crossings, 1 every crossing)
   * - 0x1804, 0x1808
     - ``INJECT_SELECT[0..1]``
     - RW
     - 0
     - link L in bit (L mod 32) of word floor(L / 32)
   * - 0x2000 + 4(36q + 4i + n)
     - ``SPY_DATA``
     - RO
     - undefined
     - spy buffer, slot q (0 to 15), frame word i (0 to 8), captured link n
       (0 to 3)
   * - 0x4000 + 4(36w + L)
     - ``PATTERN[w][L]``
     - RW
     - 0
     - injected payload word w + 1 of link L (w 0 to 7)

In the reduced build the link registers, ``INJECT_SELECT`` bits and
``PATTERN`` words exist for links 0 to ``LINKS`` − 1 (8) only, and the
addresses of the others are unmapped. ``INJECT_SELECT[1]`` stays mapped and
reads 0 there, and so do the ``HOT_MAP`` words past the core towers.

``SPY_DATA`` and ``PATTERN`` are read with at least two wait states (one when
the read was held through a reset). ``SPY_CTRL`` bit 0 reads 1 while armed, so
the register reads back as written until the capture ends.

.. list-table:: Monitoring requests that meet
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - a ``HOT_CTRL`` write and the end of a window
     - the write wins: the counts clear, the map is not updated and a new
       window starts
   * - a ``SELFCHECK_STATUS`` clearing write and a mismatch
     - the bit stays set
   * - an arming ``SPY_CTRL`` write and a trigger
     - the trigger counts for the new arming only if it comes after the write
       completes, so a test pulse sampled in the cycle in which the write
       completes does not count
   * - an ``INJECT_CTRL`` write completing at t(N)
     - the new value applies to crossing N
   * - a ``PATTERN`` write completing in the cycle that ``ENABLE`` is cleared
     - refused, because the write that clears ``ENABLE`` completes earlier
   * - a ``SPY_CTRL`` write that arms or disarms the buffer, completing in the
       cycle in which the last word of a capture is recorded
     - the write wins: ``DONE`` and ``IRQ_STATUS.SPY_DONE`` are not set by
       that capture

Errors and their outcomes
-------------------------

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - CRC error on an aligned link
     - link bad for that crossing, ``LINK_CRC_COUNT`` + 1, ``IRQ_STATUS.LINK_ERROR``
   * - crossing-number mismatch
     - link bad for that crossing, ``LINK_BCID_COUNT`` + 1, ``IRQ_STATUS.LINK_ERROR``
   * - frame broken, misplaced, or late beyond skew 8
     - link down and bad every crossing until it aligns at a crossing-zero,
       ``LINK_DOWN_COUNT`` + 1 per crossing
   * - masked link
     - towers zero, no counters, down once unmasked until a crossing-zero
   * - saturated layer code 0xFF
     - layer ET 4095 with the saturation flag, carried into every sum and object
       that includes the tower
   * - output field overflow
     - field limited, overflow bit set
   * - crossing-zero off phase 0 or while draining
     - ignored, ``CZ_IGNORED_COUNT`` + 1
   * - resync sooner than six slots after the previous commit
     - commit deferred, ``DEFER_COUNT`` + 1
   * - shadow write while a commit is pending
     - refused with ``pslverr``, ``REFUSED_COUNT`` + 1
   * - accept window in error
     - event with the window-error flag and no records, ``RO_WINDOW_ERROR_COUNT`` + 1
   * - accept with the derandomizer full
     - event dropped and counted, flagged in the next event sent
   * - pattern write while injection is enabled
     - refused with ``pslverr``
   * - access to an unmapped address
     - ``pslverr``, write ignored, read data 0
   * - self-check mismatch
     - sticky ``SELFCHECK_STATUS`` bit, counter, ``IRQ_STATUS.SELFCHECK``

Power
-----

Power at 5% non-quiet towers must be at most 40% of the power at full
occupancy (``make power``). The chip reaches this by holding still every
register and RAM that has nothing new to store. None of the rules below can be
seen at the ports, and each is kept by the unit named.

.. list-table::
   :header-rows: 1

   * - Part
     - Rule
   * - link receivers (``il_lnk_rx``)
     - A header word loads the header registers and a payload word the input
       word, and a masked link that stays down loads neither. Each half of the
       input word loads only when it or the stored half is nonzero. The running
       CRC holds only the part that the payload contributes, which is zero over
       zero words, and loads only when it or the accepted word is nonzero. A
       payload word is stored only when one of its two towers is nonzero, each
       tower is read behind its own nonzero flag, and the flags of a buffer
       load together only when one of them changes. The nonzero flags of the
       column stream load in groups of eight rows of a column, only when a new
       or held flag of the group is set.
   * - tower calibration (``il_twr_cal``)
     - A tower is live when its code is nonzero, its link is good and it lies
       inside the grid. The energy and class registers of a stage load only
       with a live tower and are never read behind a clear live flag. The live
       flags load in groups of eight rows of a column, only when a flag of the
       group is or was set, and the tag and link flags of a stage load only
       when they change. The class of a tower that is not live depends on the
       settings, its link flags and its position alone, so it is found in the
       last stage from flags that travel with the beat.
       An output register loads with a live tower, to clear a nonzero value,
       or when the class of its idle tower changes, and every output loads
       once after reset.
   * - masked and bad links (``il_twr_cal``)
     - Their towers are forced quiet and zero, so no later stage sees activity
       from them.
   * - e/γ window (``il_eg_find``)
     - The class codes of a column load only when the column's quiet flag is
       clear. A plane evaluates and loads its template results only for
       slots whose columns are not all quiet, and only while the plane is
       enabled or self-check mode is on, so a disabled plane holds still.
   * - jet windows (``il_jet_find``)
     - Every super-tower and window position carries a live flag that loads
       with its column from the zero-energy flags. Its sum and saturation
       registers load only when the flag is set, and a clear flag reads as
       zero. A kept super-tower also loads when its held flag is set, which
       clears the sum left by the previous crossing.
   * - pile-up estimate (``il_jet_find``, ``il_obj_sort``)
     - The estimator loads only for beats of crossings with subtraction
       enabled, and the quiet sum of a super-tower only when it or the sum
       held is nonzero. The table read and the product load once per enabled
       crossing. The estimates held for the subtraction load only with a
       nonzero estimate, which a crossing with subtraction disabled never
       sends.
   * - energy sums (``il_esum``)
     - The cos and sin factors multiply the 16 core column sums of a
       crossing, never single towers. A tower below ``SUM_THRESHOLD`` or in
       a zero-energy column adds nothing. A lane's column sum and its two
       factors load together, only for a live column, so both operands of a
       multiplier hold still through quiet columns. The crossing sums load
       only with a live column.
   * - object selection (``il_obj_sort``)
     - Every entry of the sort stages, of the running lists and of the object
       register loads only when the entry arriving or the entry held is
       valid. An empty entry is zero. The lists load only for a group with a
       candidate or for the first two columns, which start them.
   * - output framing (``il_out_fmt``)
     - An object of a collection entry loads only when the object arriving or
       the object held is valid. A payload word, its copy for sending and the
       word on each object link load only when the new or the held word is
       nonzero.
   * - readout pipeline (``il_ro_buf``)
     - A tower of the staging register loads only when its new or its held
       code is nonzero. A row write stores the side word of the row and only
       those code words of 16 towers that hold a nonzero tower. A word that
       was not written is flagged in the side word and reads as zero, so a
       record never carries towers of an older crossing.
   * - other readout and monitoring registers
     - Pipeline registers load only with a valid beat, lists only when
       written, counters only on their event or clearing write, and
       configuration banks and the shadow only on a write or a commit.
   * - monitoring counters and pattern (``il_mon``)
     - Three banks take their clock through a clock gate in front of the gates
       that synthesis inserts for their registers. The injection pattern is
       clocked only in a reset or ``PATTERN`` write cycle, the link counters
       only in the cycle after a release or in a reset or register write
       cycle, and the activity counters of a core column only when the column
       has a nonzero tower to count or the counts clear. The high bytes of a
       column's activity counters load only on a carry out of one of its low
       bytes. The column counts of ``OCCUPANCY`` load only to store or clear a
       nonzero count, and their running sum only with a nonzero beat.
   * - RAMs
     - Every RAM wrapper gates its array clock, so a macro is clocked only in
       a cycle with a read or a write.
   * - other registers
     - ``make synth`` inserts a clock gate for every group of at least eight
       flip-flops that share one load enable.
