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
``dv/mutants_units.txt`` to a copy of ``rtl/`` and runs the row's test
there. A mutant counts as killed when the test fails, including by its
cycle watchdog. A build error or a wall-clock time-out is never a kill. A
survivor needs a new test or a proof of equivalence, and at most two rows
may be waived, each with its reason in the ``note`` column.

Results
-------

In the last full run of ``make mutants`` every row of the units listed was
killed by its test, except four. Row 16 (a wider slice on a port that
keeps the same low bits) is proved equivalent by ``make mutants-equiv``.
Row 29 (a loop turn that writes past the end of an array) is equivalent by
the reasoning in its note, but its proof on the whole rate-recovery unit
was still partitioning after 17 minutes and did not finish, so it is
listed as a known issue. Rows 17 and 32 are the two waivers, each with its
reason in the table. Rows that did not build or whose line was gone left
the table, and rows of the same kind were drawn in their place.
