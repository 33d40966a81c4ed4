Design review
=============

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on one piece of state, full queues, errors and
resets in mid-operation, and the cycle and power budgets. Each finding below
failed on the plan as first written and was fixed in the plan before the RTL
was written. The last column names the tests that drive the failing case and
check its result, by their ids (Build and verification flow, Tests), the proof
tasks as file and task (Verification, Proof results), or the make target whose
run shows the figure, and says so where nothing drives it.

Findings on the plan
--------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A resync in slot k changes a class threshold. The commit marker of
       crossing k + 1 reaches the calibration about 28 cycles later, while the
       last columns of crossing k are still in its stages, so one crossing is
       classified with two thresholds. The same overlap exists in e/γ, sums and
       on both sides of the link receivers.
     - high
     - Two banks of committed settings, an epoch bit in every crossing tag that
       selects the bank in each stage, lnk_rx selecting per side, and a second
       commit held off until the old epoch has drained.
     - ``top/reconfig`` (48 commits under traffic that change the class
       codes, plane enables and self-check, bands and ratio cuts, geometry and
       link masks, quiet bound, jet seed, sum threshold and row and column
       factors, resyncs one to eight slots apart, deferred commits, shadow
       writes refused in the commit cycle and while a request is pending),
       ``top/readout_resync`` (``READOUT`` committed with accepts pending),
       ``unit/ctl`` (commits, deferral, bank contents against its model), and
       bank switches with crossings of both epochs in flight in
       ``unit/twr_cal``, ``unit/eg_find``, ``unit/jet_find`` and
       ``unit/esum``, ``unit/lnk_rx`` (link masks changed at commits with
       links at skews 0 and 8), and the ``ctl_commit`` tasks (a bank written
       only when no crossing of its epoch is alive, the epoch fixed through
       a slot).
   * - R2
     - Link buffers chosen by bit 0 of the header crossing number. A header with
       bit 0 flipped lands in the buffer of crossing N − 1 one cycle before it
       is released, so N − 1 is released as good with the towers of N. A frame
       one word early is filed two crossings off with nothing flagged.
     - high
     - The buffer is chosen from the local crossing and the link's locked skew.
       The header number is only compared. A start of frame at any other phase
       breaks the frame.
     - ``unit/lnk_rx`` (errors in bit 0 of the header crossing number, a
       frame one word early and one nine words late, orbits of 13 and 14
       crossings), ``top/link_faults`` (crossing-number errors in random bits,
       headers one word early and nine words late on down and aligned
       links), and the ``lnk_rx_align`` tasks ``link0``, ``link4``,
       ``link8``, ``any`` and ``wide4`` (a link released good carries the
       towers of the frame that the specification assigns to the crossing,
       with the CRC left out).
   * - R3
     - Two buffers per link. At skew 0 the header of crossing N + 2 reopens the
       buffer one cycle before the first word of N is released, so N is
       reported incomplete or released with the towers of N + 2.
     - high
     - Three buffers per link. The verdict, header check and completeness are
       latched into a release register at the verdict.
     - ``unit/lnk_rx`` (skews 0 and 8 side by side, then every skew),
       ``top/physics`` (links at fixed skews 0 to 8), and the
       ``lnk_rx_align`` tasks ``link0``, ``link4`` and ``link8``, whose full
       depth of 45 cycles (``make formal``) reaches the frames of the fourth
       crossing in the buffer of the first.
   * - R4
     - Local maximum taken on 3 by 3 window sums. A deposit in one super-tower
       gives nine equal windows, the top-left one wins and its centre is below
       the seed, so the jet is lost. Saturated towers clamped every window to
       the maximum.
     - high
     - Seed and asymmetric local maximum on super-tower sums, jet ET is the
       window sum, sums never clamped, saturation carried as a flag.
     - ``unit/jet_find`` (a jet in one super-tower and spread over two,
       plateaus across, down and on both diagonals, saturated towers, jets at
       the core edge), ``top/corners`` (jets on plateaus of equal
       super-tower sums).
   * - R5
     - The class coder could not make a code an extra quiet level. With code 4
       as a quiet level at 30, an electron of EM 35 got class 4 and was lost to
       plane 3, and a low-energy hadronic neighbour of a plane-5 electron became
       class 7 and spoiled its isolation.
     - high
     - A mode bit per code. Electron codes come from electron-mode thresholds
       with the ratio cut, then code 0 below the quiet bound, then the lowest
       quiet-mode code whose bound exceeds EM + HAD, otherwise 7.
     - ``unit/twr_cal`` (code 4 a quiet level at 30 between electron
       codes, with an electron of EM 35 classed 3 and a hadronic neighbour of
       a plane-5 electron classed 4),
       ``unit/eg_find`` (a quiet level below the top planes with its own plane
       off), ``top/physics`` (a menu with a quiet-mode code 3 and its plane
       off).
   * - R6
     - Tower ET clamped to 10 bits. With a factor near 1 every code from 0xC0
       up read as saturated and forced the sums and jets to their maximum.
     - high
     - 12-bit tower ET that cannot overflow, saturation only from code 0xFF,
       wider sums.
     - ``unit/twr_cal`` (every code of both layers against every factor,
       0xC0 to 0xFE and 0xFF among them), ``unit/esum`` (every tower
       saturated), ``top/corners`` (saturated towers, every tower at 0xFE
       with no saturation and every tower saturated).
   * - R7
     - Readout rows and windows addressed by crossing number. After an orbit
       wrap by crossing-zero, or after reset, a window maps to a row written by
       another crossing.
     - high
     - The free-running slot index addresses the pipeline and is queued with
       each accept. The crossing number is stored as a label. A window before
       the slot started or already overwritten is flagged.
     - ``top/readout_orbit`` (orbits of 25 and 7 crossings with accepts
       within L after each reload, accepts with the first crossing-zero and
       with the one after a restart, windows before the start and into drain
       slots), ``top/readout_reset_stale`` and
       ``top/readout_reset_stale_random`` (rows last written before a reset
       read by windows after it), ``unit/ro_buf`` and
       ``unit/ro_buf_reduced`` (window limits, windows before the start and
       across a restart drain, an accept in the first cycle after a one-cycle
       reset), and the ``ro_order`` tasks ``records`` and ``contents`` (each
       record from its own window slot, lost only after its row was
       rewritten).
   * - R8
     - Pattern injection needed 36 words per cycle from a one-port 32-bit RAM,
       and its enable and pattern could change in mid-crossing, giving a
       crossing that is neither real nor pattern.
     - medium
     - Pattern held as eight 1,152-bit rows of register-clocked flops, settings
       latched once per crossing, pattern writes refused while injection is
       enabled.
     - ``top/monitor_inject`` (all 36 links on every crossing through the
       object links, test-pulse crossings only, injection enabled and the
       selection changed in mid-crossing, refused pattern writes),
       ``unit/mon`` (the enable written to complete at t(N) − 1, t(N) and
       t(N) + 1, the selection changed in mid-crossing, refusal up to
       t(N) + 28), ``unit/lnk_rx`` (the receivers' injection path),
       ``top/readout_inject`` (the readout records of injected
       crossings), ``top/monitor_meet_inject`` and
       ``top/monitor_meet_select`` (``ENABLE`` and ``INJECT_SELECT``
       written 9 to 0 cycles before t(N)), ``top/meet_pattern_hold``
       (pattern writes completing at t(N) + 28 and t(N) + 29), and the
       ``mon`` task ``unit`` (pattern write refusal).
   * - R9
     - With column-level gating only and free-running macro clocks, the fixed
       clock power makes the ratio of 5% to full-occupancy power about 60 to 70%
       against a target of 40%.
     - high
     - Every macro clock gated on access, wide registers held by nonzero flags
       that travel with the data, configuration, sort and counter registers
       held by their load or valid.
     - ``make power`` on the whole design (OpenSTA power at the slow corner
       from 200-crossing gate-level simulations of the synthesized netlist at
       5% non-quiet towers, ``power_low``, and at full occupancy,
       ``power_full``) gives a ratio of 39.0% (17.805 mW over 45.646 mW),
       within the target, on the netlist of commit 7c7050a. The SRAM macros
       take 6.9 and 7.6 mW, 5.4 mW of it leakage in both tests. The rules that hold each part still are in the Power section
       of the specification.
   * - R10
     - The selection built as a full-rate network of about 800 compare-exchange
       elements takes a new set every cycle though one arrives per slot, and it
       and the calibration each exceed what one layout run can hold here.
     - medium
     - Selection folded to the arrival rate of candidate groups. Units above
       about 40,000 cells laid out unit by unit at a named reduced size.
     - ``unit/obj_sort`` (random keys at the full arrival rate, aligned and
       skewed, on 8 rows and 1 row). The cell count of each unit comes from
       ``make synth`` (README, Measured results), and ``make pnr
       BLOCK=il_<unit>`` lays out each unit at its size (README, Layout),
       where every unit passes at both corners.
   * - R11
     - An eight-event derandomizer loses events at full occupancy in the
       acceptance scenario when the accept source ignores the throttle.
     - medium
     - Derandomizer of at least 64 crossings (16 events of three), watermarks
       set from that.
     - ``top/readout`` and ``top/readout_full_occupancy`` (accepts one per
       40 crossings on average and at least three apart, W 1 to 3, the second
       at full occupancy with accepts that ignore ``throttle``), 10,000
       crossings each in ``make ci`` and 100,000 in ``make readout-full``.
       Neither run reports its highest occupancy. ``unit/ro_buf`` (the
       derandomizer filled to 64 crossings, then two drops) and
       ``top/readout_resync`` (filled to 63 crossings) check the
       capacity.
   * - R12
     - The 36 link statuses did not fit in four 1024-bit rows per crossing, and
       a fifth row breaks the copy-rate budget.
     - medium
     - Rows of 1024 + 34 bits, with a 256 by 34 macro beside each bank holding
       statuses, crossing number and slot index.
     - ``top/readout_links`` (CRC errors, crossing-number mismatches, both
       at once, a link down and back and masked links in the crossings read
       out), ``unit/ro_buf`` (link statuses in every record).

Second review
-------------

A second reading of the plan against the requirements gave the cases below.
Each was checked against the specification and the design as built.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Outcome
     - Covered by
   * - S1
     - Link buffers indexed by the crossing number modulo 3 collide at the
       counter wrap, because 4095 and 0 are both 0 modulo 3. At skew 0 every
       word of crossing 4095 is overwritten by crossing 0 before it is
       released, and both frames are good. A crossing-zero reload with an orbit
       length of 1 modulo 3 does the same.
     - high
     - Fixed in the design: the buffer is selected by a 0-1-2 counter that
       advances every slot and is never reloaded, and its value travels with
       the crossing to the release side.
     - ``unit/lnk_rx`` (the crossing-counter wrap with every link at skew
       0, orbits of 13 and 14 crossings), ``top/wrap`` (4,167 crossings
       through 4095 to 0, orbits of 7, 10, 13, 4, 31 and 1 crossings, links
       at random skews).
   * - S2
     - A resync during a software update commits a half-written menu, because
       the resync is not synchronized to the register writes. A deferred commit
       has the same fault when software starts the next update before the
       delayed copy.
     - high
     - Fixed in the specification and the design: software sets
       ``CTRL.COMMIT_REQUEST`` after its last write, a resync commits only with
       the request set, and shadow writes are refused with ``pslverr`` from the
       request until the copy, deferral included.
     - ``unit/ctl`` (refused writes while pending, a request written in the
       cycle of the resync sample, deferral), ``top/regs`` (the same at the
       ports, and a write refused in the copy cycle of a deferred commit),
       ``top/reconfig``, and the ``ctl_commit`` tasks (a commit only after a
       request, the shadow held from the request to the copy).
   * - S3
     - Quiet flags derived from the class switch off jet registers that still
       hold energy: a geometry-masked group or towers below the code-0 quiet
       bound are class 0 but carry ET.
     - high
     - Fixed in the design: the calibration sends separate flags, e/γ quiet
       (class 0) for the planes and zero energy for jets and sums.
     - ``unit/twr_cal`` (the e/γ quiet and zero-energy flags compared
       apart, geometry-masked towers with EM energy), ``unit/jet_find`` (nine
       super-towers of e/γ-quiet towers with energy add 1,080 to a
       window).
   * - S4
     - Stopping and restarting the slot in mid-run moves slot boundaries under
       crossings still in the pipeline, so a frame leaves with wrong objects and
       a valid CRC, or two frames overlap.
     - high
     - Fixed in the specification and the design: a restart takes effect at a
       slot boundary, the old phase keeps running for six slots with no new
       crossing until every crossing has left, then the slot waits for a
       crossing-zero.
     - ``unit/ctl`` (restart, drain, waiting, a crossing-zero in the stop
       cycle), ``top/restart``, ``top/restart_edges`` (a restart at phase 0
       and a crossing-zero in the stop cycle), and the ``latency`` task
       ``bmc`` (a header only at t(N) + 54, through a restart, its drain, the
       stop and the next start).
   * - S5
     - Self-check reports false faults when a plane is disabled, since a
       disabled plane produces no flags while the others do.
     - medium
     - Fixed in the specification and the design: self-check mode runs every
       plane at the self-check threshold whatever the plane enables say, under
       the crossing's own epoch.
     - ``unit/eg_find`` (self-check at every threshold with no plane, some
       planes and every plane enabled), ``top/monitor_selfcheck`` (self-check
       committed with planes 2, 4 and 5 disabled, ``SELFCHECK_STATUS`` and
       ``SELFCHECK_COUNT`` as the model gives them).

Review of the low-power pipeline
--------------------------------

The readout pipeline was changed later so that a row write skips the code words
of 16 towers that hold no nonzero tower, with one zero flag per word in the side
word, and the eight side arrays of 256 by 34 bits became one array of 2,048 by
38 bits in one ``fakeram7_2048x39`` macro. The plan of that change was reviewed
by working the same kinds of case through it. Stale words rewritten one
pipeline depth later, a read right after a write of the same row, a one-cycle
reset in mid-crossing, slots without a crossing, the window rules and the side
word widths of every build held.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - The power budget does not close. OpenSTA charges the 1.345 pJ of a
       macro clock pin on both edges, so an access costs 2.69 pJ. At the
       measured 22.443 mW and 47.005 mW, the seven macros removed save
       0.90 mW in both tests and the skipped writes at most 1.72 mW at 5%
       (about 0.8 mW with the word occupancy of ``power_low``), which leaves
       the ratio near 44%.
     - high
     - None in the pipeline. The ratio needs further savings in the logic at
       5% occupancy, which the load enables of il_lnk_rx, il_twr_cal,
       il_obj_sort, il_out_fmt, il_esum, il_jet_find and il_mon were changed
       for at the same time.
     - ``make power`` on the netlist of commit 7c7050a: 39.0%, with
       6.85 mW in the macros at 5% against 8.54 mW before the change.
   * - L2
     - The macro rules sent every array wider than 34 bits to
       ``fakeram7_256x256``, so the 38-bit side array would have become eight
       wide macros, and the platform's simulation model of
       ``fakeram7_2048x39`` ORs a write into the old word.
     - medium
     - A rule for arrays of up to 39 bits and more than 256 words, the macro's
       Liberty and LEF files in the flow, and a model in ``syn/sim_models.v``
       that replaces the word on a write.
     - ``make synth`` (one ``fakeram7_2048x39`` for the 2,048 by 38 array),
       and the ``smoke`` replays of ``make gate`` and the two tests of
       ``make power``, which run the netlist with ``syn/sim_models.v``
       against the RTL.
   * - L3
     - The ``fakeram7_2048x39`` Liberty file has the timing of the small side
       macro, so a read through the zero flags into a select of 1,024 bits is
       timed against placeholder figures only, and no layout places the macro.
     - medium
     - None in the RTL. The path is listed with the other placeholder macro
       timing in the known issues.
     - ``make synth BLOCK=il_ro_buf`` (no pipeline read path among the ten
       worst) and ``make pnr BLOCK=il_ro_buf``, which places the macro at the
       layout size and meets setup and hold at both corners. Both use the
       placeholder figures, and no run times the path against real macro
       timing.
   * - L4
     - A word of 256 bits does not divide the rows of the reduced build (16
       bits) or the layout size (64 bits).
     - low
     - A word is 16 towers or the whole row when the row is shorter.
     - ``make lint`` and ``make elab`` of both builds, ``unit/ro_buf`` and
       ``unit/ro_buf_reduced``, and ``unit/ro_buf_layout`` at the layout
       size of ``make pnr BLOCK=il_ro_buf``, where each row is one word of
       four towers.

Meets in the specification
--------------------------

Every place where two requests meet on one register, bank or port was checked
against the specification for a stated outcome or a free order. Where the
specification was silent or contradicted itself, the outcome below was
chosen, written into the specification and tested at the top level.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Outcome
     - Covered by
   * - A1
     - An APB access set up before a reset and held in its access phase
       through it. The APB4 slave section had it complete in the first cycle
       after the reset, while the Reset section holds ``prdata`` at 0 in that
       cycle and takes it as a setup phase, so a held read could not meet
       both.
     - low
     - The Reset section rules: a held access is taken as one set up in the
       first cycle after the reset, so a control or shadow register access
       completes in the second, and a write acts on the reset values.
     - ``top/meet_reset_access``, ``top_reduced/meet_reset_access``
   * - A2
     - A ``COMMIT_REQUEST`` write completing in the copy cycle of a commit.
       The specification gave no outcome, so software could not tell whether
       a second commit would follow.
     - medium
     - The write is taken by the commit being made, the same boundary as the
       refusal of shadow writes, so no shadow value written after the copy
       can be pending. A write completing a cycle later makes a new request.
     - ``top/meet_commit_copy`` and ``top_reduced/meet_commit_copy`` for
       resync commits, ``top/meet_commit_stop`` and
       ``top_reduced/meet_commit_stop`` for the commit made at the stop of a
       restart (writes completing at the stop, in the copy cycle and one
       cycle later), and ``unit/ctl`` (a second request completing in the
       copy cycle). A commit requested while the slot waits is copied in the
       cycle after its write completes, where no other APB access can
       complete, so the case does not arise there.

Review of pile-up subtraction
-----------------------------

Pile-up subtraction was reviewed as a change of the architecture, by working
the same kinds of case through its plan. The argument that subtracting after
the sort equals subtracting before it, the widths of Σq, R, the product and P,
and the latency of the estimator and the subtraction stage were recomputed and
held. The cases below failed on the plan as first written.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - Heavy pile-up leaves few super-towers under the quiet threshold. With a
       minimum of 36 and 35 quiet super-towers, P fell from 225 to 0, so the
       busiest crossings got no correction and every low jet passed.
     - medium
     - ``PILEUP_FALLBACK``, committed like the other settings, is used when
       Nq is below ``MIN_COUNT``, and the fallback flag of word 24 says so.
     - ``top/pileup_min_count`` and ``top_reduced/pileup_min_count`` (Nq one
       below, at and one above ``MIN_COUNT``, and a ramp through it),
       ``top/physics_pileup`` (23 crossings on the fallback), ``unit/jet_find``
       (every count from 0 to the super-tower count, ``MIN_COUNT`` 0), cover
       point ``pileup_fallback_used``
   * - P2
     - A masked or bad link reads as empty towers on the tower stream. With
       six halo links masked, 24 dead super-towers counted as quiet with
       S = 0 and P fell by a sixth in every crossing.
     - medium
     - The link flags of each crossing travel to il_jet_find with its tag,
       outside the data gating, and a super-tower with a tower of a bad or
       masked link is excluded.
     - ``top/pileup_bad_links`` and ``top_reduced/pileup_bad_links`` (a
       masked halo row pair, CRC errors on one and two links, a down link and
       crossing mismatches, with Nq also counted by the generator),
       ``top_reduced/pileup_small``, ``unit/jet_find`` (random bad and masked
       links)
   * - P3
     - A jet beside a dead link has fewer live super-towers in its window but
       gets the full P, so a jet of W 160 at the core edge beside a dead row
       was dropped with P 180.
     - medium
     - None per window, because a correction by the live count would reorder
       the jets after the sort, and sorting after the estimate does not fit
       54 cycles. Such a jet carries the excluded flag, the specification
       states the effect, and the README lists it as a known limit.
     - ``top/pileup_jet_flag`` (jets beside a masked link and a CRC-error
       link: flag set, ET W − P, dropped at W ≤ P, and jets one row past the
       window unflagged), ``unit/jet_find`` (the flag of every jet), cover
       point ``pileup_excluded_jet``
   * - P4
     - With subtraction disabled and a quiet threshold left programmed, word
       24 carried Nq, so frames and their CRC differed from those of the chip
       without the feature.
     - medium
     - P, Nq and the fallback flag are 0 in the frame while subtraction is
       disabled, and so is the excluded flag of every jet.
     - ``top/pileup_disabled`` and ``top_reduced/pileup_disabled`` (nonzero
       pile-up settings with ``ENABLE`` clear, every frame equal to the one
       the model gives with the pile-up registers at reset), every earlier
       test unchanged, and the ``il_out_fmt_chk`` assertion that word 24 bits
       31:4 and every jet bit 26 are 0 for a disabled crossing
   * - P5
     - P of crossing N is ready after the jets of N have left il_jet_find, so
       a P sent with the tag of the jet stream met the tag of crossing N + 1.
       A resync that enables subtraction would then correct crossing k with
       the new bank while its seeds came from the old one.
     - medium
     - The tag is captured with the last super-tower column and travels with
       Σq and Nq, the settings are read with its epoch, P leaves as its own
       field with its own valid and tag, and il_obj_sort applies it only to
       the list of the same crossing, under a bound assertion.
     - ``top/pileup_retune`` and ``top_reduced/pileup_retune`` (resyncs
       under traffic that enable, disable and retune the four settings, every
       crossing old or new), ``top_reduced/pileup_small`` (a commit at a
       resync), and the bound assertions ``pileup_tag_match`` of
       ``il_obj_sort_chk`` and ``pileup_on_time`` of ``il_jet_find_chk``
