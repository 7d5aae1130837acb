Build and verification flow
===========================

Every step is a make target run from the repository root. The commands of the
team's simulator, synthesis tool, router and equivalence checker are kept in
``tools/tools.mk`` and ``tools/synth.sh``, and ``tools/README.rst`` lists their
versions and which tool runs each step. Everything a step writes goes below
``build/`` (``BUILD=dir`` moves it), which is never committed.

Builds
------

The RTL is one flat folder, ``rtl/``, with one module per file and
``rtl/lme_pkg.sv`` read first. The two shipped builds are parameter sets of
``lme_top``, kept in ``rtl/builds.mk``:

========  ====================  ==========  ============  ===============  ==========  ==========  ============
build     file list             ALLOC_MODE  NUM_GATEWAYS  NUM_INSTRUMENTS  NUM_ORDERS  NUM_LEVELS  LADDER_TICKS
========  ====================  ==========  ============  ===============  ==========  ==========  ============
equities  rtl/lme_equities.f    PRICE_TIME  8             512              65536       16384       2048
futures   rtl/lme_futures.f     PRO_RATA    16            128              32768       8192        2048
========  ====================  ==========  ============  ===============  ==========  ==========  ============

ALLOC_MODE is passed by number (0 and 1, as in ``lme_pkg``) because Verilator
takes only literals after ``-G``. Paths in a file list count from the
repository root, and a list may include others with ``-f``.

``rtl/units.mk`` holds two lists kept by the integrator. ``UNIT_TOPS`` names
the units that lint and elab check on their own, each read from
``rtl/lme_pkg.sv``, its own package where it has one (``rtl/<unit>_pkg.sv``)
and its own file, with the modules below it found by file name in ``rtl/``
and ``rtl/macros/``. ``MUTANT_UNITS`` names the units whose
mutants run in CI.

Checks
------

==================  ============================================================  ==========
target              what it runs                                                  in CI
==================  ============================================================  ==========
``lint``            Verilator ``--lint-only -Wall`` and slang on every build      yes
                    and unit top
``elab``            the synthesis tool's lint with chip rules on every build      yes
                    and unit top
``test``            every listed test in the simulator                            yes
``mutants``         the mutant rows of ``MUTANT_UNITS``                           yes
``coverage``        line, branch and cover point coverage in Verilator            yes
``formal``          each ``formal/*.sby`` in SymbiYosys                           yes
``ci``              lint, test, elab, mutants, coverage and formal, with one      yes
                    closing count
``perf``            the lists of ``dv/perf.d``: long runs, target measurements    no
                    and the runs that CI leaves out to keep its processor time
``test-verilator``  the top-level tests of ``dv/verilator_tests`` in Verilator    no
``model``           each ``model/*.m`` in rumur, five minutes each                no
``synth``           both full-size builds at the ASAP7 slow corner                no
``pnr``             layout at reduced size, unit by unit, with equivalence        no
==================  ============================================================  ==========

Every target prints one line a check and closes with ``N passed, N failed``
alone on a line. It exits non-zero when anything failed, and a check that
cannot run (a missing tool, file list or report) counts as failed. The lint
and elab checks count one check for each build or unit top. The builds are
checked only once ``rtl/lme_top.sv`` exists.

Lint
~~~~

Lint fails on any warning that is not waived. Verilator waivers are in
``lint/verilator.vlt`` and slang's options in ``lint/slang.args``, each with
its reason. Present waivers:

=========================================  ==========================================================
waiver                                     reason
=========================================  ==========================================================
all warnings in ``rtl/macros/`` (both)     simulation models of the memory macros, not taped out
UNUSEDPARAM in ``rtl/lme_pkg.sv``          the package serves every unit and one unit uses only part
slang ``useless-cast``                     a width cast in parameterized code is redundant only at
                                           some parameter values
=========================================  ==========================================================

Elaboration
~~~~~~~~~~~

``make elab`` reads each build or unit top in the synthesis tool with chip
rules and refuses latches, combinational loops, and undriven or multiply driven
nets. The macro models in ``rtl/macros/`` are read as trusted files and not
judged.

Tests
-----

``make test`` runs ``scripts/run_tests.py`` on every list in ``dv/tests.d/``.
``TESTS=glob`` selects tests by name (several globs separated by commas),
``GROUPS=name`` selects lists, ``JOBS=n`` sets the parallel runs (default, the
number of cores) and ``SIM=verilator`` changes the simulator. Each test runs in
``build/test/<name>/``, where ``sim.log`` is its log and ``files.f`` its file
list with absolute paths. The runner passes ``+lme_root=<repository root>``, so
that a testbench can find data files.

Every result is written with its wall-clock and processor seconds to
``results.json`` in the output folder (``build/test/`` for ``make test``), and
the summary before the closing count gives the total processor time and the
ten costliest runs. The processor time of a run is the user and system time of
the simulator and of every process it waited for. Under Verilator a compile
counts once, against the test that made it.

List format
~~~~~~~~~~~

Each group of tests has its own list, ``dv/tests.d/<group>.list``, kept by the
writer of those tests. A line holds whitespace-separated fields, and ``#``
starts a comment::

   <test-name> <tb-top-module> <file-list> <seed> [tokens...]

==========================  ==================================================================
token                       meaning
==========================  ==================================================================
``+name``, ``+name=value``  plusarg passed at run time
``-GNAME=value``            parameter of the testbench top, set at compile time
``randinit=module``         that module starts from a random two-state state, drawn from the
                            seed (under Verilator the whole design starts random)
``timeout=seconds``         wall-clock limit, 600 by default
==========================  ==================================================================

A test name is unique across all lists. The file list path counts from the
repository root. A line that cannot be parsed, a duplicate name or a missing
file list counts as a failure.

Pass rule
~~~~~~~~~

A test passes only if the simulator exits with 0, its log holds a line
``TEST PASSED``, and the log holds no ``TEST FAILED``, no error or fatal
message and no assertion failure. Every testbench prints ``TEST PASSED`` or
``TEST FAILED`` and has its own cycle watchdog. A run past its wall-clock
limit is reported as ``TIMEOUT``, and a testbench that does not compile as
``BUILD-ERROR``. Both count as failed.

Under Verilator each distinct testbench top, file list and parameter set is
compiled once into ``build/test/.verilator/`` and the binary is reused for
every seed and plusarg. The compile runs at most ``JOBS`` threads and at most
half the cores, and fails past ``COMPILE_TIMEOUT`` seconds of wall-clock time
(900 by default), which ``make test``, ``make test-verilator`` and ``make
coverage`` take.

``make test-verilator`` runs the top-level tests named in
``dv/verilator_tests`` in Verilator, into ``build/test-verilator/``, under the
same pass rule and known issues. The file holds name patterns, and names every
directed test of the equities and futures builds at the build's own
parameters, the store-full tests at their reduced order count and both model
self-tests. Random and replay runs and the smallest, 16-gateway and largest
points run in the simulator only, because every parameter set is a Verilator
compile of its own. The tests are compiled without optimization, because the
compile takes longer than the directed tests. ``TESTS=glob`` runs the named
tests in Verilator instead of the file's. The target is outside CI.

Known issues
~~~~~~~~~~~~

``dv/known_issues.list`` holds one test name a line with its reason after
``#``. A listed test still runs, and its line reads ``KNOWN`` with the result.
It counts neither as passed nor as failed. The runner names every known issue
that now passes, so that it can be taken off the list.

Mutants
-------

``dv/mutants.tsv`` is the table of deliberate test bugs: one-line faults in the
RTL, each applied to a copy and never to the design. Its columns are:

==========  ==============================================================
column      contents
==========  ==============================================================
id          M and a number, never reused
unit        unit that the fault belongs to
file        RTL file, from the repository root
line        line number when drawn
class       ``control`` or ``data``
operator    operator from the fixed list below
old         the line as drawn, without indentation
new         the line with the fault
test        test that should catch it
status      last recorded outcome (``new`` until run with ``--update``),
            ``equivalent: <proof>`` or ``waived: <reason>``
==========  ==============================================================

New rows are drawn with::

   make mutants-draw UNIT=lme_fifo TEST=common_fifo COUNT=3 SEED=7 FILES=rtl/lme_fifo.sv

which orders the logic lines of the files (declarations, comments, blank lines
and assertions left out) with ``shuf`` and a fixed random source, so a draw
repeats exactly. Each drawn line takes the first operator that applies, from a
place in the list that moves on with every row: invert a condition, swap
``==`` and ``!=``, swap ``<`` and ``<=`` (or ``>`` and ``>=``), swap ``+`` and
``-``, swap ``&`` and ``|``, swap ``&&`` and ``||``, flip a constant 0 or 1,
drop a ``~`` or ``!``, change a reset value, and swap the branches of
``?:``. The class follows the operator and may be corrected by hand. Draws
only append rows.

A draw can be confined to the code of one rule. ``LINES=150-153,385-391``
keeps only the logic lines with those numbers, and ``MATCH=regex`` only those
whose text matches the regular expression, in every file of ``FILES``. The
line is still drawn at random among those left, and its fault still comes
from the list above::

   make mutants-draw UNIT=match TEST=match_random_1 COUNT=1 SEED=3 FILES=rtl/lme_match_head.sv LINES=138-143

``make mutants`` runs the rows of ``MUTANT_UNITS`` (``IDS=M001,M004`` picks
rows). Each row's test first runs on the unchanged tree. Then ``rtl/`` is
copied to ``build/mutants/<id>/rtl``, the rest of the tree is linked beside it,
the line is changed and the test runs there. A mutant that runs past ten times
its clean run (at least a minute) is stopped.

=================  ===========================================================  =======
outcome            meaning                                                      counts
=================  ===========================================================  =======
``killed``         the test failed, or its cycle watchdog fired                 passed
``survived``       the test passed                                              failed
``build-error``    the changed RTL does not compile                             failed
``timeout``        wall-clock limit reached                                     failed
``gone``           the old text is no longer in the file                        failed
``baseline-fail``  the test fails without the mutant                            failed
``proved``         the row's equivalence proof passed                           passed
``unproved``       the proof ended without a pass, or could not start           failed
=================  ===========================================================  =======

When the drawn line has moved, the row still applies if the old text occurs
exactly once in the file. A row leaves the table only when it does not build
or its line is gone.

A survivor gets a new test, which may replace the row's test, or an
equivalence proof. A row whose status is ``equivalent: formal/eqy/<id>.eqy``
is not simulated. Its proof runs instead, from the repository root, as::

   eqy -f -d $(BUILD)/mutants/<id>/eqy formal/eqy/<id>.eqy

and only a pass counts. A proof that fails, cannot start or runs past half an
hour (``--proof-timeout``) counts as failed. Each proof file reads the design
from ``rtl/`` and has its gate script call ``scripts/mutants.py mutate --id
<id> --out build/proofs/<id>/rtl``, which writes the changed file there. At
most two rows may have the status ``waived: <reason>``. They are not run and
are listed as ``WAIVED`` with their reason, and a third waiver fails the run.
``--update`` leaves these two statuses as they are. The survivors, the proofs
and the waivers are described in the mutant survivors document.

Other targets
-------------

``make model`` translates each ``model/*.m`` with rumur, compiles the checker
with ``cc -O2 -mcx16`` and runs it with a five-minute limit.

``make synth`` synthesizes both builds at full size with the ASAP7
slow-corner libraries and the memory macros' libraries and LEFs, under
``syn/lme_top.sdc`` (3125 ps, the libraries' unit), into ``build/synth/``. It
fails when the netlist or a report section is missing or the clock is not
met. ``make pnr`` lays out the units and both builds of ``syn/pnr.mk`` at
reduced sizes, with the units of ``<top>_PNR_KEEP`` kept apart by synthesis.
It proves each synthesized netlist against its RTL one kept unit at a time,
and each routed netlist against the synthesized one, and runs the top-level
smoke test on the netlist of each build. It fails a top on any criterion of
the Implementation document (Layout, Pass criteria), the exit status and
layout estimate of its synthesis, the exit status of the router's flow and
the flow's own final figures among them. ``PNR_TOPS`` chooses the tops,
``EQUIV_JOBS`` and ``EQUIV_UNIT_BUDGET_S`` set the unit proofs run at once
and the wall budget of each, and ``PNR_FLOW_GOAL=cts`` stops the layout
after the clock tree, whose insertion delay it reports. Both need
``FLOW_HOME`` to point at OpenROAD-flow-scripts. The Implementation document
describes both.

Coverage
--------

``make coverage`` runs ``scripts/coverage.py``. The tests named in
``dv/coverage_tests`` are run in Verilator through the test runner, compiled
with ``--coverage-line --coverage-user``, into ``build/coverage/tests/``. The
counts are merged with ``verilator_coverage`` into
``build/coverage/merged.dat``, and an annotated copy of the sources is written
to ``build/coverage/annotated/``. A coverage point is counted once for all
instances of its line, so a line is hit when any instance in any test hits
it. Only ``rtl/*.sv`` is counted, which leaves out the testbench and the macro
models of ``rtl/macros/``. Lines and branches of code that no test elaborates
(a generate branch of parameters that no test uses) carry no coverage point
and are not counted.

``dv/coverage_exclusions`` lists every exclusion, one a line, as a file
pattern, the text of the first and of the last line left out, and the reason
after ``#``. A line without a reason, or one that matches no source line,
fails. ``dv/coverage_points`` names the covergroup coverpoints of the test
plan, whose bins are read from the merged counts because Verilator's
``get_coverage()`` returns 0.

``build/coverage/summary.txt`` holds lines and branches per RTL file and in
total. The target prints one line for each test run, one for the total of
lines, one for the total of branches, one for each cover point and one for
each RTL module that no test reaches. A total below 90%, a cover point bin
never hit, a failed test or a missing data file fails.

Formal
------

``make formal`` runs every ``formal/*.sby`` under a wall-clock limit of half
an hour (``FORMAL_TIMEOUT``, in seconds). Only a result of PASS passes, so a
proof that ends undecided, fails or runs out of time fails. A file in cover
mode passes only when every cover statement is reached. The line of each
check gives its mode and depth, its wall-clock time and the process time that
SymbiYosys reports.

Continuous integration
----------------------

``.ci/run`` runs on a clean clone as root. It installs the Debian packages it
needs, checks that the simulator, the synthesis tool, Verilator,
``verilator_coverage``, slang, SymbiYosys, Yosys with ``yosys-abc`` and
``yosys-smtbmc``, and bitwuzla are on the path (``make check-tools``), and
runs ``make ci``, which runs lint, test, elab, mutants, coverage and formal
even after a failure and sums their counts into one closing line.
