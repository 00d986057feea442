Mutants
=======

The rows of ``dv/mutants.tsv`` are deliberate test bugs. Each row is one
RTL line changed by one operator (old text, new text) and the test that is
expected to catch it. ``scripts/mutants.py draw`` chose the lines once
with shuf across the units, half of them in control logic, and took each
line's change from a fixed list of operators. The table was committed
before any mutant ran. A row leaves the table only if it does not build or
its line is gone, and later draws only add rows.

``make mutants`` applies each row of the units listed in
``dv/mutants_units.txt`` to a copy of ``rtl/`` and checks that the copy
builds (the simulator's lint, slang and the synthesis read of the whole
decoder). It then runs the row's own test in the copy and no other. A
mutant counts as killed when the test fails, including by its cycle
watchdog. The simulator stops a run at its first error, so a mutant that
breaks an assertion is killed within the cycle that shows it. A build error
or a wall-clock time-out (300 seconds a mutant) is never a kill and fails
the run. A survivor needs a new test or a proof of equivalence, and at most
two rows may be waived, each with its reason in the ``note`` column.

Results
-------

The table holds what is left of the first thirty rows, rows drawn for the
encoder, the rate matcher and the decoder, rows 48 to 59, drawn for the
rate recovery, job control and output stage in place of rows whose lines
are gone, and rows 60 to 65, drawn with seed 60 for the triplicated DMA
control state in place of rows 14, 20, 21, 23, 27 and 30. Row 64 is not in
the table, because its line in the grant stage of the DMA delivery is
gone, and no replacement has been drawn for it. Rows 66 and 67 are written
by hand, not drawn, for the count check of the shared FIFO (a wrap bit that
never turns, and a mismatch that does not empty the FIFO), because
``rtl/common`` is in no unit of the draw. They run as the unit ``common``
against ``common_blocks``. The table has 39 rows in 9 of the 11 units of
``dv/mutants_units.txt``, and ``make mutants`` runs all of them. The
result of every row is that of the last ``make mutants`` run of CI, which
the README gives.

Row 56 is the one waiver, with its reason in the table. Row 32 (the
scrubber's wrap compare inverted, so that it reads the last schedule word
over and over) is caught by ``cover_sched_ram_idle``, which checks that the
scrubber reads word 0 again. Row 57 (``valid_o`` of ``mnc_fault_check``
that accepts a descriptor whose Zc alone is valid) is caught by
``invalid``. That test stops at the first memory access after a refused
descriptor, so the mutant fails at the first descriptor that it accepts,
not at the job watchdog.

Equivalent rows
---------------

Four rows survive every test and are proved equivalent to the RTL.

===== ==================== ============================================== ==================
row   module               change                                         make target
===== ==================== ============================================== ==================
16    ``mnc_dma_wr``       a wider slice on a port that keeps the same    mutants-equiv-16
                           low bits
29    ``mnc_ratrec_buf``   a loop turn that writes lane 32 of two packed  mutants-equiv-29
                           arrays of 32 lanes
51    ``mnc_ratrec_fifo``  a widened pointer register                     mutants-equiv-51
59    ``mnc_fault``        the job statistics array widened by two        mutants-equiv-59
                           entries
===== ==================== ============================================== ==================

``make mutants-equiv`` proved all four on commit b92e41d, in 129 s one
after another on a machine with 8 cores loaded by upset campaigns, and
``make mutants-equiv-29`` and ``make mutants-equiv-59`` proved rows 29 and
59 again on commit 4afbf3a, whose rate recovery buffer and job control
differ from b92e41d. The files of rows 16 and 51 are the same in both. Only a
finished proof passes. A run that ends with no answer, or that reaches the
time limit of 1,200 seconds, fails the target.

Rows 16 and 29 are proved with the equivalence passes of Yosys
(``--checker yosys`` of ``scripts/mutants.py equiv``). Both copies are
elaborated by slang with their hierarchy kept. A module whose parameters or
types come from its parent is taken from the parent's elaboration
(``mnc_ratrec_buf`` as instance ``u_buf`` of ``mnc_ratrec``, with the
parent's configuration and entry type). The RAM wrappers (``--cut
mnc_ram_1r1w``) keep only their pins. Their read data become inputs shared
by the two designs, and every other pin, tied ones included, becomes an
output that must be equal. This is sound because the wrapper itself carries
no mutant, which the script checks. Asynchronous resets are made
synchronous in both designs, registers are paired by name and taken to
start equal, and ``equiv_struct``, ``equiv_induct`` and ``equiv_simple``
must prove every pair and every output equal (``equiv_status -assert``).
An output bit that ``equiv_make`` skips as undriven fails the target. The
proof of row 29 is made in the default configuration (ZMax 384) only. As a
check of the method, the same proof was run on a copy of ``mnc_dma_wr``
with the write mask of its buffer tied low and on row 63. Both ended not
proved, each with the changed signal as the only unproven pair. In row 29
a write with an index out of bounds has no effect (IEEE Standard for
SystemVerilog, 7.4.6).

Row 51 is proved with eqy, its widened nets left unmatched.

Row 59 is proved with the mutated module synthesized alone and checked
against the original RTL of the same module by the equivalence checker.
The copy of ``rtl/`` with the mutant comes from the same code as in
``make mutants``. The proof compares the two designs from power-up with
their registers free, so a register of the mutant need not match one of
the original by name, and an original register may power up in whatever
state serves. Its wall clock includes the synthesis of the mutant. The two
added entries are not driven, and the output unit reads only the low
entries, so no test can see a difference.
