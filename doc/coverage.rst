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
(``COV_LARGE_SIZE``)                precompiled header, and started first
``dv/coverage.vlt``                 no line or branch points in ``dv/``, ``formal/`` and
                                    Verilator's own packages, which the report does not
                                    count. Their cover properties and covergroups are kept
=================================== =========================================================

The rule for large files is for the main ``initial`` block of the
top-level testbench. Verilator inlines every task that a test calls into
that block, which becomes one coroutine of about 640,000 lines (43 MB of
C++ without the testbench's line points, 51 MB with them), and neither
split option can cut a coroutine. At ``-O0`` it compiled in 300 s to
390 s on one core. The script finds such files by size after the
translation, writes their options into a small makefile that the compile
step reads, and names them as the first goals of the compile, so that
they start at once beside the other files instead of last. Verilator
keeps the tasks of a module inlined: its ``no_inline_task`` needs tasks
that touch no module variable, which the tests are not.

``-fno-inline`` is not used. It keeps modules apart instead of flattening
them, and on the codec testbench it cut the C++ from 190 MB to 138 MB,
but the translation took 451 s instead of 129 s and the compile 1052 CPU
seconds instead of 670, because the C++ came in 1360 files instead of
407. ``-O0`` is not used for all files, because the other files compile
on the second core while the large file takes the first, so the wall time
of the compile would stay the same and the tests would run slower.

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

======================== ==============================================
``+test=``               tests of the list
======================== ==============================================
``seu``                  ``seu``, the ``upset_*`` tests that run
                         ``+test=seu`` on a flop prefix or unit
                         (``upset_stream_pair``, ``upset_flops_dec``
                         and the others of their kind)
``upset_reach``          ``upset_reach``, which flips every flop of the
                         table
``upset_tmr_all``        ``upset_tmr_all``, which finds the TMR copies
                         in the table
``upset_class``          the ``upset_class_*`` runs
``upset_cfg``,           the tests of the same name, which flip a named
``upset_desc_answer``,   register of the table
``upset_regs_tmr``,
``upset_log_forward``,
``upset_output_retry``
``codec_seu``            ``codec_upset_flops_encode``
``codec_enc_retry``,     the tests of the same name, which flip a named
``codec_tbin_retry``     register of the encode path
``upset_fifo``,          ``upset_fifo_*``, ``codec_upset_fifo_*``,
``upset_enc_fifo_idle``  ``upset_enc_fifo_idle`` and
                         ``upset_enc_fifo_active``, which flip the count
                         and pointers of the shared FIFO instances
``upset_wout_harq``,     the tests of the same name
``upset_judge_retried``
``upset_dec_shifter``,   the tests of the same name, which flip a
``codec_rm_refill``      register of the decoder's shifter and of the
                         rate matcher's fill stage
======================== ==============================================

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
* a user cover point (``cover property`` or covergroup bin) is never hit
  and no rule of ``dv/coverage_waivers.txt`` names it, or a rule names no
  point.

``make coverage-report`` reports again from the merged data without
running anything. ``ONLY=name`` selects tests as for ``make test``, and
``JOBS`` sets the number of jobs of a build and the number of tests run at
once. Every build prints its translation time and memory and its compile
time, CPU time and peak memory, and every test its time and CPU time,
which is also kept in ``build/cov/log/NAME.cpu``. ``make coverage-rank``
orders the tests of the last run by the lines, branches and user cover
points that each adds to those before it, per CPU second, and prints the
totals that the tests reach in that order. ``make coverage-points`` prints
every user cover point of the last run (a cover property by its
hierarchical name, a covergroup bin as group, coverpoint and bin) with its
count and the tests that hit it, from the data of each test. Both take
``COV_DIR=build/cov-ci`` for the CI step's run.

=============================== ============================================
file                            contents
=============================== ============================================
``mk/coverage.mk``              the targets and the Verilator commands
``scripts/coverage.py``         builds, runs, merges and reports
``dv/coverage_exclusions.txt``  exclusion rules, each with its reason
``dv/coverage_waivers.txt``     user cover points that the CI step may miss,
                                each with its reason
``dv/coverage.vlt``             the files that carry no line points
``build/cov/obj/``              one build a testbench, with the logs of its
                                two steps beside it
``build/cov/merged.dat``        the merged data
``build/cov/annotated/``        every source file with its counts, lines
                                below one hit marked with ``%``
``build/cov/log/``              one log and one CPU time a test
``dv/coverage_ci.list``         the tests of ``make coverage-ci``
=============================== ============================================

CI step
-------

``make coverage-ci`` is the share of coverage that CI runs, in
``build/cov-ci``. It builds the codec testbench (``dv/tb/tb_codec.f``),
which holds every unit of ``rtl/``, and the schedule unit testbench
(``dv/unit/sched/tb.f``), and runs the tests of ``dv/coverage_ci.list``
in them. It fails in the same cases as ``make coverage``, with two
differences. A unit named in ``COV_CI_UNITS`` (every folder of ``rtl/``)
that has no data fails the step. A user cover point that is never hit
fails it only where no rule of ``dv/coverage_waivers.txt`` matches the
point's name, and a rule that matches no point of the run fails it too.
A rule holds a pattern, matched with ``fnmatch`` against the name that
``make coverage-points`` prints, and the reason. ``COV_CI_JOBS`` sets the
jobs of the step, ``JOBS`` by default. CI calls it as ``make coverage-ci
COV_CI_JOBS=2`` on a machine with two cores.

The list was chosen by ``make coverage-rank`` over a run of the 130
top-level tests of ``dv/tests.list`` that can run in this build, each with
the codec testbench's file list (every test of ``dv/tb/tb.f`` and
``dv/tb/tb_codec.f`` except those of ``COV_FLOP_TESTS`` and
``registers_random``). It holds the 34 tests that added a line or a
branch, in that order, after which no test of the run added any. Four of
them start from a random state of ``mnc_top`` and one from a random state
of ``mnc_enc``. Three more tests follow: the schedule RAM tests
(``cover_sched_ram_table``, ``cover_sched_ram_idle`` and
``cover_sched_ram_encode``), which were not in that run and add 18 lines
and 9 branches of the schedule unit. ``sched@2`` of the schedule unit
testbench adds 29 lines and 12 branches of the schedule unit for 29 s of
build and 1 s of test, so it runs in the step too.

The step leaves out:

* the other 90 top-level tests that passed in the ranking run, which
  added no line or branch to the 34 (the whole run took 14.1 CPU minutes
  of tests, the 34 took about 3),
* ``registers``, ``registers_random``, ``invalid``, ``invalid_random`` and
  ``encode_invalid_decode_only``, which expect the decode-only build and
  fail in the codec build,
* the tests of ``COV_FLOP_TESTS``, which flip flops of the table that the
  coverage build leaves out (``upset_dec_shifter`` and ``codec_rm_refill``
  among them),
* the decode-only, 96-lane and formal top-level builds, which hold no
  unit that the codec build lacks,
* every unit testbench except the schedule unit's. The decoder unit
  testbench (``dv/unit/dec/tb.f``) took 16 s to translate and 122 s of
  wall time (241 CPU seconds) to compile at two jobs, and its tests took
  197 s (``dec@1``), 186 s (``dec@2``), 12 s (``dec@paths``) and 68 s
  (``dec@upsets``). Added to the data of the step, all four raise the
  total by 6 lines and 4 branches (0.1 % and 0.2 %), which is not worth
  about six minutes of wall time on two cores. The other unit testbenches
  were not measured in the coverage build.

The figures of the step on the present RTL are in the README's results
table. The measurements below are of earlier RTL and an earlier list of
38 tests, with ``taskset -c 6,7 nice -n 5 make coverage-ci COV_CI_JOBS=2
JOBS=2`` from an empty ``build/cov-ci``, on two cores of a machine with 8
cores that other work loaded to 8 to 20:

=============== =========== ============ =========== ======= ==========
step            translation compile wall compile CPU peak    tests CPU
=============== =========== ============ =========== ======= ==========
codec build     206 s       396 s        590 s       6.9 GB
schedule unit   2 s         27 s         43 s        0.3 GB
38 tests                                                     192 s
=============== =========== ============ =========== ======= ==========

The whole step took 12.2 minutes of wall time and 17.4 CPU minutes, of
which the builds took 10.5 minutes of wall time and the tests about 100 s.
A second run of the same command, from the committed sources, took 13.2
minutes and 18.8 CPU minutes (225 s of translation, 434 s of compile wall
time and 637 CPU seconds for the codec build, 3.4 CPU minutes of tests),
and passed with the same figures.

The compile of the codec testbench takes as long as its largest file,
which compiled in about 390 s on one core while the other core finished
the other files. The same command without ``dv/coverage.vlt`` and
with the large file started in make's own order, over ``smoke`` alone,
took 129 s to translate and 469 s of wall time and 670 CPU seconds to
compile, at a lower load. Under a load of 35 to 95 the translation took
409 s, so the translation time depends on the load of the machine more
than on these settings.

Every test passed, all 7 user cover points of the build were hit, every
exclusion rule matched, and the step passed with:

======== =============== ======= =============== =======
unit     lines           %       branches        %
======== =============== ======= =============== =======
common   63 of 63        100.0   28 of 29        96.6
crc      684 of 716      95.5    319 of 343      93.0
dec      931 of 942      98.8    373 of 380      98.2
dma      516 of 548      94.2    199 of 217      91.7
enc      346 of 374      92.5    165 of 188      87.8
fault    908 of 968      93.8    354 of 394      89.8
ratmatch 510 of 532      95.9    206 of 231      89.2
ratrec   1075 of 1113    96.6    470 of 492      95.5
regs     239 of 253      94.5    94 of 101       93.1
sched    599 of 620      96.6    188 of 204      92.2
shift    50 of 50        100.0   28 of 28        100.0
top      18 of 18        100.0   0 of 0          n/a
total    5939 of 6197    95.8    2424 of 2607    93.0
======== =============== ======= =============== =======

The ranking run over the 130 tests, made in a build with ``-fno-inline``
(see Build) and without the schedule tests above, reached 95.0 % of the
lines and 92.3 % of the branches, which the 34 tests of the list reach
alone.

``dual_fail`` follows the schedule RAM tests, because it reads by
forwarding from the forward register in a BG1 dual-block decode, which no
other test of the list does. That read class is a cover point of the
decoder.
``throughput_store`` comes last, because it is the only test found that
holds a write-back command of job control (``c_wb_held``), in its HARQ
store jobs. It takes about 18 s in the coverage build.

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
run. Because the wait is evaluated at time zero, one such variable stops
every test of the build, not only its own. Such variables of the
top-level tests are therefore declared ``static`` (``abort_cycle`` of
``test_abort_idle_bound`` and ``test_abort_idle_unit`` among them). No two
calls of these tasks overlap, so nothing else changes.

Verilator 5.052 inlines a module's functions and tasks into the block
that calls them. In the decoder unit testbench, built with line points in
the testbench, ``dec@1`` and ``dec@2`` stopped with a null pointer on the
layer handle of the testbench's ``add_layer`` after about 1,440,000
cycles, when the directed schedule is built. Built without
those points, the same code passed. The two functions that build the
directed schedule are therefore static methods of a class in that
testbench (``layer_builder``), which Verilator does not inline. The fault
in Verilator's generated code was not found.

Verilator also requires a type to be declared before a task that uses it,
even across included files, so ``dv/tb/tb.sv`` includes the directed
upset tasks after the upset tests that declare their types.

Verilator 5.052 cannot resolve an enumeration item that is declared inside
a module and named through the hierarchy from the testbench (such as
``u_dut.u_crc.StEmit``). A hierarchical reference to such an item stops
the translation with an internal error (``EnumItemRef can't deref back to
an Enum``) at some source revisions and not at others. The testbenches
therefore compare such a state with a local constant that holds the
item's code, which must be changed with the RTL's enumeration.
``upset_tb_crc`` compares the CRC unit's state with the code of
``StEmit``, and the schedule unit testbench the loader's state with the
codes of ``StHeadData`` and ``StBody``.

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
MNC_SRAM_MACROS`` arms of the RAM wrappers) is not in the coverage build,
so it has no points and is neither counted nor excluded. The tests of the
macro builds run in the simulator only.

Results
-------

The figures below come from the one run of ``make coverage`` over
``dv/tests.list``, on earlier RTL, which had 5876 lines and 2476 branches
to count. It was run as three calls into one folder with ``JOBS=3``
under ``nice`` on a machine with 8 cores under a load of 30 to 60. The
first call took the lines whose file list is ``dv/tb/tb.f``. The second
took the codec testbench's lines together with the ``cover_*`` tests,
which it ran in the codec build, and the third the unit testbenches, the
model check and ``formal/sim/common.f`` (``TESTS`` set to each selection,
``COV_KEEP=1 COV_REUSE=1`` after the first). The codec build was made by
a call that was stopped after it, and the second call kept it. The last
call merged the data of all of them:

======== =============== ======= =============== =======
unit     lines           %       branches        %
======== =============== ======= =============== =======
common   56 of 56        100.0   28 of 29        96.6
crc      673 of 709      94.9    312 of 336      92.9
dec      801 of 814      98.4    318 of 327      97.2
dma      517 of 528      97.9    205 of 213      96.2
enc      346 of 366      94.5    162 of 180      90.0
fault    810 of 897      90.3    335 of 386      86.8
ratmatch 516 of 522      98.9    222 of 228      97.4
ratrec   1021 of 1045    97.7    435 of 451      96.5
regs     253 of 262      96.6    97 of 102       95.1
sched    560 of 618      90.6    168 of 200      84.0
shift    41 of 41        100.0   24 of 24        100.0
top      18 of 18        100.0   0 of 0          n/a
total    5612 of 5876    95.5    2306 of 2476    93.1
======== =============== ======= =============== =======

Both totals meet the requirement of 90 %, every exclusion rule matched,
and every user cover point of ``rtl/`` was hit. The one cover point that
was not hit belongs to a checker of ``formal/`` and is not required. The
run still failed, because of the tests in the table below. The same data
without the seven ``cover_*`` tests give 88.9 % and 85.2 % for job
control and 89.0 % and 82.0 % for the schedule unit (``make
coverage-report`` over the data without them).

The tests of the list that gave no data:

======================================= ===========================================================
tests                                   reason
======================================= ===========================================================
the tests of ``COV_FLOP_TESTS``         flop upsets, left out by the build (see Build)
``upset_log_forward``,                  stopped at their start because they flip a named register of
``upset_output_retry``,                 the flop table. They are in ``COV_FLOP_TESTS`` of the
``codec_enc_retry``,                    present list
``codec_tbin_retry``
``sched@1``, ``sched@2``                the schedule unit testbench was not built, because of the
                                        enumeration fault of Verilator (see Counting)
``cover_sched_bg2_ranges``              failed, as it did in the simulator on that RTL, whose
                                        schedule load did not check the ranges of each base graph
the 96-lane and formal top-level        not run for lack of time, because each of the three builds
testbenches (``dv/tb/tb_zmax96.f``,     takes about 20 minutes under this load. The 96-lane build has
``formal/sim/top.f``) and the decoder   the RTL of the decode-only build at another ``ZMax``
unit testbench (``dv/unit/dec/tb.f``)
======================================= ===========================================================

Lines that no test reaches
^^^^^^^^^^^^^^^^^^^^^^^^^^

Job control and the schedule unit stay below 90 % of their branches. The
lines that they miss in this run fall into the groups below. Those marked
flop are reached only by a flop upset, which this build cannot inject, and
the tests named run them in the simulator. Those marked RAM are reached by
an uncorrectable word in a RAM that the injector of this build can flip.
Those marked ports are reachable from the ports, and those marked none
are not reached by any input, for the reason given.

================================================ ====== ===========================================
lines                                            kind   how they are reached
================================================ ====== ===========================================
``mnc_fault_dispatch``: the second sample after  flop   ``upset_cfg``
a configuration parity error (``DispHold``)
``mnc_fault_events``: ``load_done`` and          RAM    ``cover_channel_retry``, which was not in
``wb_done`` RETRY past the retry limit,                 the run above
``dec_done`` RETRY of kind ECC_UNCORR (reload,
and the fault of a job with HARQ_STORE)
``mnc_fault_events``: verdict RETRY              RAM    ``cover_hd_retry`` and
                                                        ``error_count_halves_double``, which were
                                                        not in the run above
``mnc_fault_events``: verdict FATAL              none   the output stage sends a verdict with
                                                        status OK or RETRY only, so only an upset
                                                        of the verdict reaches it
``mnc_fault_events``: ``unload_done`` RETRY      flop   ``upset_output_retry``
``mnc_fault_enc``: RETRY and FATAL of            flop   ``codec_enc_retry``, ``codec_tbin_retry``,
``tbin_done``, ``enc_done`` and ``rm_done``             ``ratmatch@upset_state`` (unit)
``mnc_fault``: withdrawal at an abort of a       ports  ``cover_withdraw_decode``,
command that is presented but not accepted, and         ``cover_withdraw_unload`` and
of a pending commit                                     ``cover_withdraw_load``
``mnc_fault``: an unload-stage trip while the    ports  ``cover_unload_encode`` (an encode job as
oldest job is not a running decode job                  the oldest job) and
                                                        ``cover_withdraw_unload`` (a faulted job as
                                                        the oldest job)
``mnc_fault``: the bodies of the functions that  none   their call is reached in every trip. The
find the block a trip charges and its log entry         cause of the missing count was not found
``mnc_sched``: the scrubber's forced grant       flop   an upset of the scrubber's timer. The
                                                        decoder's stream reads at most one word per
                                                        pair of edges that the decoder takes, one
                                                        edge a cycle, so the port is free within
                                                        every few cycles and the scrubber's early
                                                        request is granted first. The encoder's
                                                        stream yields to that request
``mnc_sched``: read-word parity, lockstep,       flop   ``upset_sched_word``, ``upset_stream_pair``,
list parity and masked TMR events                       ``upset_sched_state``
``mnc_sched_stream``: list parity and error      flop   ``upset_stream_pair``
edges, and an extension column past the table
``mnc_sched_load``: a staged word or input beat  flop   ``upset_sched_state``
with a parity error and the second pass, and a
header stream without its last flag
``mnc_sched_skid``: the spare entry of the       flop   an upset of the register's state. The
loader's input register                                 loader takes a beat in every cycle of its
                                                        header and body states, and beats arrive
                                                        only in those states, so the main entry is
                                                        never held while a second beat arrives
================================================ ====== ===========================================

No exclusion is made for these lines, so the figures above count them
as missed. The kinds of the rows of the schedule unit were found by
reading the RTL, not by a test.

The data of ``cover_channel_retry`` from ``make coverage-ci COV_CI_LIST``
set to its line alone, merged with the data of that run by
``verilator_coverage`` and reported by ``make coverage-report``, give
90.9 % of the lines and 87.3 % of the branches of job control and 95.7 %
and 93.3 % in total. Which of the rows above the other job-control tests
named in the table reach was found by reading the RTL and the tests, and
has not been checked in coverage data.

Build and run time
------------------

Measured by the script in the run above:

============================ =========== ============ =========== ======
build                        translation compile wall compile CPU peak
============================ =========== ============ =========== ======
``dv/tb/tb.f``               142 s       765 s        760 s       3.8 GB
``dv/tb/tb_codec.f``         311 s       850 s        867 s       4.9 GB
unit testbenches, model      60 s        788 s        920 s       0.4 GB
check and formal/sim/common
============================ =========== ============ =========== ======

The tests took 19.1 CPU minutes: 10.4 for the decode-only top-level tests,
6.1 for the codec testbench's tests and the ``cover_*`` tests in the codec
build, and 2.6 for the unit testbenches. With the builds the run came to
about 70 CPU minutes. The codec build's translation held 1.3 GB and took
about 290 CPU seconds on three threads.

The CI step is measured under CI step above.

Known issues
------------

* No run of ``make coverage`` over the whole test list has passed, and
  the figures under Results are of earlier RTL.
* The tests that upset flops of the generated table run in the simulator
  only, so recovery from a flop upset outside the TMR registers is not
  counted.
* The testbenches compare two internal states with local codes of their
  enumeration items (see Counting). A change of the order of those
  enumerations in the RTL must be made in the testbenches too, or the
  tests that wait for the state stop at their watchdog.
* Verilator joins the cover properties of the copies of a generate loop
  into one point (``g_cover_mode[*]``), so the copies are not told apart.
* Verilator randomizes the whole testbench for a random start state, not
  only the module named in the test list.

Branches that CI does not reach
-------------------------------

The tables below give, per unit, the branches of job control, of the
schedule unit and of the encoder that ``make coverage-ci`` left missed on
earlier RTL with an earlier list, and why. They have not been checked
against the present list (results table). The kinds are:

* flop: only a flop upset reaches the branch, and the coverage build
  cannot inject one (see Build),
* none: no input reaches the branch, found by reading the RTL,
* window: the ports reach the branch only in a window of a cycle or a
  few, which no test aims at,
* tool: a test runs the branch, but Verilator counts no hit for it.

The branches of kind none are dead code as far as the ports go, and each
is a case for the designers.

The tests below were written for these branches. They run in both
lists, and the CPU times are those of the coverage build:

======================= ============================================================ =======
test                    what it checks                                               CPU
======================= ============================================================ =======
``cover_enc_sched``     every BG1 edge word made uncorrectable once an encode pass   2.9 s
                        streams: the job ends OK with the py3gpp stream, a retry,
                        an ENC/SCHED_ERR entry and a reloaded image, and a decode
                        job runs after it (codec build)
``cover_dec_channel``   the slot named by the decode command made uncorrectable      3.9 s
                        before the decoder reads it: one retry and a record equal
                        to the model, then a HARQ_STORE job with late write
                        responses faults with HARQ_INCOMPLETE 0
``cover_dual_sizes``    dual-block jobs whose pairs take E0 twice, E0 and E1, and    3.5 s
                        E1 twice: records and output equal to the model
``cover_enc_rams``      the CRC attach buffer, the encoder's column buffers and the  4.1 s
                        rate matcher's banks kept uncorrectable in turn: each
                        encode job faults and halts, split bits give CORRECTED 255
                        with the right stream, and clean jobs follow (codec build)
``cover_load_trip``     reads 4,000 cycles late against WDOG_LIMIT 3,000 while block 18.6 s
                        0 decodes 30 iterations: a RATREC/WATCHDOG entry for block
                        1 and a record equal to the model apart from its retries
======================= ============================================================ =======

``make coverage-ci COV_CI_JOBS=2`` with these tests in a list of 37,
held to two cores that other work shared, built the codec testbench in
42.3 minutes of wall time (928 s of translation, 1609 s of compile wall
time, 20.5 CPU minutes), ran its 37 tests in 4.0 CPU minutes, all
passing, and reported 95.8 % of the lines and 93.0 % of the branches.
Without the five tests, in a build made the same way, the other 32 tests
gave:

======== ================== ==================
unit     without the five   with them
======== ================== ==================
enc      159 of 188, 84.6   172 of 188, 91.5
fault    351 of 394, 89.1   363 of 394, 92.1
ratmatch 206 of 231, 89.2   209 of 231, 90.5
sched    172 of 204, 84.3   172 of 204, 84.3
total    2391 of 2607, 91.7 2424 of 2607, 93.0
======== ================== ==================

The figures without them come from a build with two local testbench
changes (a state compared by its code instead of ``StEmit``, and
``abort_cycle`` declared ``static`` in both idle bound tests), which the
committed testbench makes in its own way. On the same build
(``COV_REUSE=1``) with the three rounds of ``cover_sched_ram`` and
``harq_order`` added to the list, the step gave 95.9 % and 93.1 %, with
the schedule unit at 176 of 204 branches (86.3 %). ``harq_order`` adds
no branch and is not in the list.

Job control:

=========================================== ====== ==============================================
branch                                      kind   reason
=========================================== ====== ==============================================
``mnc_fault`` 254 to 269, every arm of      tool   both are called on every trip, and
``trip_waiting`` and ``trip_log``                  ``cover_load_trip`` trips the load stage in
                                                   both slots and the decode stage, but the
                                                   function bodies count no hit
``mnc_fault`` 536, unload trip with no      window the unload timer counts only while a running
running decode job                                 decode job has unload work, or in the cycle
                                                   after an abort starts and before its commands
                                                   are withdrawn
``mnc_fault`` 567, masked upset in a cycle  flop   a TMR mismatch
with a job log entry
``mnc_fault`` 609, abort age at its limit   none   the age saturates after 2^25 - 1 cycles of
                                                   an abort, far beyond any test
``mnc_fault`` 615 and 624, withdrawal of a  ports  not reached by ``cover_withdraw_wb`` and
presented write-back and of an accepted            ``cover_withdraw_unload``, whose faults come
unload without verdict                             when no such command waits. No test aims
                                                   at them
``mnc_fault_dispatch`` 83, no answer to a   none   a descriptor is requested only while a queue
descriptor request                                 holds one, and only dispatch pops it
``mnc_fault_dispatch`` 89, 97, 98, 107,     none   ``cfg_ok`` is tied high by this block's
``cfg_ok`` low and the default state               register unit, and the default arm needs a
                                                   state code outside the enumeration
``mnc_fault_enc`` 214, ``tbin_done`` RETRY  none   the CRC attach stage reports a bus error only
of kind SLVERR                                     with StageFatal
``mnc_fault_enc`` 253, ``rm_done`` RETRY    flop   the rate matcher's self-check of its voted
of another kind than SLVERR                        state (``ratmatch@upset_state``)
``mnc_fault_events`` 314, ``dec_done``      none   the decoder sends status OK or RETRY only
FATAL
``mnc_fault_events`` 344, verdict FATAL     none   the CRC unit sends verdicts with status OK or
                                                   RETRY only
``mnc_fault_events`` 394 and 397, an        none   a hard-decision buffer stays with its block,
``unload_done`` whose buffer belongs to            and the block's emit count stays above zero,
another job or with no emit pending                from the final commit to the ``unload_done``
``mnc_fault_events`` 405 and 411,           flop   the output stage repeats a block only after
``unload_done`` RETRY                              a parity or self-check error of its FIFO or
                                                   voted state (``upset_output_retry``,
                                                   ``upset_fifo_crc_out``)
``mnc_fault_issue`` 284, write-back held    ports  the write-back region of a later job must
behind an earlier combining job                    overlap a block of an earlier combining job
                                                   that still holds a slot. ``harq_order``, run
                                                   in the codec build for it, did not reach it
``mnc_fault_issue`` 329, both slots         ports  a HARQ_STORE job whose committed blocks wait
committed and waiting for write-back               in both slots for slow write responses. No test
                                                   aims at it
``mnc_fault_stats`` 91, saturated           none   254 blocks of 63 iterations (16,002) fit in
TOTAL_ITER                                         its 16 bits
=========================================== ====== ==============================================

Schedule unit:

=========================================== ====== ==============================================
branch                                      kind   reason
=========================================== ====== ==============================================
``mnc_sched`` 349, forced scrub grant       flop   an upset of the scrubber's timer. The
                                                   decoder's stream leaves the port free within
                                                   every few cycles, and the encoder's stream
                                                   yields to the scrubber's early request
``mnc_sched`` 520, scrub timer at its limit flop   the forced grant clears the timer at 48, so
                                                   it reaches 63 only by an upset
``mnc_sched`` 612 to 637, read-word parity, flop   ``upset_sched_word``, ``upset_stream_pair``,
lockstep, list parity and masked TMR events        ``upset_sched_state``
``mnc_sched_load`` 283, 308, 310, 335, 367, flop   ``upset_sched_state``
staged word or input beat parity, a header
stream without its last flag, second pass
``mnc_sched_load`` 300 and 326, image       none   the schedule client never has more than one
request not accepted at once                       request in the DMA's two-entry queue
``mnc_sched_lockstep`` 172, copies disagree flop   ``upset_stream_pair``
``mnc_sched_skid`` 65, 83, 84, 86, spare    flop   the loader takes a beat in every cycle of its
entry of the input register                        header and body states, and beats arrive only
                                                   in those states
``mnc_sched_stream`` 142 and 198, position  none   the lowest set bit of the layer mask is always
past the layer list                                below the list length
``mnc_sched_stream`` 154, extension column  none   the load check refuses such a column, and the
past the table                                     list entry carries parity
``mnc_sched_stream`` 302, 449, 460, 513, a  ports  ``cover_sched_ram`` with ``+place=table``
table read that fails while the list is            (``cover_sched_ram_table``)
built, and the err edge that ends it
``mnc_sched_stream`` 476, a stream that     window the failure must arrive in the one cycle
fails as its first layer starts             flop   between the list build and the first layer,
                                                   or the entry's parity must fail
``mnc_sched_stream`` 487 and 500, mask and  flop   ``upset_stream_pair``
entry parity
=========================================== ====== ==============================================

Encoder (``rtl/enc``):

=========================================== ====== ==============================================
branch                                      kind   reason
=========================================== ====== ==============================================
``mnc_enc`` 269 and 333, a delivery lost in flop   the output stage loses a delivery on a parity
the output stage                            window error of its FIFO or bits (``enc@out_upset``),
``mnc_enc_out`` 178 and 181                        or when a column buffer word turns
                                                   uncorrectable between the core's read and the
                                                   output stage's read of it. In
                                                   ``cover_enc_rams`` the core meets the word
                                                   first
``mnc_enc`` 311 and 312, a marked           flop   the CRC attach stage marks a column on a
information column                                 mismatch of its pack registers
``mnc_enc`` 542 and 543, event kinds of     flop   an output parity error or a masked upset of
parity and TMR                                     the voted registers
``mnc_enc_core`` 420 and 423, parity lost   flop   an upset of the core's parity or check state
and self-check of the core
``mnc_enc_core`` 313, the check pass waits  window a schedule load must be pending in the cycle
for the schedule port                              in which the check pass is presented
``mnc_enc_core`` 324 and ``mnc_enc_out``    ports  every done record of the tests was taken in
211, done record not taken at once                 the cycle it was presented. When job control
                                                   holds one back was not worked out
``mnc_enc_core`` 328, ``mnc_enc_out`` 215,  none   a state code outside the enumeration
default states
=========================================== ====== ==============================================

