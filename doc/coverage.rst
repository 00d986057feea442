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
``JOBS`` sets the number of tests run at once and the compile jobs of each
build.

=============================== ============================================
file                            contents
=============================== ============================================
``mk/coverage.mk``              the two targets and the Verilator commands
``scripts/coverage.py``         builds, runs, merges and reports
``dv/coverage_exclusions.txt``  exclusion rules, each with its reason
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
only the module named in the test list.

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

The figures below are from a partial run. The complete ``make coverage``
could not finish on the machine it was started on, which other jobs kept
at a load average near 90 on 8 cores, and it was stopped after 24 minutes
with the top-level testbench still compiling. The partial run took the
builds of an earlier pass, made from the RTL before later edits to the
``dec``, ``fault`` and ``ratrec`` units. It holds the 26 top-level tests
without a random start state and the unit tests ``common_blocks``,
``dma@1`` to ``dma@3``, ``ratrec@1``, ``ratrec@2`` and ``model_check``.
It lacks ``dec@1``, ``dec@2``, ``shift@1``, ``shift@2`` and the 24
top-level tests with a random start state, which failed in that build
(see Known issues). The figures must be measured again with
``make coverage`` before they are quoted against the requirement.

======== =============== ======= =============== =======
unit     lines           %       branches        %
======== =============== ======= =============== =======
common   53 of 53        100.0   28 of 29        96.6
crc      288 of 310      92.9    111 of 128      86.7
dec      491 of 514      95.5    190 of 209      90.9
dma      523 of 528      99.1    203 of 205      99.0
fault    343 of 443      77.4    163 of 223      73.1
ratrec   684 of 718      95.3    274 of 294      93.2
regs     247 of 268      92.2    95 of 111       85.6
sched    413 of 486      85.0    119 of 152      78.3
shift    38 of 38        100.0   22 of 22        100.0
top      18 of 18        100.0   0 of 0          n/a
total    3098 of 3376    91.8    1205 of 1373    87.8
======== =============== ======= =============== =======

The line figure meets the requirement and the branch figure does not, so
the check fails. No cover property or covergroup exists in ``rtl/`` or
``dv/`` yet, so ``--coverage-user`` adds no point. The cover points of the
test plan are given there as a list of tests, not as code.

The run time was measured in parts on the shared machine. The build of
the top-level testbench took 4 minutes 15 seconds at a load average near
20, and the unit testbenches 20 to 90 seconds each. The 50 top-level tests
ran 8 at a time in 26 seconds of wall time, 24 of them stopping at the
first clock edge, and the longest (``back_to_back``) took 22 seconds. A decoder unit test had run more than 2
minutes and reached a quarter of its cases when it was stopped, so the two
decoder unit tests set the length of the run. On 8 free cores the whole
target is expected to take 10 to 15 minutes, but that figure was not
measured, and neither was a run on 2 cores.

Least covered areas
-------------------

Most of what is missed is error handling that only a fault reaches.
The files below were below 90 % in the partial run, with the paths that
a test must take to reach their missed lines.

============================ ======= ======== ==========================================
file                         lines   branches missed paths
============================ ======= ======== ==========================================
``mnc_sched.sv``             70.8    70.7     ECC repair write-back, forced scrub,
                                              uncorrectable and corrected schedule
                                              words, stream parity error, TMR mismatch
                                              of the held geometry
``mnc_fault.sv``             76.1    72.5     descriptor lost, stage retries from load,
                                              decode and unload, retry limit exceeded,
                                              re-decode of a converged block whose CRC
                                              fails, unload watchdog trip, abort of a
                                              job with stages in flight
``mnc_regs_log.sv``          80.0    75.0     log write with clear, read that collides
                                              with a write
``mnc_sched_stream.sv``      89.3    77.0     parity error while streaming, hold state,
                                              default arm of the stream state machine
``mnc_fault_check.sv``       90.0    80.0     E checks for Qm of 1 and 8
``mnc_crc.sv``               91.6    83.2     abort in the check, verdict and commit
                                              states, commit with discard, fatal ECC
                                              drain, default arm of the block state
``mnc_dec_ctl.sv``           90.5    84.9     fault and abort arms of the sequencer
``mnc_sched_load.sv``        90.9    85.4     malformed image (short header, missing
                                              ``last``, bus error)
``mnc_regs.sv``              92.0    85.7     configuration register parity error and
                                              its log entry, readback of the ECC and TMR
                                              counters
============================ ======= ======== ==========================================

The default arms of the state machines in ``mnc_crc`` and
``mnc_ratrec_stream`` are reached only from an unused state encoding, so
they need an upset in a control register. They are counted, not excluded,
because they are the recovery path of the design. ``mnc_dma_rd`` misses
only the read that is dropped after its retry, and ``mnc_ram_1rw`` the
write with a partial bit mask.

``build/cov/annotated/`` shows every missed line in the source, and the
report of ``make coverage`` lists the files, lines and branches missed.

Known issues
------------

* The 24 top-level tests with a random start state failed in Verilator at
  the first clock edge, where the simulator passes them. The assertion
  ``a_wr_addr`` of ``mnc_ram_1r1w`` (instance ``u_crc.u_hd_buf.u_ram``)
  fired on the random write enable and address of ``mnc_crc_hd_buf``,
  because the testbench then dropped its reset on the same edge as the
  first rising clock edge and the RAM assertions have no reset to disable
  them. The testbench has since started its clock two time units later.
  That change was not in the failing build and has not been run in
  Verilator.
* The unit tests ``dec@1``, ``dec@2``, ``shift@1`` and ``shift@2`` were
  not run in the coverage build, so the ``dec`` and ``shift`` figures come
  from the top-level tests alone.
* Verilator randomizes the whole testbench for a random start state, not
  only the module named in the test list.
* The rule for the padding branch of ``mnc_ratrec_buf`` matched nothing in
  the partial run, because the file changed after that build. It must
  match in a complete run, or the check fails.
