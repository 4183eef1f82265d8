# Mutants

The rows of `mutants.tsv` are deliberate test bugs: one-line faults in the RTL, each applied to a copy of the repository and run against the test named in its row. The product is never changed by them.

`draw.py` drew the 30 lines once with `shuf` from a seeded byte stream, half from lines it classes as control logic, and gave each line the first operator of its fixed list that applies. The table was committed before any run. A row leaves it only if it does not build or its line is gone, and a later draw only adds rows.

`make mutants` runs the rows of the units listed in `enabled.txt` (a unit joins once its own tests pass) and fails when a mutant survives, does not build or has lost its line, unless `waived.txt` lists it with a reason. A kill is a failing test: an assertion, a checker mismatch or the testbench's cycle watchdog. A build error or a wall-clock time-out is never a kill.

A row's line number follows its line when code above it moves. Three window rows follow a statement that the parallel delta-queue merge rewrote in place rather than removed, with the same operator applied to the new text: M11 (the pass-end test, now a next-state assignment), M12 (the queue count taken into the room, now counted at the merge) and M19 (the pushed syndrome value, now merged with OR). Each is killed by the test in its row. A later rewrite of the commit stages moved two rows again in the same way: M07 follows the count of distinct targets and own deltas, now a saturating sum of thermometers, with the operator on the index sum in `at_least_merge`, and M12 follows the queue count taken into the room, now the count that each of the five room answers assumes.
