Coverage
========

Line and branch coverage of the RTL is measured in Verilator, because the
simulator that runs ``make test`` counts neither. Every testbench named in
``dv/tests.list`` is built once with line coverage and user coverage
(``--coverage-line --coverage-user``), with ``--x-initial unique`` so that
one build serves both the plain tests and the tests with a random start
state. Every test of the list then runs in its build with its own seed and
plusargs, and the data of the tests that pass are merged with
``verilator_coverage``. Only files under ``rtl/`` are counted.

Build
-----

A build has two steps. Verilator translates the testbench into C++
(``COV_VERILATE``), and the makefile that it writes compiles the C++
(``COV_COMPILE``). The testbenches are built one at a time, each with
``JOBS`` jobs in both steps, and the tests start when the last build is
done, so the run never holds more than ``JOBS`` processes.

=================================== =========================================================
setting                             reason
=================================== =========================================================
``--output-split 10000``,           the compile time of a C++ function grows faster than its
``--output-split-cfuncs 1000``      size, so the model is cut into small files and functions
``--output-groups 0``               Verilator otherwise joins the files into one group a job,
                                    which put about 40 MB of C++ into one compiler process
``OPT_FAST=-O1``                    design and testbench code, which the tests run
``OPT_SLOW=-O0``                    constructors and start-up code, which run once
``OPT_GLOBAL=-O1``                  the Verilator runtime library
files over 4 MB                     compiled as start-up code, at ``OPT_SLOW`` with its
(``COV_LARGE_SIZE``)                precompiled header
=================================== =========================================================

The last rule is for the main ``initial`` block of the top-level
testbench. Verilator inlines every task that a test calls into that block,
which becomes one coroutine of about 228,000 lines (17.7 MB of C++), and
neither split option can cut a coroutine. At ``-O0`` it compiles in about
2.5 minutes. The script finds such files by size after the translation and
writes their options into a small makefile that the compile step reads.

A build is kept with ``COV_REUSE=1`` when its commands are unchanged and no
source file (``.sv``, ``.svh``, ``.v``, ``.vh``, ``.f`` and ``.vlt`` under
``rtl/``, ``dv/`` and ``formal/``) is newer than its binary. ``COV_KEEP=1``
adds the data of a run to those of earlier runs in the same folder instead
of starting afresh, so a selection of tests can be added to a complete run.

The coverage build defines ``MNC_TB_NO_FLOP_TABLE``, which leaves the
generated flop table of the upset injector (``dv/tb/mnc_tb_upset_flops.svh``)
out of the top-level testbench. With the table, the Verilator build of that
testbench needed more than the 24 GB of the machine. Without it, RAM upsets
and the named TMR upsets still run, and a flop upset stops the test with
an error. The tests that upset flops therefore run in the simulator only
(``make test``), and the coverage run lists each of them as not run.
``COV_FLOP_TESTS`` in ``mk/coverage.mk`` names them by their ``+test=``
value:

=================== ===================================================
``+test=``          tests of the list
=================== ===================================================
``seu``             ``seu``, the ``upset_*`` tests that run ``+test=seu``
                    on a flop prefix or unit (``upset_stream_pair``,
                    ``upset_flops_dec`` and the others of their kind)
``upset_reach``     ``upset_reach``, which flips every flop of the table
``upset_tmr_all``   ``upset_tmr_all``, which finds the TMR copies in the
                    table
=================== ===================================================

The lines that only these tests reach (recovery from a flop upset outside
the TMR registers) are counted as missed in the figures below.

The requirement is 90 % of the lines and 90 % of the branches of the RTL,
each counted over all units together after the exclusions below. The
figures per unit are given so that the weak units can be found, and they
carry no limit of their own.

Running
-------

``make coverage`` builds, runs, merges and reports, and fails when:

* a testbench does not build, or a test that is not marked ``known`` in
  the list fails or does not print its ``PASS`` line,
* the line or the branch figure of the whole RTL is below 90 %,
* an exclusion rule matches no coverage point in a file that has data,
  unless ``ONLY`` selects part of the list,
* a user cover point (``cover property`` or covergroup bin) is never hit.

``make coverage-report`` reports again from the merged data without
running anything. ``ONLY=name`` selects tests as for ``make test``, and
``JOBS`` sets the number of jobs of a build and the number of tests run at
once. Every build prints its translation time and memory and its compile
time, CPU time and peak memory, and every test its time and CPU time.

=============================== ============================================
file                            contents
=============================== ============================================
``mk/coverage.mk``              the two targets and the Verilator commands
``scripts/coverage.py``         builds, runs, merges and reports
``dv/coverage_exclusions.txt``  exclusion rules, each with its reason
``build/cov/obj/``              one build a testbench, with the logs of its
                                two steps beside it
``build/cov/merged.dat``        the merged data
``build/cov/annotated/``        every source file with its counts, lines
                                below one hit marked with ``%``
``build/cov/log/``              one log a test
=============================== ============================================

Counting
--------

Verilator 5.052 has no branch option of its own. Its line coverage puts a
line point on each block of statements, a branch point on each arm of a
two-way ``if`` and of ``?:``, and a line point on each arm of a ``case``
and of an ``if`` ... ``else if`` chain. The report counts every arm, of
either kind, as a branch. A branch is one arm at one place in the source.
A line is counted once however many points include it, and it is hit
when any of them is. A module built with several parameter sets gives
one set of points each, and a line or branch counts as hit when any set
hit it. Declarations, continuous assignments and port connections carry
no point, so a unit made mostly of ``assign`` statements (``mnc_shift``,
``mnc_top``) has few points. Toggle and expression coverage are not
measured.

Verilator randomizes every variable of the build for a test with a random
start state (``+verilator+rand+reset+2``), where the simulator randomizes
only the module named in the test list. The reset synchronizer then often
starts with its output low, so the units see no falling edge on their reset
and an event-driven simulator clears their flops only at the first rising
clock edge, where the hardware clears them at once. Every concurrent
assertion that is not disabled by the reset then checks the random state
at that edge. The testbench therefore holds the synchronizer's flops high
until it drops the reset, which gives every unit its falling edge.

Verilator 5.052 stops a run at time zero with a null pointer where a
``wait`` reads an automatic variable that a fork shares, because it
evaluates the condition of the wait outside the task, before the task has
run. The three such variables of the top-level tests (in ``test_invalid``,
``test_seu`` and ``test_upset_class``) are therefore declared ``static``.
No two calls of these tasks overlap, so nothing else changes, and
``invalid``, ``upset_class_crc_emit`` and ``upset_dec_block`` passed in the
simulator with the change.

Exclusions
----------

``dv/coverage_exclusions.txt`` holds one rule a line: the kind, a file
pattern, a source pattern and the reason. A ``region`` rule drops an
```ifndef`` block or a function from its first line to its end, and a
``line`` rule drops the lines that match. The rules are matched against
the source, not against line numbers, so they survive edits.

=============================================== =========================================
excluded                                        reason
=============================================== =========================================
```ifndef SYNTHESIS`` blocks in every file      assertions, upset injection hooks and the
                                                checks of the RAM models, none of which
                                                is built into the chip
``coverage()`` in ``mnc_secded_enc``,           constant functions, run for a localparam
``positions()`` in ``mnc_secded_dec``,          during elaboration and never during the
``step_matrix()`` in ``mnc_crc_step``,          simulation
``stream_vals()`` in ``mnc_ratrec``
padding branch of ``lane_full`` and             padding lanes exist only where half of
``lane_dual`` in ``mnc_ratrec_buf``             ``ZMax`` is not a multiple of 32 lanes,
                                                and ``ZMax`` is 384 here
=============================================== =========================================

The SRAM macro mapping (``rtl/common/macros.f`` and the ```ifdef
MNC_SRAM_MACROS`` arms of the RAM wrappers) is not in any simulation build,
so it has no points and is neither counted nor excluded.

Results
-------

The figures below come from ``make coverage JOBS=2 COV_REUSE=1`` with
``TESTS`` set to the lines of ``dv/tests.list`` whose file list is
``dv/tb/tb.f``, ``dv/model/check/tb.f`` or the unit testbenches of
``common``, ``crcattach``, ``dec`` and ``dma`` (143 tests), on a machine
with 8 cores under a load of 30 to 40. The codec, 96-lane and formal
top-level testbenches and the unit testbenches of ``enc``, ``ratmatch``,
``ratrec``, ``sched`` and ``shift`` and ``formal/sim/common.f`` were not in
that run, so ``rtl/enc`` and ``rtl/ratmatch`` have no data in it. 91 tests
passed. Their data give:

======== =============== ======= =============== =======
unit     lines           %       branches        %
======== =============== ======= =============== =======
common   53 of 53        100.0   28 of 29        96.6
crc      622 of 678      91.7    296 of 329      90.0
dec      756 of 770      98.2    305 of 315      96.8
dma      488 of 495      98.6    200 of 204      98.0
fault    643 of 722      89.1    268 of 321      83.5
ratrec   989 of 1037     95.4    418 of 449      93.1
regs     246 of 260      94.6    94 of 102       92.2
sched    511 of 582      87.8    153 of 187      81.8
shift    38 of 38        100.0   22 of 22        100.0
top      18 of 18        100.0   0 of 0          n/a
total    4364 of 4653    93.8    1784 of 1958    91.1
======== =============== ======= =============== =======

Both totals meet the requirement of 90 % over this selection. The fault
and schedule units stay below it on their own, and every user cover point
(14) was hit. The figures were reported with the exclusion of
``stream_vals()`` already pointing at ``mnc_ratrec_engines``, where the
function now is (``make coverage-report``). In the run itself that rule
still named ``mnc_ratrec.sv``, matched nothing and failed the check.

The 12 tests of the codec testbench (``dv/tb/tb_codec.f``) were then run in
their own build and added to these data, with ``make coverage JOBS=2
COV_REUSE=1 COV_KEEP=1`` and ``TESTS`` set to those 12 lines. All 12
passed, and the merged data give:

======== =============== ======= =============== =======
unit     lines           %       branches        %
======== =============== ======= =============== =======
common   53 of 53        100.0   28 of 29        96.6
crc      639 of 678      94.2    303 of 329      92.1
dec      761 of 770      98.8    308 of 315      97.8
dma      491 of 495      99.2    201 of 204      98.5
enc      331 of 363      91.2    153 of 180      85.0
fault    769 of 864      89.0    323 of 379      85.2
ratmatch 478 of 506      94.5    196 of 225      87.1
ratrec   998 of 1037     96.2    424 of 449      94.4
regs     251 of 260      96.5    97 of 102       95.1
sched    531 of 593      89.5    161 of 191      84.3
shift    38 of 38        100.0   22 of 22        100.0
top      18 of 18        100.0   0 of 0          n/a
total    5358 of 5675    94.4    2216 of 2425    91.4
======== =============== ======= =============== =======

Both totals meet the requirement, every exclusion rule matched and every
user cover point was hit, so this second run passed. The ``enc`` and
``ratmatch`` figures come from the codec top-level tests alone, because
their unit testbenches were not run. The files with the lowest figures are
``mnc_fault_dispatch`` (68.0 % of lines, 66.7 % of branches),
``mnc_regs_log``, ``mnc_fault_events``, ``mnc_fault``, ``mnc_sched`` and
``mnc_ratmatch``, and ``build/cov/annotated/`` shows their missed lines.

Every top-level test with a random start state passed in this build (the
``*_random`` tests of ``dv/tb/tb.f``, 32 runs). The stop on the P RAM
read-address assertion at the first clock edge, seen before the testbench
held the reset synchronizer high, did not occur.

The tests of the selection that did not give data:

===================================== ==========================================================
tests                                 reason
===================================== ==========================================================
the 25 tests of ``+test=seu``,        flop upsets, left out by ``COV_FLOP_TESTS``
``upset_reach`` and ``upset_tmr_all``
the 21 ``upset_class_*`` tests,       each stopped at its start, because it names flops of the
``upset_cfg``, ``upset_desc_answer``  generated table, which this build leaves out. They are
and ``upset_regs_tmr``                now in ``COV_FLOP_TESTS`` as well. Two of the class tests
                                      are known failures in the simulator too
``decode_parity_only``                known failure, as in the simulator
``dec@1`` and ``dec@2``               both stop with a null pointer in ``add_layer`` of the
                                      decoder unit testbench (``dv/unit/dec/tb.sv``) when the
                                      directed schedule is built, after about 1,257,000 cycles
                                      with no mismatch. Both pass in the simulator. The cause
                                      is not known
===================================== ==========================================================

Build and run time
------------------

Measured by the script in the same run, or in the run of ``make coverage
ONLY=lift_sizes JOBS=2`` that built the top-level testbench:

============================ =========== ============ =========== ======
build                        translation compile wall compile CPU peak
============================ =========== ============ =========== ======
``dv/tb/tb.f``               140 s       919 s        734 s       2.9 GB
``dv/unit/dec/tb.f``         40 s        893 s        585 s       0.5 GB
``dv/unit/dma/tb.f``         7 s         400 s        211 s       0.3 GB
``dv/unit/crcattach/tb.f``   2 s         79 s         66 s        0.3 GB
``dv/model/check/tb.f``      1 s         43 s         42 s        0.3 GB
``dv/unit/common/tb.f``      1 s         37 s         36 s        0.3 GB
``dv/tb/tb_codec.f``         164 s       844 s        872 s       3.0 GB
============================ =========== ============ =========== ======

Translation of the top-level testbench held 0.7 GB. Its 245 C++ files
(76 MB) compiled at two jobs with a largest compiler process of 2.9 GB,
and its main ``initial`` block alone took about 2.5 minutes at ``-O0``.
The tests took 19.5 CPU minutes in all, between 2 and 50 CPU seconds each
for the top-level tests, and the 12 codec tests another 4.2. Builds and tests of this selection came to about
50 CPU minutes, so coverage does not fit in a few minutes of CPU. Every
further top-level build adds about 15 CPU minutes (17.2 for the codec
testbench).

Known issues
------------

* No complete run of ``make coverage`` over the whole test list exists.
  The figures above leave out the 96-lane and formal top-level testbenches
  and the unit testbenches of ``enc`` (with its chain), ``ratmatch``,
  ``ratrec``, ``sched`` and ``shift`` and ``formal/sim/common.f``.
* ``dec@1`` and ``dec@2`` fail in the coverage build with a null pointer
  in the decoder unit testbench, which the simulator does not show.
* The tests that upset flops of the generated table run in the simulator
  only, so recovery from a flop upset outside the TMR registers is not
  counted.
* Verilator randomizes the whole testbench for a random start state, not
  only the module named in the test list.
