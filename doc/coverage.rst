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

The figures below come from ``make coverage`` in a fresh clone on 8 cores,
as CI runs it. The tests with a random start state are left out of this
build, because in Verilator each of them stops at the first clock edge on
the P RAM read-address assertion, which the team's simulator does not
show (see Known issues). The other 52 tests of the list ran, and the whole
target took 564 seconds.

======== =============== ======= =============== =======
unit     lines           %       branches        %
======== =============== ======= =============== =======
common   53 of 53        100.0   28 of 29        96.6
crc      290 of 310      93.5    113 of 128      88.3
dec      528 of 543      97.2    210 of 222      94.6
dma      523 of 528      99.1    203 of 205      99.0
fault    486 of 578      84.1    215 of 270      79.6
ratrec   880 of 908      96.9    355 of 376      94.4
regs     257 of 268      95.9    104 of 111      93.7
sched    431 of 486      88.7    124 of 152      81.6
shift    38 of 38        100.0   22 of 22        100.0
top      18 of 18        100.0   0 of 0          n/a
total    3504 of 3730    93.9    1374 of 1515    90.7
======== =============== ======= =============== =======

Both totals meet the requirement of 90 %. The fault, schedule and CRC
units stay below it on their own. The cover statements of the formal
checkers' simulation copies are reported but not required, and the test
plan's cover points are given there as a list of tests, not as code.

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
