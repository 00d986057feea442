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

The table holds what is left of the first thirty rows, rows drawn for
the encoder, the rate matcher and the decoder, rows 48 to 59, drawn for
the rate recovery, job control and output stage in place of rows whose
lines are gone, and rows 60 to 65, drawn with seed 60 for the triplicated
DMA control state in place of rows 14, 20, 21, 23, 27 and 30. Row 64 is
not in the table, because its line in the grant stage of the DMA delivery
is gone, and no replacement has been drawn for it. Rows 66 and 67 are
written by hand, not drawn, for the count check of the shared FIFO (a
wrap bit that never turns, and a mismatch that does not empty the FIFO),
because ``rtl/common`` is in no unit of the draw. They run
as the unit ``common`` against ``common_blocks``. Row 51 (a
widened pointer register) was proved equivalent with eqy, its widened nets
left unmatched (``make mutants-equiv-51``). Row 16 (a wider slice on a
port that keeps the same low bits) was proved equivalent the same way before
the control state of the write engine was triplicated. On the triplicated
engine neither eqy nor the equivalence checker finished a proof. The checker
found no relation between the registers of the two designs and ended with
no answer. Row 29 adds a loop turn that writes lane 32 of two packed arrays
of 32 lanes in ``mnc_ratrec_buf``. A write with an index out of bounds has
no effect (IEEE Standard for SystemVerilog, 7.4.6). A small module with the
same loop, run with its outer loop reversed so that a write into the next
bank's lane 0 would show, gave the outputs of the original loop in the
simulator, in Verilator, in Yosys through slang, and in synthesis checked
by the equivalence checker. Rows 16 and 29 are now proved equivalent on the
RTL with the equivalence passes of Yosys, as described below.
Row 56 is the one waiver, with its reason in the table. Row 32 (the
scrubber's wrap compare inverted, so that it reads the last schedule word
over and over) is caught by ``cover_sched_ram_idle``, which checks that
the scrubber reads word 0 again. The result of every other row is that of the last
``make mutants`` run of CI.

Row 57 (``valid_o`` of ``mnc_fault_check`` that accepts a descriptor whose
Zc alone is valid) is caught by ``invalid``. That test stops at the first
memory access after a refused descriptor, so the mutant fails at the first
descriptor that it accepts, not at the job watchdog.

Rows 16 and 29 are proved on the RTL with the equivalence passes of Yosys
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
check of the method, the
same proof was run on a copy of ``mnc_dma_wr`` with the write mask of its
buffer tied low and on row 63. Both ended not proved, each with the changed
signal as the only unproven pair.

Row 59 is proved with the mutated module
synthesized alone and checked against the original RTL of the same module
by the equivalence checker (``make mutants-equiv-N`` for row N). The copy
of ``rtl/`` with the mutant comes from the same code as in ``make mutants``.
Only a finished proof passes. A run that ends with no answer, or that
reaches the time limit of 1,200 seconds, fails the target. The proof
compares the two designs from power-up with their registers free, so a
register of the mutant need not match one of the original by name, and an
original register may power up in whatever state serves. Its wall clock
includes the synthesis of the mutant. Row 59 ran on a machine with 8 cores
under a load of about 35, rows 16 and 29 under a load of about 30 to 55.

===== ==================== ============ ============ ============ ==================
row   module               proof        verdict      wall clock   make target
===== ==================== ============ ============ ============ ==================
16    ``mnc_dma_wr``       Yosys        equivalent   0.8 min      mutants-equiv-16
29    ``mnc_ratrec_buf``   Yosys        equivalent   8.1 min      mutants-equiv-29
59    ``mnc_fault``        synthesis    equivalent   16.6 min     mutants-equiv-59
                           and checker
===== ==================== ============ ============ ============ ==================

The table gives the first run of each proof. Before, row 16 ended with no answer from the equivalence checker after
17.9 minutes on the synthesized mutant (80,640 cells), and row 29 was
stopped while the whole mutated rate-recovery unit was still in synthesis
after 10 minutes. The synthesized mutant of row 59 has 49,344 cells.

The RTL of rows 16, 29, 51 and 59 changed after these proofs (the DMA
write engine, the rate-recovery buffer, job control), so all four were run
again on the RTL of this release, and each proved equivalent: row 16 in
19 s, row 29 in 185 s, row 51 in 1 s and row 59 in 297 s, one after
another on a machine with 8 cores under a load of about 30.

Row 59 (the job statistics array of ``mnc_fault`` widened by two entries)
is proved equivalent. The two added entries are not driven, and the output
unit reads only the low entries, so no test can see a difference. The
earlier attempts with eqy on ``mnc_fault`` did not finish, neither with the
module flattened nor with its hierarchy kept.

======================== =============== ======= =============== ========
run                      rows            result  wall clock      CPU
======================== =============== ======= =============== ========
``make mutants JOBS=2``  38 (10 units)   38 of   12.1 min        13.9 min
                                         38
======================== =============== ======= =============== ========

The run was made on earlier RTL, on a machine with 8 cores under a load of
about 30 to 55, so the wall-clock time is that of a heavily shared
machine. The mutant step of ``make ci`` gave 38 passed, 0 failed in 127 s
on cfaef81. Its time in the run of ``make ci`` on 70c56f6 is given in the
known issues.
