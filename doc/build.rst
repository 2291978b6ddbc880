Build and test
==============

Everything is driven from the root ``Makefile``. The test command is::

   make ci

It runs ``lint``, ``elab`` and ``formal`` in the background and
``test-mutants`` in the foreground, which runs every test and every mutant
from one queue (the checks of ``test`` and ``mutants`` together), and then
``coverage``, which merges the coverage data that those tests wrote. The
logs of lint, elaboration and the proofs are printed after the simulations.
Each target runs even when
another has failed, so one CI run reports every failure, and ``make ci``
exits nonzero if any of them failed. A missing tool, file or report is a
failure, never a skip. ``make synth`` runs the synthesis flow and is kept
out of CI. In CI the entry point is ``.ci/run``. It installs what a fresh
machine may lack, runs ``make ci`` and repeats the test runner's closing
line at the end of its output.

Tools
-----

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Tool
     - Version
     - Used by
   * - Verilator
     - 5.052
     - ``lint``, ``test``, ``mutants``, ``gate``
   * - ``verilator_coverage``
     - with Verilator 5.052
     - ``coverage``
   * - slang
     - 11.0
     - ``lint``
   * - Yosys with ``read_slang``
     - 0.69
     - ``elab``, ``synth``, ``gate`` (cell models)
   * - eqy
     - with Yosys 0.69
     - ``mutants`` (equivalence proofs)
   * - SymbiYosys with Yosys-SMTBMC and Yices 2
     - with Yosys 0.69
     - ``formal``
   * - ccache
     - 4.11
     - ``test``, ``mutants`` (compile cache)
   * - Python with NumPy and SciPy
     - 3.11
     - test runner, mutant scripts, test post-checks
   * - OpenROAD flow scripts, OpenROAD and OpenSTA
     - OpenROAD 26Q2, from ``$FLOW_HOME``
     - ``synth``, ``synth-units``, ``pnr``
   * - Icarus Verilog
     - 13.0
     - ``gate``

Shipped builds
--------------

The ``lint`` and ``elab`` targets check each shipped build of ``bvr_top``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Build
     - Top-level parameters
   * - ``default``
     - ``PHASE_MGMT=1``, ``TELEMETRY_AVG=1``
   * - ``no_phase_mgmt``
     - ``PHASE_MGMT=0``
   * - ``no_telemetry_avg``
     - ``TELEMETRY_AVG=0``
   * - ``stripped``
     - ``PHASE_MGMT=0``, ``TELEMETRY_AVG=0``

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 15 45 40

   * - Target
     - What it runs
     - It fails on
   * - ``lint``
     - ``verilator --lint-only -Wall`` and ``slang -Werror`` on ``rtl/bvr.f``
       with top ``bvr_top``, for every build
     - any warning or error from either tool
   * - ``elab``
     - Yosys ``read_slang -D SYNTHESIS`` of the whole design, then
       ``hierarchy -check``, ``proc``, a latch select, ``check -assert`` and
       ``syn/check_undriven.py`` on the netlist, for every build
     - a latch (``$dlatch``, ``$adlatch``, ``$dlatchsr``, ``$sr``), a
       combinational loop, an undriven or a multiply driven net
   * - ``formal``
     - every proof of ``FORMAL_PROOFS`` with ``sby`` (below)
     - a proof that fails, does not close or cannot run
   * - ``test``
     - ``python3 dv/run_tests.py``
     - a failing test that is not a known issue, or a failed build
   * - ``mutants``
     - ``python3 dv/mutants/run.py``
     - a surviving mutant without a waiver, or a mutant that cannot be judged
   * - ``test-mutants``
     - ``python3 dv/mutants/run.py --with-tests``, every test and every mutant
       in one queue
     - anything ``test`` or ``mutants`` fails on
   * - ``coverage``
     - ``python3 dv/coverage/report.py`` on the data of the last test run
       (below)
     - line or branch coverage of ``rtl/`` below 90 %, a cover point never
       hit, a test without its data file, an unparsed line or a stale
       exclusion
   * - ``synth``
     - the OpenROAD flow through synthesis, then ``syn/synth_timing.tcl`` in
       OpenSTA
     - a flow error or a negative setup slack
   * - ``synth-units``
     - the same synthesis with every module kept, then
       ``syn/unit_cells.py``
     - a flow error or no module statistics
   * - ``pnr``
     - the OpenROAD flow to a routed layout of the whole block, flat,
       then ``syn/pnr_report.py`` (below)
     - a failed flow, a missing result file or figure, a negative setup
       or hold slack at either corner, a router DRC violation or an
       unrouted net
   * - ``gate``
     - the netlist of ``synth`` from X in Icarus Verilog, and in a
       closed-loop soft start and load step in Verilator (below)
     - a failed check, a simulator or build error or a missing cell model
   * - ``false-triggers``
     - the full false-trigger count of target 4 (below)
     - a false trigger or a failed run

``make test``, ``make mutants`` and ``make test-mutants`` take ``JOBS=N``
for the number of parallel jobs.

CI run time
-----------

CI must finish on a machine with as few as two cores within its limit of
120 minutes, so ``.ci/run`` must stay under 8,000 CPU seconds (user and
system time of every process). The last ``make ci``, run through
``.ci/run`` from a fresh clone with an empty home folder and an empty
ccache, used 5,258 CPU seconds (5,059 user and 199 system, timed around
``.ci/run``). It ran on an 8-core machine beside a layout run, with the
runners taking four jobs, and took 22 minutes 15 seconds of
wall-clock time for lint, elaboration, the 10 formal proofs, 547 tests
(18 of them in coverage builds of the top level), 53 mutants in their own
copies and the coverage report. The runner counted 1,155 CPU seconds of
Verilator runs, compiles and links and 4,029 of tests and mutant runs.
The 247 top-level tests took 2,960 of those by the CPU times in their
logs. Spread over two fully used cores the run would take about 44 minutes,
which has not been measured.

The savings come from the compile options (unit and model testbenches at
``-O0``, the top level and the I2C target at ``-O1``, the small files of a
build compiled as one), from testbench tasks compiled once instead of at
every call (below), from mutant copies that are built with the same
options as the working tree and start only once the unchanged build of
their area is in the cache, so that each copy compiles only the files its
mutant changes, and from calling off the remaining tests of a mutant once
one has killed it.

False-trigger count
-------------------

``make false-triggers`` measures target 4 in full and is kept out of CI,
because it simulates about 50 million clocks. It first runs the three
``top/false_trigger_*`` tests of ``make test`` (100,000 armed samples each),
which also builds the testbench. Then it runs the same test once for every
entry of ``FALSE_TRIGGER_PHASES`` (populated phase counts, ``1 4 8`` by
default, and a count may be repeated for more runs), each on its own seed
with ``FALSE_TRIGGER_SAMPLES`` armed samples (1,000,000 by default), in
parallel up to ``JOBS`` (3 by default). Each run writes
``false_trigger.txt`` under ``build/false_triggers/run_<N>/``. The target
adds the runs up and prints the number of false triggers and the number of
samples. With no false trigger it also prints the 95 % upper bound of the
rate, 3.0 divided by the number of samples (below one per million for
3,000,000 samples). It fails on any false trigger or any failed run. For
example, ``make false-triggers FALSE_TRIGGER_PHASES="8 8"
FALSE_TRIGGER_SAMPLES=1500000 JOBS=2`` gives 3,000,000 samples at eight
phases in two runs.

Tests
-----

The runner finds every ``tests.txt`` under ``dv/``. The folder holding it is
a test area, and its ``tb.f`` lists the RTL and testbench files, with the
top module ``tb_<area>`` (a folder that is already named ``tb_<area>`` keeps
its name). Each line of ``tests.txt`` is one test, and ``#`` starts a
comment::

   NAME [+plusarg ...] [-GPARAM=VALUE ...] [known_issue] [coverage] [timeout=SECONDS] [post=SCRIPT]

For example, ``decimation_random +SEED=11`` in ``dv/unit/front_end`` runs
``tb_front_end`` with ``+TEST=decimation_random +SEED=11``. A line without a
``+TEST=`` plusarg gets ``+TEST=NAME``. Every distinct set of ``-G``
parameters of an area is built once. Verilator writes the C++ model with::

   verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
     --x-assign unique --x-initial unique -Irtl -f <tb.f> --top-module tb_<area>

and, for a coverage build, ``--coverage-line --coverage-user`` for the
line, branch and cover-property counts. In the working tree every test of
the unit and model areas is built with coverage. An area whose
``tests.txt`` tags any test ``coverage`` (today only ``dv/top``) builds only
the tagged tests with coverage, in a build of their own for each parameter
set (``build/tests/top/default_coverage/`` next to
``build/tests/top/default/``), and the other tests without it. A parameter
set whose tests are all tagged has no plain build. A tagged test
runs once, in its coverage build, and is checked there like any other. The
mutant copies are built the same way. ``--no-coverage`` builds without
coverage, and no data files are written then.

The runner then compiles the precompiled headers, the object files and the
link as separate jobs, through the makefile Verilator wrote. Files under
100 kB (the model classes, the symbol table, ``main`` and the like) spend
most of their compile time starting the compiler and loading the header, so
the small files of each kind (fast and slow) are compiled as one file that
includes them (``V<top>__Grouped_fast.cpp`` and ``V<top>__Grouped_slow.cpp``
in the build folder).

The generated code of ``dv/top`` and ``dv/unit/i2c_target`` is compiled at
``-O1``, and that of every other area at ``-O0`` (``OPT_FAST``, one level
for every fast file of a build, so that the precompiled header matches).
Verilator's own default is ``-Os``. The files that run once (``OPT_SLOW``)
stay at ``-O0`` and Verilator's run-time library at ``-Os``. At the top
level ``-O1`` is quicker than ``-Os`` both to compile and to run, and
``-O2`` gains less at run time than it costs to compile. The unit and
model tests take seconds, so there the compile time decides, and ``-O0``
also makes the files that a mutant changes cheaper to rebuild. The I2C
target is the exception among the units, because its bus tasks run all
the time. Neither Verilator nor its makefile notices a change of these
options, so the runner keeps them in ``compile_options.txt`` in the build
folder and deletes the objects when they differ.

Verilator inlines every task and function at every call, and a task that
waits becomes coroutine code at each of them. The top-level tests and
the I2C controller model call their tasks thousands of times, so every
task there carries ``/*verilator no_inline_task*/`` and is compiled once.
Verilator reports such a task as ``IMPURE`` when it uses module
variables, and warns that the simulation may then differ from other
simulators, so ``tb_top.sv`` and ``bvr_tb_i2c_ctrl.sv`` waive the warning
for their tasks. We accept the waiver because a ``make ci`` of an earlier
RTL gave the same test logs as a run with the tasks inlined, line for line
apart from times, command lines and source line numbers, in 405 of the 406
tests. In the other, ``top/detector_scipy``, the simulation lines agree
and the post-processing script's fitted taps differ by round-off of
1e-15. In the unit testbenches only the functions that read nothing but
their arguments are kept out of line, and the phase manager's testbench
works out the inputs of each clock in one ``always`` block that its
``step()`` task wakes. The unit testbench modules also switch line
coverage off for themselves (``// verilator coverage_off``), because the
coverage report reads only ``rtl/`` and the cover points. The compensator
testbench keeps it on, because without it two random tests draw other
values and check 223 instead of 229 preloads.

Every compile goes through ccache (``OBJCACHE=ccache`` in Verilator's
makefile) when the command is found, and ``.ci/run`` installs it where it
is missing. Its cache is ``build/ccache/`` (``CCACHE_DIR``), so a fresh
clone starts empty and the home folder is not used. Verilator's run-time
library (``verilated.o`` and its companions, about 13 CPU seconds) is
compiled once for the plain builds and once for the coverage builds and
taken from the cache in every other build. A rerun of an unchanged tree
compiles only what changed.

A mutant copy compiles only the one to three files that its mutant
changes, and takes the rest from the cache. For that, each copy's build
waits until the unchanged build of the same area and parameters (in the
working tree, or in the baseline copy of ``make mutants``) has compiled its
objects. Without the wait, the copies of an area would compile at the
same time as its unchanged build and find nothing in the cache.

Every Verilator run, compile, link and test is one job, and at most ``-j``
jobs run at once. The next job is always the one with the longest estimated
path to the end of the run. Verilator runs come first, then the headers,
then the object files, every file of a build at the priority of its
largest one (the largest first, since one large file can set the length of
the whole run), and tests by their
expected length (top-level tests and those with a longer ``timeout=``
first). These estimates only set the order, never a verdict.

Each test runs from the repository root with ``+verilator+rand+reset+2``
and ``+verilator+seed+N``, its plusargs and
``+OUTDIR=build/tests/out/<area>/<test>``, and in a coverage build with
``+verilator+coverage+file+`` pointing at ``coverage.dat`` in that folder.
Every register and memory that reset does not set starts from random values.
The seed ``N`` is the CRC-32 of ``area/test`` folded into 1 to 2,000,000,000,
so it never changes with the order of the run, and the mutant copies use
the same seed as the test they run. A failure is replayed with the command
that the first lines of the log give, for example
``random initial state, seed 202067401`` for ``front_end/adc_lost``. Without
a seed Verilator takes seed 0, and every test would start from the same
pattern. Its log is
``test.log`` in that folder, and the build log is ``build.log`` in
``build/tests/<area>/<build>/``. A test passes when it exits with 0 and the
last line that reports a result is exactly ``TEST PASSED``. A ``post=``
script then runs as ``python3 SCRIPT <outdir>`` and must exit with 0 too. In a
coverage build a test that passes without writing its ``coverage.dat``
fails. The verdict (``pass`` or ``fail`` and the reason) is written to
``result.txt`` in the same folder, for the coverage report. At the start of
a run the runner deletes ``result.txt`` and ``coverage.dat`` of every
selected test, so a test that does not finish leaves neither file behind.
The wall-clock limit is 600 s per test unless ``timeout=`` sets another,
and a test that reaches it fails. A build has 2400 s, and a build that
fails or runs out of time fails every test of that build.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Runner option
     - Meaning
   * - ``FILTER``
     - regular expression matched against ``area/test``
   * - ``-j N``
     - parallel builds and tests, default the number of cores
   * - ``--list``
     - print the selected tests and exit
   * - ``--results FILE``
     - write every test's result as JSON
   * - ``--no-coverage``
     - build without coverage and write no data files
   * - ``--coverage-only``
     - run only the tests of coverage builds, which are the tests that
       ``make coverage`` reads

The runner prints one line per test (``PASS``, ``FAIL``,
``KNOWN-ISSUE fail`` or ``KNOWN-ISSUE now passing``), then the number of
known-issue tests that ran and failed, and ends with the closing line
``N passed, N failed``. Before those it prints the CPU time of the builds
and of the tests and the wall-clock time of the run. Every command in a
build log and every test log ends with a line giving its exit code, CPU
time and wall-clock time. A failing known-issue test counts in neither number
and does not fail the run. A known-issue test that passes counts as passed.

Mutants
-------

The mutants are deliberate one-line faults planted in copies of the RTL to
measure the tests. They are never part of the product. The table is
``dv/mutants/mutants.tsv``, with one row per mutant.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Column
     - Meaning
   * - ``id``
     - ``m01``, ``m02`` and so on, never reused
   * - ``unit``, ``file``, ``line``
     - the module, its file and the line number of the fault
   * - ``class``
     - ``control`` (conditions, state, enables, flags) or ``data``
       (arithmetic)
   * - ``operator``
     - one of the operators in ``dv/mutants/operators.txt``
   * - ``old``, ``new``
     - the line before and after the fault, without indentation
   * - ``test``
     - ``area/test``, or ``area/*`` for every test of the area
   * - ``waiver``
     - ``-``, or the reason a survivor is accepted (at most two rows)

``dv/mutants/draw.py`` draws the table. It lists the candidate lines of every
unit file except ``bvr_pkg.sv`` and ``bvr_top.sv`` and classifies each one.
A line is control when it holds an ``if`` condition, a reset value, a
comparison, a logical operator or an assignment without arithmetic, and data
otherwise. The script shuffles the lines with ``shuf`` from a fixed random
source and takes the first 15 control and 15 data lines. For each line it
shuffles the operators that apply and keeps the first whose mutant still
compiles. Checker code under ```ifndef SYNTHESIS``, assertion lines,
declarations, plain register loads and the reset values of data registers
are never drawn. The draw is reproducible for a given RTL. Once the table
exists the script only adds rows (``--add``), and a row is removed only when
it no longer builds or its line is gone. Units built after the first draw
get their rows from ``--add --units MODULE --control C --data D``, which
draws from the named files only. The first 30 rows were drawn across the
first units, and the later rows give every new unit one to three rows.

``dv/mutants/run.py`` runs the rows whose unit is listed in
``dv/mutants/ci_units.txt``. A unit is added there in the landing where its
own tests first pass. The script refuses a table with changes that git has
not committed, because every row must be in the table before it runs. Each
mutant is applied to its own copy of ``rtl/``, ``dv/`` and ``include/``
under ``build/mutants/<id>/``, after checking that the old text is exactly
on its line, and the named test runs there with the test runner's code.
Every test named in the table also runs on an unchanged copy of its area
(``build/mutants/baseline_<area>/``), and a test that fails there makes its
mutants errors. With ``--with-tests`` the whole test suite runs in the
working tree instead and its results serve as the baselines. All copies go
into one queue, so the mutants of a large testbench start first and small
ones fill the gaps. A copy is built like the working tree, coverage
included, and takes every file that its mutant does not change from the
cache (see Tests). Once a test has killed a mutant, the tests of its copy
that have not started are called off, and a build of the copy whose tests
are all called off is skipped. A finished copy keeps only its logs.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Result
     - Meaning
   * - killed
     - a test failed, including by its cycle watchdog
   * - equivalent
     - every test passed, and the row's last column starts with
       ``equivalent`` and eqy proves the mutated unit equal to the original
       (the proof runs in the mutant's copy, its log is
       ``equivalence.log``). This is not a waiver.
   * - survived
     - every test passed, or an eqy proof failed
   * - waived
     - survived, with a reason in the table
   * - error
     - the mutant does not build, its line has moved, no test ran, a test
       hit the wall-clock time-out, or a test passed without writing its
       coverage data

The run fails on any survivor without a waiver and on any error.

Coverage
--------

Coverage is collected by the same test run that checks the design. Every
unit and model test runs with coverage, because those tests are short. At
the top level coverage slows the simulation about five times (below), so
only the tests tagged ``coverage`` in ``dv/top/tests.txt`` collect it, each
in a coverage build of its own parameter set. We picked them to hit every
cover point and to give every shipped build its own data: the soft start
and one ``random`` test of each shipped build, two register tests
(``regs_fault_clear``, ``regs_bank_swap``), the five ``prot_*`` tests, ``step_positions_boot``,
``release_then_step`` and ``random_whole_seed11``. The long register
tests ``regs_write_read`` and ``regs_refused`` run without coverage,
because with it they would be the longest jobs of the run, and the
register and I2C cover points are bound into the units and hit in the
``regfile`` and ``i2c_target`` unit tests as well. The untagged tests of
the three other shipped builds keep their plain builds. Each test of a coverage
build writes its counts to ``build/tests/out/<area>/<test>/coverage.dat``.
Verilator writes that file only at ``$finish``, so a test that stops on a
failed check leaves none.

``make coverage`` runs ``dv/coverage/report.py``. It reads the test list
from the ``tests.txt`` files and the verdict of each test from its
``result.txt``, and only a test that passed in the last run counts. The
data of those tests is merged with ``verilator_coverage --write`` into
``build/coverage/merged.dat`` and converted with ``--write-info`` into
``build/coverage/merged.info``. A test of a coverage build that failed, did
not finish or passed without its data file fails the report. A known-issue
test is only named and left out, so a tagged test that becomes a known
issue must be replaced by one that passes and hits the same points. Every
shipped build named in ``BUILDS`` of the Makefile must give data from at
least one passing top-level test. With ``--with-failed`` the data that
failed tests wrote is merged as well, to see what they reach, and the
report still fails on them.

Line and branch coverage are the line (``DA``) and branch (``BRDA``) records
of that file for the files under ``rtl/``. Verilator gives a line record to
every statement line of a block it reaches and a branch record to each arm
of an ``if``, ``case`` or ``?:``. Testbench, model and bind files are left
out. The report prints both figures per RTL file and in total, and lists
the uncovered lines and branches of each file.

Every exclusion is one row of ``dv/coverage/exclusions.txt``, with four
tab-separated fields: the RTL file, the kind, the exact text of the source
line (without its indentation) and the reason. The kind ``line`` removes
the line and every branch on it, ``branch`` only the branches on it, and
``branch:NAME`` only the branch of that name (``else``, ``cond_else`` and
so on). Rows match by text rather than line number, so they survive edits
above them. A row that matches no coverage point fails the report, so a
stale exclusion cannot stay. There is one row today: the ``default`` arm
of the I2C target's state case on the last bit, which only the unused
state code 7 could reach. Functions of ``bvr_pkg`` (such as the reciprocal
table of the balance and credit means) get no coverage points from
Verilator, so they appear in neither figure.

The cover points are the ``cover property`` statements of the bind modules
in ``dv/coverage/`` (the verification plan lists them). The report sums
each point over all counted tests and prints every point with its count.

``make coverage`` fails when line or branch coverage of ``rtl/`` is below
90 %, when a cover point was never hit or is missing from the data, when a
test of a coverage build did not pass with its data (unless it is a known
issue), when a shipped build gave no data, when a line of the data cannot
be parsed, and when an exclusion is malformed or matches nothing.
``make coverage`` only reads data, so it must follow ``make test`` (or
``make test-mutants``) on the same tree. To get the figures without the
rest of the suite, run ``python3 dv/run_tests.py --coverage-only -j 3``
and then ``make coverage``. A run with a filter deletes the verdicts and
data files of the tests it selects only, and the others stay from earlier
runs.

Results
~~~~~~~

The figures below come from the ``make coverage`` step of the last
``make ci`` (above). It merged 317 data files: every unit and model test
that passed, and the 18 tagged top-level tests in the coverage builds of
the four shipped builds. The known issue ``fast_seq/ramp_82a`` failed and
its data was left out. The one row of ``exclusions.txt`` removed 2 points.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - RTL file
     - Lines
     - Branches
   * - ``bvr_compensator.sv``
     - 105 of 106 (99.1 %)
     - 119 of 121 (98.3 %)
   * - ``bvr_dpwm_channel.sv``
     - 259 of 260 (99.6 %)
     - 297 of 299 (99.3 %)
   * - ``bvr_step_detector.sv``
     - 172 of 172
     - 200 of 204 (98.0 %)
   * - ``bvr_protection.sv``
     - 94 of 94
     - 120 of 122 (98.4 %)
   * - ``bvr_fast_seq.sv``, ``bvr_i2c_target.sv``
     - every line
     - one branch missed in each
   * - the other 19 files
     - every line
     - every branch
   * - total
     - 2,514 of 2,516 (99.9 %)
     - 2,911 of 2,923 (99.6 %)

All 325 cover points were hit. The misses sit in small saturating
functions: the clamp of a coefficient scaled by the gain shift (no test
writes a coefficient large enough), a credit saturation bound in the DPWM
channel, the clamps of the detector's window and delay settings and the
saturation of its run counts, and the saturation of the protection's
debounce counts. They were read from the report and not analysed further.

Run time
~~~~~~~~

Coverage slows the simulation, and the DPWM most, because its eight
channels run their line counters and cover properties on every clock. At
the top level ``soft_start`` took 8.6 CPU seconds in its coverage build
in the last ``make ci``, against 1.9 in a plain build run by hand
(``python3 dv/run_tests.py 'top/soft_start$' --no-coverage``). The
longest test of that run was ``random_whole_seed11`` at 97 CPU seconds,
and the four other ``random`` tests of the top level in coverage builds
took 40 to 44 s each.

Synthesis
---------

``make synth`` runs the stock flow
(``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk``) with its
work folders under ``build/syn/``. The design is ``bvr_top`` on ASAP7 at the
slow corner, read with the slang front end, and ``syn/constraint.sdc``
clocks ``clk_i`` at 2604 ps (384 MHz).

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value and reason
   * - ``SYNTH_ARGS``
     - ``-noabc``. The flow maps to the Liberty cells with its own abc pass
       after ``synth``, so the generic abc pass inside ``synth`` is skipped.
   * - ``ADDER_MAP_FILE``
     - empty, so abc maps the adders with the rest of the logic instead of
       the platform's full-adder cells
   * - ``CORNER``
     - ``WC`` for synthesis; ``CORNERS = WC BC`` for timing after placement
   * - input delay
     - 520 ps maximum, 100 ps minimum, on every input except ``clk_i``
   * - output delay
     - 520 ps maximum, -50 ps minimum, on every output
   * - ``rst_ni``
     - false path from the pin, because reset asserts asynchronously and
       its release is re-timed by the reset synchronizer

After synthesis, ``syn/synth_timing.tcl`` times the netlist
``1_2_yosys.v`` in OpenSTA with the slow-corner (SS) Liberty files. The
reset tree has no buffers before placement, so recovery and removal checks
are off and only data pins are timed. The script prints the critical path,
the worst setup slack, the total negative slack and the cell count, and
the report is saved as ``build/syn/synth_timing.rpt``.

Layout
------

``make pnr`` lays the whole block out flat with the stock flow
(``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk``), from the
same ``syn/config.mk`` and ``syn/constraint.sdc`` as ``make synth``, with
its work folders under ``build/pnr/`` and the flow's output in
``build/pnr/flow.log``. The target empties ``build/pnr/`` before the flow
starts, so every file that the report reads comes from this run. If the
flow fails, the target prints the last 40 lines of ``flow.log`` and fails
without a report. The flow runs with ``PNR_CORES`` threads (4 by
default) under ``nice`` and an empty ``MAKEFLAGS``, because the flow's own
``Makefile`` stops after the floorplan on result files that no rule makes
when it runs under ``-j`` or ``-k``. A layout of this block takes more
than two hours and up to about 19 GB of memory (below), so we start it on
a copy of the tree and keep other builds small while it runs.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value and reason
   * - ``CORE_UTILIZATION``
     - 40 %, which leaves room for the buffers of the timing repair and
       the hold fixes at the fast corner
   * - ``PLACE_DENSITY``
     - 0.60
   * - ``CORNERS``
     - ``WC BC``, so the repairs after placement, clock tree synthesis and
       global routing see both corners

When the flow has ended, ``syn/pnr_report.py`` reads the result. It first
requires the final database, netlist, GDS, SDC and parasitics
(``6_final.odb``, ``6_final.v``, ``6_final.gds``, ``6_final.sdc`` and
``6_final.spef``). It takes the router's DRC count from the metrics of the
routing step (``5_2_route.json``), which must equal the number of
violations listed in ``5_route_drc.rpt``. It then runs
``syn/pnr_report.tcl`` in OpenROAD, which loads the final database with its SDC and the extracted parasitics
(``6_final.spef``) at the WC (SS Liberty) and BC (FF Liberty) corners. The
Tcl script counts the cells without fill and tap cells, their area and the
core area, counts the signal nets that have no wire, and reports the worst
setup and hold slack of every path group at each corner, the reset's
recovery and removal checks included, followed by the worst path in full.
The report goes to ``build/pnr/pnr.rpt`` and the OpenROAD output to
``build/pnr/pnr_report.log``. The target fails on a failed flow, a
missing file or figure, an OpenROAD error, a negative setup or hold slack
at either corner, a router DRC violation or an unrouted net.
``make -n pnr`` prints the commands and starts no flow.

Layout results
~~~~~~~~~~~~~~

The last ``make pnr`` ran on the present RTL, on an 8-core machine
beside a CI run with four jobs and other builds, with four threads. The
flow took 1 hour 8 minutes of wall-clock time, 42 minutes of them in
detailed routing, which peaked at 18.9 GB of memory (19.4 GB for the
whole target) and took three optimization passes after the first to clear
its 14,383 violations. The target passed.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Cells without fill and tap cells
     - 67,474
   * - Standard-cell area
     - 8,796.2 um2
   * - Core area
     - 20,826.8 um2
   * - Utilization
     - 42.2 %
   * - Worst setup slack, WC
     - +333.6 ps
   * - Worst hold slack, WC
     - +52.1 ps
   * - Worst setup slack, BC
     - +1539.9 ps
   * - Worst hold slack, BC
     - +19.8 ps
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0

The worst setup path at WC is the accumulator add of the current balance
(from ``step_q`` to ``acc_q``), and the reset's worst recovery check at
WC keeps 1515.2 ps.

Gate-level simulation
---------------------

``make gate`` runs two tests on the netlist of ``make synth``
(``build/syn/results/asap7/bvr_top/base/1_2_yosys.v``, the whole block).
The netlist is resynthesized first when an RTL file or the flow setup has
changed, so both tests always run on the RTL of the tree. The reset check
runs in Icarus Verilog with the vendor models, because it needs the X
values of four-state simulation. The Yosys models below would not do for
it even in Icarus, because their flip-flops test set and reset with an
``if``, which takes an X as false. The closed-loop test runs in
Verilator, which simulated about 6,400 clocks of this netlist per CPU
second in the last ``make gate``, against about 20 in Icarus. Neither simulation has delays. The cell models are read or written at run
time and never committed.

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - Test
     - Simulator
     - Cell models
   * - ``reset_x``
     - Icarus Verilog, ``dv/gate/tb_gate_x.sv``
     - the ASAP7 Verilog models of the installed flow
       (``$FLOW_HOME/platforms/asap7/verilog/stdcell``, typical corner)
   * - ``soft_start_step``
     - Verilator, ``dv/gate/tb_gate.sv``
     - two-state models that Yosys writes from the flow's Liberty files
       (``build/gate/cells.v``)

Cell models for Verilator
~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/gate/cell_models.sh`` takes the Liberty files that the flow maps with
(its ``LIB_FILES`` at ``CORNER = WC``, the five SS files of the RVT
library) and reads each one with Yosys ``read_liberty``. That turns the
``function`` of every output into logic and every ``ff`` or ``latch`` group
into a register, and ``write_verilog`` writes one module per cell. The
flip-flop of the netlist is ``DFFASRHQNx1`` (all 6,992 flops), with
asynchronous set and reset, and both pins convert. The tie cells convert to
constants. The ASAP7 flip-flops have no enable pin, so synthesis builds the
enables from logic in front of them.

Cells whose outputs have no ``function`` are skipped (``-ignore_miss_func``).
In these libraries those are the clock gates (``ICG*``), whose state is a
``statetable``. The platform marks them ``dont_use``, so synthesis never
places one. Fillers, taps and decaps are not in the Liberty files at all
and are only added at placement, after ``1_2_yosys.v`` is written. The
script then reads the models and the netlist in Yosys and runs
``hierarchy -check``, which fails on any cell of the netlist that has no
model, so a skipped cell can never drop out of the simulation silently.

Verilator builds the testbench, ``bvr_pkg`` (for the testbench's
constants), the models and the netlist into one model with ``--timing``,
and compiles it at ``-O0``. The test runs for less than a minute, so the
compile time decides, and ``-O0`` compiles several times faster than
Verilator's default ``-Os``.

Testbenches
~~~~~~~~~~~

Both testbenches drive the pins only and read no internal net. At
``reset_x`` the inputs are held at 0, ``en_i`` low and the I2C bus idle
with its pull-ups. ``soft_start_step`` uses the plant, error ADC (with its
noise of plus or minus 2 LSB), current sense, PWM monitor and I2C
controller of the top-level testbench. The netlist's flip-flops start from
random values (``+verilator+rand+reset+2``, seed ``GATE_SEED``, 1 by
default). The PWM monitor flags a PWM rise while ``fault_o`` is high, an
on time below 8 or an off time below 16 clocks outside fast mode, a
``pwm_o`` high while tri-stated, ``pgood_o`` and ``fault_o`` high together
and any output off its reset value during reset. The netlist has no mode
net, so the monitor's mode input is tied to linear, and only the clocks in
which every phase is high at the pins count as fast mode. That is stricter
than the top-level tests, where the mode of the fast-response sequencer
also exempts the clocks around it.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus and pass condition
   * - ``reset_x``
     - Every register starts at X. Reset for 16 clocks, then 4 us with
       ``en_i`` low. From the second clock of reset on, at every clock,
       ``pwm_o``, ``pwm_oe_o``, ``scl_oe_o``, ``sda_oe_o``, ``pgood_o``,
       ``fault_o`` and ``vref_o`` have no X or Z bit and are all 0.
   * - ``soft_start_step``
     - Reset for 16 clocks, then ``en_i`` rises at a 2 A load and the soft
       start runs at the reset rate to the boot VID (1280). The reference
       reaches 1280 exactly 122,725 clocks after it leaves 0 (code k first
       shows ceil(k x 65536 / 683) clocks after entry), the output stays
       within 50 mV of it while switching and within 15 mV above code 480,
       and ``pgood_o`` rises within 200,000 clocks. The load then rises to
       60 A at 10 A/us and, after 30 us, the output is within 10 mV of the
       reference for 10 us. A 40 A step at 400 A/us follows, with fast mode
       on (its reset setting). Every phase is high at the pins within
       250 ns of the first clock of the ramp, timed as in the top-level
       tests, the undershoot against the mean output of the carrier period
       before the step is below 50 mV, and after 30 us the output is within
       10 mV of the reference for 10 us. Three I2C reads
       then give ``ID`` 0xB801, ``SEQ_STATUS`` 0x003A (ON, switching, OV and
       UV armed) and ``FAULT_STATUS`` 0. ``fault_o`` stays low from the end
       of reset, ``pgood_o`` stays high from its rise to the end, and the
       PWM monitor and the I2C controller report no error.

Results
~~~~~~~

The last ``make gate`` ran on the 61,293-cell netlist of the present RTL
(the cell count of the ``make synth`` report, setup slack +949.8 ps at the
slow corner), from an empty ``build/gate/``, on an 8-core machine beside
a layout and test runs. Both tests passed. The times are those that the target
printed.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Step
     - Clocks
     - CPU time
     - Wall-clock time
   * - Icarus compile
     -
     - 4 s
     - 5 s
   * - ``reset_x``
     - 1,550
     - 85 s
     - 85 s
   * - cell models (Yosys)
     -
     - 7 s
     - 7 s
   * - Verilator build
     -
     - 146 s
     - 119 s
   * - ``soft_start_step``
     - 212,170
     - 24 s
     - 24 s

In ``soft_start_step`` the reference took 122,725 clocks from code 1 to
1280, the output stayed within 32.1 mV of it while switching and within
10.0 mV above code 480, and it was within 1.7 mV at 60 A. Every phase was
high at the pins 179.7 ns after the step began, the undershoot was
15.9 mV, and the output was within 1.4 mV of the reference after it. The
shortest pulse was 8 clocks and the shortest gap 35.

On an earlier RTL, before the phase manager's demand add, both tests also
passed on the netlist of that RTL's ``make pnr``, with its clock tree and
repair buffers (``make gate
GATE_NETLIST=build/pnr/results/asap7/bvr_top/base/6_final.v
GATE_BUILD=build/gate_layout``), with the same figures as above.
There ``soft_start_step`` took 1,243 CPU seconds against 33 on the
synthesis netlist, and ``reset_x`` 105. We have not analysed the
slowdown. The netlist of a layout of the present RTL has not been run.

Formal proofs
-------------

``make formal`` runs SymbiYosys on each entry of ``FORMAL_PROOFS`` in the
Makefile, up to ``FORMAL_JOBS`` at once (2 by default). An entry is a
``.sby`` file in ``dv/formal``, or ``file.task`` for one task of it. Each
proof reads the unit and its property module with ``read_slang -D
SYNTHESIS -D FORMAL``, so the unit's own simulation assertions are left
out and the property module's immediate assertions and assumptions are
read. Every proof runs in ``build/formal/<entry>/`` with its log in
``build/formal/<entry>.log``. The target fails when any proof fails,
ends undecided or cannot run. The properties and their assumptions are
listed in the verification plan.

Every proof uses ``smtbmc`` with Yices. An unbounded proof is by
k-induction (``mode prove``), where the depth is the induction length k,
and the base case is checked to the same depth. The detector sum is
bounded (``mode bmc``) and holds only to its depth. k-induction with a
lemma that equates the moving sum to the sum of its window compares two
adder trees of different order, which neither Yices, Bitwuzla nor ABC PDR
decides within five minutes, so the sum is checked bounded. At 40 steps and samples
6 clocks apart the check covers about six samples through the sum stage,
so a full window of eight is left to the unit tests.

The table gives the ``make formal`` step of the last ``make ci`` (two
proofs at a time, beside the simulations), with the elapsed time that
SymbiYosys reports for each proof.

.. list-table::
   :header-rows: 1
   :widths: 28 22 18 14 18

   * - Entry
     - Unit
     - Kind
     - Depth
     - Wall clock
   * - ``i2c_filter``
     - ``bvr_i2c_filter``
     - k-induction
     - 26
     - below 1 s
   * - ``i2c_target``
     - ``bvr_i2c_target``
     - k-induction
     - 30
     - below 1 s
   * - ``regfile``
     - ``bvr_regfile``
     - k-induction
     - 8
     - 1 s
   * - ``dpwm_channel.pulse``
     - ``bvr_dpwm_channel``
     - k-induction
     - 4
     - below 1 s
   * - ``dpwm_channel.cycle``
     - ``bvr_dpwm_channel``
     - k-induction
     - 8
     - 1 s
   * - ``fast_seq``
     - ``bvr_fast_seq``
     - k-induction
     - 4
     - below 1 s
   * - ``phase_mgr``
     - ``bvr_phase_mgr``
     - k-induction
     - 3
     - 1 s
   * - ``compensator``
     - ``bvr_compensator``
     - k-induction
     - 12
     - 4 s
   * - ``step_detector.sum``
     - ``bvr_step_detector``
     - bounded
     - 40
     - 8 s
   * - ``step_detector.range``
     - ``bvr_step_detector``
     - k-induction
     - 8
     - 1 s

Some wide products are replaced by free values (Yosys ``cutpoint``) to
keep multipliers out of the solver. A free value of the full width covers
every value the product can take, so a proof with it also holds for the
real product. This is done for the five stage-1 products of the
compensator, the two sizing products of the fast-response sequencer and
the stage-3 sample of the detector.

Lint waivers
------------

There is no ``rtl/bvr.vlt``, since no waiver is needed outside the RTL
files. Every module carries one inline waiver,
``/* verilator lint_off SYNCASYNCNET */`` on its ``rst_ni`` port. The
assertion macros read ``rst_ni`` in ``disable iff``, and Verilator takes
that for a synchronous use of an asynchronous reset. The reset is used
correctly in the logic.
