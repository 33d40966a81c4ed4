Build and verification flow
===========================

The design is described by tool command files in ``rtl/``. Every target of the
top-level ``Makefile`` runs from the repository root, reads those files and
writes its output to its own folder under ``build/``, which is not tracked.
``make clean`` removes ``build/``.

Source lists
------------

The command files are read unchanged by Verilator (``-f``), slang (``-f``) and
Yosys ``read_slang`` (``-f``). Paths in them are relative to the repository
root, comments start with ``//``, and a listed file that does not exist stops
every target that reads the list.

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``rtl/il_l1calo.f``
     - design sources in compile order: package, interfaces, library
       wrappers, units, top
   * - ``rtl/il_l1calo_chk.f``
     - bound checker modules and their ``bind`` statements
   * - ``rtl/build_full.f``
     - ``rtl/il_l1calo.f`` and the top name, for the full build
   * - ``rtl/build_formal.f``
     - the same as ``rtl/build_full.f`` with the parameter overrides of the
       reduced build

A testbench includes ``rtl/il_l1calo.f`` (or single RTL files) and, if it
wants the checkers, ``rtl/il_l1calo_chk.f``. It does not include a
``build_*.f`` file, because those name ``il_l1calo`` as the top.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
     - Output
   * - ``make lint``
     - ``scripts/check.sh lint``: ``verilator --lint-only -Wall`` and ``slang`` on
       the full and the reduced build, checkers included, then
       ``scripts/check_doc_lists.py``
     - ``build/lint``
   * - ``make elab``
     - ``scripts/check.sh elab``: a slang driver check, then Yosys ``read_slang``,
       ``hierarchy -check``, ``proc`` and ``check -assert`` on both builds
     - ``build/elab``
   * - ``make test``
     - ``scripts/run_tests.py``: every unit testbench and every top-level test
       with Verilator
     - ``build/test``
   * - ``make test-<unit>``
     - the testbench in ``dv/unit/<unit>`` alone
     - ``build/test``
   * - ``make readout-full``
     - ``top/readout`` and ``top/readout_full_occupancy`` with
       ``READOUT_CROSSINGS=100000`` and a run limit of 7,200 s
     - ``build/readout_full``
   * - ``make formal``
     - ``scripts/formal.sh``: SymbiYosys on every task of every
       ``dv/formal/*.sby``, ``JOBS`` tasks at a time
     - ``build/formal``
   * - ``make mutants``
     - ``scripts/mutants.py``: every row of ``dv/mutants/table.tsv``, ``JOBS``
       rows at a time
     - ``build/mutants``
   * - ``make mutants-ci``
     - ``scripts/mutants.py --passed build/test/passed_units.txt``: the rows of
       the units whose testbench passed in the last ``make test``
     - ``build/mutants``
   * - ``make synth``
     - ``syn/synth.sh``: Yosys synthesis to ASAP7 and OpenSTA timing of the
       full build, or of the block named by ``BLOCK`` (``syn/README.rst``)
     - ``build/syn``, ``build/syn/<block>``
   * - ``make pnr``
     - ``syn/pnr.sh``: layout of the reduced build, or of the unit named by
       ``BLOCK``, from its ``make synth`` netlist (``syn/README.rst``)
     - ``build/pnr/<block>``
   * - ``make power``
     - ``syn/power.sh``: the tests ``power_low`` and ``power_full`` on the RTL
       and on the netlist of ``make synth``, then OpenSTA power from the
       netlist activity (``syn/README.rst``)
     - ``build/power``
   * - ``make activity``
     - ``dv/power/activity.sh``: ``power_low`` on the RTL with counters of the
       flip-flops clocked per cycle in il_lnk_rx and il_twr_cal
       (``syn/README.rst``)
     - ``build/activity``
   * - ``make gate``
     - ``syn/gate.sh``: the smoke test recorded on the RTL and replayed on the
       netlist of ``make synth`` in Icarus from X and from random start
       values (``syn/README.rst``)
     - ``build/gate``
   * - ``make coverage``
     - the tests again, built with line, branch and cover-point coverage,
       then ``scripts/coverage.py``
     - ``build/cov/test``, ``build/coverage``
   * - ``make ci``
     - lint, elab and formal beside test, coverage and mutants-ci
     - as above, and ``build/ci``

A target whose script, input folder or tool is missing fails with a message
that names it. ``make formal`` fails when there is no ``.sby`` file. ``make
mutants-ci`` fails when ``build/test/passed_units.txt`` (under ``TEST_OUT``
when it is set) is missing, and runs no row when the file names no unit.

Yosys and SymbiYosys run with ``TMPDIR=/tmp``. These variables are read from
the command line or the environment:

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Read by
   * - ``TESTS``
     - every test
     - ``make test``, ``make coverage``
   * - ``JOBS``
     - the number of cores, at most 4
     - ``make test``, ``make test-<unit>``, ``make readout-full``,
       ``make formal``, ``make mutants``, ``make mutants-ci``,
       ``make coverage``, ``make ci``
   * - ``SEED``
     - 1
     - ``make test``, ``make test-<unit>``, ``make readout-full``,
       ``make coverage``, ``make ci``
   * - ``TEST_OUT``
     - ``build/test``
     - ``make test``, ``make test-<unit>``, ``make readout-full`` (default
       ``build/readout_full``), ``make mutants-ci``
   * - ``BLOCK``
     - ``il_l1calo`` for ``make synth``, ``reduced`` for ``make pnr``
     - ``make synth``, ``make pnr``
   * - ``SYN_PARAMS``, ``PNR_PARAMS``, ``PNR_STAGE``, ``PNR_RESUME``,
       ``PNR_CORES``, ``GATE_PARALLEL``, ``GATE_MEMORY_GB``
     - ``syn/README.rst``
     - ``make synth``, ``make pnr``, ``make gate``
   * - ``FLOW_HOME``
     - ``/opt/orfs/flow``
     - ``make elab`` and the targets of ``syn/``

Lint
----

Both tools must report nothing. Verilator reads the waivers in
``lint/verilator.vlt``, and slang runs without a waiver file. Every waiver
carries its reason, either on the line before it in the waiver file or next to a
``/* verilator lint_off RULE */`` in the RTL. The logs are
``build/lint/<build>_verilator.log`` and ``build/lint/<build>_slang.log``.

.. list-table::
   :header-rows: 1

   * - Waiver
     - Scope
     - Reason
   * - ``UNUSEDPARAM``
     - ``rtl/il_pkg.sv``
     - the package constants are shared, and no build uses all of them
   * - ``UNUSEDSIGNAL``
     - ``resync`` in ``rtl/if/il_slot_if.sv``
     - no unit reads the resync strobe

``scripts/check_doc_lists.py`` then compares the lists of the repository with
``doc/verification.rst``. Every test of ``dv/tb/tests.list`` and
``dv/tb/tests_reduced.list``, every unit testbench of ``dv/unit`` and its
variants, the model checks, every task of ``dv/formal/*.sby``, every row of
``dv/mutants/table.tsv`` and every cover point of ``dv/coverage`` must be named
in a table row of its section there, and a row that names something that no
longer exists fails as well. It needs no tool beyond Python.

Elaboration
-----------

The full build is elaborated as synthesis sees it. ``read_slang`` defines
``SYNTHESIS``, so ``il_clock_gate`` instantiates the ASAP7 cell
``ICGx1_ASAP7_75t_R``, which is read as a black box from
``$FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib``.
The reduced build is elaborated with ``--no-synthesis-define``, as simulation
and the proofs see it, so the clock gate is its latch model.

The target fails on a missing module, on any problem reported by ``check
-assert`` (combinational loop, undriven wire, conflicting drivers) and on any
latch outside ``il_clock_gate``. ``read_slang`` reads a variable that is never
assigned as a constant X, where ``check`` cannot see it, so slang is run first
with ``-Wunassigned-variable`` and ``-Wundriven-net`` and must report nothing.
A variable whose bits are only partly driven is not found by either check. It is
reported by the Verilator ``UNDRIVEN`` warning in ``make lint``.

The summary gives, for each build, the cells after ``proc``, the flip-flop
cells, the memory bits, the clock-gate cells and latches, and the result of the
checks. Logs and statistics are in ``build/elab``.

Tests
-----

Discovery
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test id
     - Source
     - Top module
     - Plusargs
   * - ``unit/<name>``
     - ``dv/unit/<name>/tb.f``
     - ``tb_<name>``
     -
   * - ``unit/<name>_reduced``
     - ``dv/unit/<name>/tb_reduced.f``, the same testbench at another size
     - ``tb_<name>``
     -
   * - ``unit/ro_buf_layout``
     - ``dv/unit/ro_buf/tb_layout.f``, the same testbench at the size of
       ``make pnr BLOCK=il_ro_buf``
     - ``tb_ro_buf``
     -
   * - ``top/<test>``
     - one line of ``dv/tb/tests.list``, built from ``dv/tb/tb.f``
     - ``tb_l1calo``
     - ``+test=<test>``
   * - ``top_reduced/<test>``
     - one line of ``dv/tb/tests_reduced.list``, built from
       ``dv/tb/tb_reduced.f``
     - ``tb_l1calo``
     - ``+test=<test>``
   * - ``model/regs``, ``model/selftest``
     - ``dv/model/tests/check_regs.py`` and ``dv/model/ilmodel/selftest.py``,
       run by ``python3`` with ``PYTHONPATH=dv/model``
     -
     -

``dv/tb/tests.list`` and ``dv/tb/tests_reduced.list`` hold one test name per
line. Blank lines and text after ``#`` are ignored. Each testbench is built
once, even when several tests use it. The two top-level builds are the
testbenches ``tb_l1calo`` and ``tb_l1calo_reduced``, and the cases of the
reduced one are written with ``--geometry reduced``. The model checks, listed in
``MODEL_CHECKS`` of ``scripts/run_tests.py``, have nothing to build and are
judged by their log like every other test.

Build and run
~~~~~~~~~~~~~

Each testbench is built by

.. code-block:: none

   verilator --binary --timing --assert --x-assign unique --x-initial unique
             --timescale 1ns/1ps -Wno-fatal --output-split 4000
             --output-split-cfuncs 400 -CFLAGS <OPT> -f <tb.f> --top-module <top>
             --build-jobs <JOBS>

with ``-O1`` for the top-level testbenches, whose tests run for minutes, and
``-O0`` and ``--output-groups 0`` for the unit testbenches, which run for
seconds. A unit build is repeated by every mutant of the unit, so it is kept
at ``-O0``, where the compiler spends less time than at the default. With
``--output-groups 0`` each C++ file
has its own object file, so a mutant build finds every file that it does not
change in the compiler cache (``build/ccache``). A testbench is run from its
own folder with ``+verilator+rand+reset+2`` and
``+verilator+seed+<SEED>`` (``SEED`` defaults to 1). ``--timescale`` applies
only to modules without their own time unit. Lint warnings do not stop a test
build. The testbenches are not part of ``make lint``.

When ``gen.sh`` exists beside the testbench's command file
(``dv/unit/<name>/gen.sh`` or ``dv/tb/gen.sh``), the runner first executes
``bash <gen.sh> <name> <folder>`` (followed by ``--geometry reduced`` for
``top_reduced``) from the repository root with
``PYTHONPATH=dv/model``, so that the script can call ``python3 -m
ilmodel.gen``, and then passes the folder to the simulation as
``+casedir=<folder>`` (an absolute path).

A test passes only when its log has a line starting with ``TEST PASSED``, does
not contain ``TEST FAILED``, has no line starting with ``%Error`` or
``%Fatal``, and the simulation exits with code 0. A failed build or generator
step, a crash and a wall-clock time-out (900 s per build, 300 s per run) are
failures. The cycle watchdog is part of each testbench.

Selecting tests
~~~~~~~~~~~~~~~

.. code-block:: none

   make test                          every test
   make test TESTS="lib top/smoke"    by id or by name, shell wildcards allowed
   make test-lib                      the unit testbench dv/unit/lib
   make test SEED=5 JOBS=2

A name that matches no test is an error.

Known failures
~~~~~~~~~~~~~~

``dv/known_failures.txt`` lists failing tests that stay in the suite, one test
id per line followed by ``#`` and the reason::

   top/<test>  # <reason>

A listed test still runs. Its failure is reported as a known failure and does
not fail ``make test``. A listed test that passes is reported so that its line
can be removed. A line without a reason is an error.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Path
     - Content
   * - ``build/test/bin/<testbench>/``
     - Verilator output and ``build.log`` (``tb_<unit>``, ``tb_<unit>_reduced``,
       ``tb_ro_buf_layout``, ``tb_l1calo`` or ``tb_l1calo_reduced``)
   * - ``build/test/<id>/``
     - ``run.log``, ``command``, and ``gen.log`` and ``cases/`` when the
       test has a generator
   * - ``build/test/results.tsv``
     - one line per test with status, time, reason and known-failure reason
   * - ``build/test/passed_units.txt``
     - unit testbenches that passed and are not listed as known failures
   * - ``build/test/summary.txt``
     - the closing line

The runner ends with the line ``test: N passed, N failed``, in which known
failures count as failed, and exits with a non-zero code when a failure is not
listed.

Formal
------

``make formal`` takes every ``dv/formal/*.sby`` file, with no list to keep,
and reads its tasks with ``sby --dumptasks``. Each task runs on its own,
``JOBS`` at a time, as

.. code-block:: none

   sby -f -d build/formal/<name>_<task> dv/formal/<name>.sby <task>

from the repository root, so ``[files]`` entries are relative to the root. A
file without tasks runs in ``build/formal/<name>``. A proof that lists ``rtl``
under ``[files]`` can read ``read_slang --no-synthesis-define -f
rtl/build_formal.f`` in its script. A proof that includes a gated clock needs
``multiclock on``. ``bash scripts/formal.sh <file> ...`` runs only the named
files, and a named file that does not exist is an error.

``FORMAL_DEPTH`` selects the depth of the bounded tasks. ``full``, the
default, runs each task at the depth that its ``.sby`` file states, and ``ci``
runs it at the CI depth given next to it, where the two differ. The ``.sby``
file picks the depth in a ``--pycode-begin--`` block that reads
``FORMAL_DEPTH`` from the environment, so ``sby --dumpcfg`` shows the depth
that will run. Any other value of ``FORMAL_DEPTH`` is an error. The number of
tasks at once is ``JOBS``, lowered where needed so that half of the memory of
the machine (``MemTotal``) gives each task 2 GB, above the largest peak
measured. When ``IDLE_FLAG`` names a file, the count rises to ``IDLE_JOBS``
(under the same memory cap) once that file exists.

A task passes only when SymbiYosys writes ``PASS`` into its status file. These
fail the target:

* a missing ``sby``, ``yosys``, ``yosys-abc``, ``yosys-smtbmc``,
  ``yices-smt2``, ``bitwuzla`` or ``timeout``, checked before the first task
  starts (a solver of another engine fails the task that calls it),
* a ``.sby`` file that ``sby`` cannot read,
* a task that ends in ``FAIL``, ``UNKNOWN``, ``TIMEOUT`` or ``ERROR`` or
  leaves no status,
* a task still running after 3,600 s, which is stopped.

Each task prints one line with its mode, its depth (``unbounded`` for
``prove``), its run time, its processor time from the summary of ``sby`` and
its result. The last line gives the totals and the depth mode. The log of a
task is ``build/formal/<name>_<task>.log``, and ``build/formal/results.tsv``
holds the same lines as a table. Once a task has passed, its work folder keeps
only the SymbiYosys logs, the status files and the cover traces. The models
and the copied sources are deleted. A failed task keeps its whole folder.

Coverage
--------

``make coverage`` builds every testbench of ``make test`` again in
``build/cov/test`` with these options added in front of the testbench's
command file:

.. code-block:: none

   --coverage-line --coverage-user dv/coverage/coverage.vlt -f dv/coverage/cover.f

``dv/coverage/coverage.vlt`` turns coverage off for every file under ``dv/``,
so only the design is measured. ``dv/coverage/cover.f`` lists the cover
modules, which ``bind`` themselves into units of the design. A bind whose unit
is not in a testbench is ignored. Toggle coverage is not collected.

Every test then runs as in ``make test`` and writes ``coverage.dat`` in its
own folder. The build time limit is 3,600 s and the run time limit 1,200 s,
because the instrumented builds and runs are slower. ``scripts/coverage.py``
merges the data with ``verilator_coverage``, writes
``build/coverage/coverage.info`` and the annotated sources in
``build/coverage/annotate``, and prints the report, which it also writes to
``build/coverage/report.txt``. Uncovered lines and branches are listed in
``build/coverage/missed.txt``. ``TESTS`` selects tests as in ``make test``.

The target fails when a test fails, when a test other than a model check
leaves no coverage data, when an exclusion matches nothing, when any line or
branch figure of a unit or of the whole design is below 90% or when a cover
point is not hit. The figures and the rules behind them are in
``doc/verification.rst``.

Layout
------

``make pnr BLOCK=<block>`` places and routes one block with
OpenROAD-flow-scripts on the ASAP7 platform, with the configuration in
``syn/config.mk`` and the constraints in ``syn/constraints.sdc`` for every
block. The whole design is too large for one layout run on this machine, so
each unit is laid out on its own. A unit well above 40,000 cells in ``make
synth`` is laid out at a smaller size, while il_eg_find and il_obj_sort, just
above it, are laid out whole.

Every block is laid out from the netlist of ``make synth BLOCK=<block>`` at its
layout size, which the flow takes as it is (``SYNTH_NETLIST_FILES``). The
layout therefore holds the clock gates, tie cells and SRAM macros that ``make
power`` measures. A unit at a smaller size is synthesized with ``SYN_PARAMS``
set to that size, into a folder named after the parameters. ``make pnr`` runs
``make synth`` first when the netlist is missing or a file it was made from has
changed since (``sources.sha256``).

.. list-table::
   :header-rows: 1

   * - Block
     - Size
     - Netlist folder
   * - il_ctl, il_out_fmt, il_esum, il_jet_find, il_eg_find, il_obj_sort
     - default parameters (full size)
     - ``build/syn/<block>``
   * - il_lnk_rx
     - ``ROWS=6 COLS=6``
     - ``build/syn/il_lnk_rx_rows6_cols6``
   * - il_twr_cal
     - ``ROWS=4 COLS=4 HALO=1``
     - ``build/syn/il_twr_cal_rows4_cols4_halo1``
   * - il_mon
     - ``ROWS=6 COLS=6 HALO=2 PLANES=2``
     - ``build/syn/il_mon_rows6_cols6_halo2_planes2``
   * - il_ro_buf
     - ``ROWS=6 COLS=6 HALO=1 PIPE_DEPTH=512 DERAND_EVENTS=16``
     - ``build/syn/il_ro_buf_rows6_cols6_halo1_pipe_depth512_derand_events16``
   * - reduced (``il_l1calo``)
     - ``rtl/build_formal.f``
     - ``build/syn/reduced``

il_lnk_rx and il_mon take the parameters of the reduced build. il_twr_cal is
still past 40,000 cells there, and it is laid out at four rows and columns with
every stage of its towers in place (``syn/README.rst``, Layout). The
size of il_ro_buf is chosen so that its pipeline and derandomizer arrays stay
above 4,096 bits and are placed and routed as SRAM macros, with their halo and
power grid. At the reduced geometry (``HALO=2``) a pipeline bank would hold 256
rows of 16 bits, exactly 4,096, and stay in flip-flops. A halo of one tower
gives 16 core towers and 64-bit rows, and the full pipeline depth and
derandomizer then give 11 macros in ``make synth``. The unit testbench runs at
this size as ``unit/ro_buf_layout``. ``PNR_PARAMS`` replaces
the size of a unit (``PNR_PARAMS="ROWS=12 COLS=12 HALO=4"``, for example), and
an empty value lays the unit out at its default parameters. ``PNR_STAGE`` stops
a run after the floorplan, placement, clock tree or global routing, without
the checks below. ``PNR_RESUME=1`` continues a stopped run from the last stage
the flow finished, so that the detailed routing of two units, which takes the
most memory, can be run one after the other.

A block passes when every signal net is routed, the router reports no DRC
violation, and neither setup nor hold slack is negative at the slow (WC) or
the fast (BC) corner at 2777 ps. The flow repairs hold after the clock tree
and again after global routing, with both corners loaded. The port delays of
a unit, the flow, the checks and the figures are described in
``syn/README.rst``.

Continuous integration
----------------------

``.ci/run`` installs ``make``, ``gcc``, ``g++``, ``python3``, Verilator (with
``verilator_coverage``), Yosys and ccache from the Debian archive when they are
missing, and NumPy from PyPI. slang, the ``read_slang`` plugin, the ASAP7
platform of OpenROAD-flow-scripts, ``sby``, ``eqy`` and the solver programs
(``yosys-abc``, ``yosys-smtbmc``, ``yices-smt2``, ``bitwuzla``) are taken from
the machine image, and the script stops when one of them is missing.

It then runs ``make ci``. Lint, elaboration and the proofs run beside the
simulation chain, which runs the tests, the coverage report and ``make
mutants-ci`` one after the other. The job counts come from the cores of the
machine, or ``JOBS`` when given, and from its memory. The simulation chain
takes about two thirds of the processor time of a run and the proofs one
third, so the simulation chain gets two thirds of the cores and the proofs
half, each rounded up. The two counts add up to more than the cores, so that
the simulations leave no core idle once the proofs have ended. Once the
simulation chain has ended, the formal phase starts further tasks up to the
number of cores (``IDLE_JOBS``), so the last proofs leave no core idle either.
Memory caps the counts, with 4 GB kept for lint and elaboration, 2 GB for each
proof job and 1.5 GB for each simulation job.

.. list-table::
   :header-rows: 1

   * - Cores
     - Proof jobs
     - Proof jobs after the simulations
     - Simulation jobs
   * - 2
     - 1
     - 2
     - 2
   * - 4
     - 2
     - 4
     - 3
   * - 8
     - 4
     - 8
     - 6

The table assumes enough memory. On a machine whose ``MemTotal`` is 23 GiB,
rounded down, the proofs start with four jobs and the cap of the formal phase
(``MemTotal`` / 4) allows five once the simulations have ended. A simulation
build compiles with at most four processes of its own.
``CI_FORMAL_JOBS`` and ``CI_TEST_JOBS`` set the counts directly. The proofs run
at their CI depth (``FORMAL_DEPTH=ci``). The tests run on the coverage build
in ``build/test``, and the mutants are built with the same options, so that
each mutant finds the files it does not change in the compiler cache. Each
phase writes its log and result to ``build/ci``, and a phase without a result
counts as failed. Each phase prints its wall time and the processor time of every
process it waited for, and the formal phase prints both times for every
task. The end of the output gives the times of each phase and their sum, names
the failed phases and repeats the closing lines of the proofs, the mutants, the
coverage report and the tests, the test line last. ``make mutants-ci`` is
skipped, and counted as failed, when the tests failed. The measured run time
is in the README.

The test phase of ``make ci`` deletes the Verilator output of a testbench once
every one of its tests has passed (``--remove-passed-builds``), so that only
its ``build.log`` stays. ``scripts/mutants.py`` builds and runs each mutant in
a copy of the repository in ``build/mutants/<id>`` and deletes the copy as soon
as its verdict is known. It keeps ``mutant.log``, the build and test logs, the
result tables and the eqy logs. ``.ci/run`` prints the free space of the
repository's file system and of ``TMPDIR`` before it installs anything. It
stops with an error when less than 4 GiB is free for the repository or less
than 1 GiB for ``TMPDIR``, or 5 GiB in all when both are on one file system.
The disk peak of ``make ci`` is given in ``README.md`` (Measured results).

Library wrappers
----------------

RAMs and clock gates are used only through the wrappers in ``rtl/lib``. The
RAMs are plain arrays written in an ``always_ff`` without reset, so that the
synthesis flow can map an array of more than 4,096 bits to the platform RAM
macro. The macros have no write mask, so neither do the wrappers. Each RAM
clocks its array through its own ``il_clock_gate``, enabled by ``enable`` on
``il_ram_1p`` and by ``write_enable`` or ``read_enable`` on ``il_ram_1r1w``, so
the array clock runs only on an access. Wider registers are gated by
synthesis from their load enables (``syn/README.rst``). A bank of registers
that holds still for long stretches can sit behind an ``il_clock_gate`` of its
own, so that the gates synthesis inserts inside it see no clock between its
loads (the pattern flops and counters of ``il_mon``). Its enable must cover
every cycle in which a register of the bank loads, because the proofs replace
the gate by the free clock.

.. list-table::
   :header-rows: 1

   * - Module
     - Parameters
     - Ports
   * - ``il_ram_1p``
     - ``WIDTH``, ``DEPTH``
     - ``clk``, ``rst``, ``enable``, ``write_enable``, ``address``,
       ``write_data``, ``read_data``
   * - ``il_ram_1r1w``
     - ``WIDTH``, ``DEPTH``, ``RESET_READ``
     - ``clk``, ``rst``, ``write_enable``, ``write_address``, ``write_data``,
       ``read_enable``, ``read_address``, ``read_data``
   * - ``il_clock_gate``
     -
     - ``clk``, ``enable``, ``test_enable``, ``gated_clk``

The address width is ``$clog2(DEPTH)``, and 1 when ``DEPTH`` is 1. Read data
appears one cycle after a read (``enable`` high and ``write_enable`` low on
``il_ram_1p``, ``read_enable`` high on ``il_ram_1r1w``) and holds until the next
read. A write to ``il_ram_1p`` leaves its read data unchanged. A read and a
write of the same address of ``il_ram_1r1w`` in one cycle return the old word.
With ``RESET_READ`` set, ``rst`` clears the read data of ``il_ram_1r1w``. No
macro has such a register, so it is set only on arrays kept in flip-flops (the
two queues of ``il_ro_buf``).

``il_clock_gate`` passes the clock when ``enable`` or ``test_enable`` was high
at the end of the low phase. Its simulation model latches the enable while
``clk`` is low. The checker ``il_lib_chk`` is bound to both RAMs and asserts
that an enabled address has no unknown bits and is below ``DEPTH``, and that
read data does not change in the cycle after one without a read. Like the
handshake assertions of the units, these are disabled while ``rst`` is high,
and ``rst`` is read by the checker only. Verilator
is a two-state simulator and replaces unknown values by random ones, so the
unknown-bits assertion cannot fail in ``make test``. The
testbench ``dv/unit/lib`` compares both RAMs with a reference array under
random traffic, counts the edges of ``il_clock_gate`` and of both array clocks
against the enables, and checks a RAM between a counter and a register on
``clk``. There the counter gives the write data and the register takes the
read data at the edges where the array clock samples and updates, so a race
between the gated clock and ``clk`` would show as a value one cycle off.
