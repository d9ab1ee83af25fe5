# Planted faults

`mutants.tsv` lists deliberate test bugs. Each row is one line of RTL, drawn at random by
`dv/scripts/mutants.py draw` (half in control logic), with the one-line fault picked from the script's fixed list of
operators and the test that must catch it. `make mutants` applies each row to a copy of the tree, never to the tree
itself, and runs its test there. A row leaves the table only if it does not build or its line is gone. Later draws
only add rows. A fault that survives gets a new test or a proof that it is equivalent. At most two rows may carry a
written waiver.

A row whose test is `equiv` is such a proof. The script elaborates the original module and the faulty copy with
slang and Yosys, without their assertions, and counts the row as caught when the two netlists are the same apart
from source locations. Otherwise it maps both to and-inverter graphs, with undefined values and register start
values set to 0 on both sides, and runs ABC's `dsec`, which proves sequential equivalence from that common start
state. The row counts as caught only when `dsec` reports the two equivalent. A failed or undecided proof counts as
a survivor, and so does a proof that runs past 30 minutes. A difference that would show only from a start state
other than all zeros is not seen. eqy did not finish on modules of this size, so the script does not run it.

A row with text in its `known` column survives and is a listed known issue: `make mutants` reports it and does not
run it, so it does not fail CI, until a test catches it or a proof closes.

`make mutants MUTANT_ROWS="2 15"` runs only the rows with those ids, for example after a new test for them.

## Rows that survived their first tests

| Row | Unit | Outcome |
| --- | --- | --- |
| 15 | `fl_rob` | caught by `test-rob`, whose directed case dispatches with no allocation and expects the dispatch assertion |
| 19 | `fl_cluster` | proved equivalent by `dsec` |
| 46 | `fl_lq_status` | known survivor, equivalent on reading but not proved |
| 57 | `fl_lsu` | caught by `test-lsu`, whose testbench fails a second completion of one micro-op |

Row 49 left the table when the SQ was rebuilt around its per-pipe search, and row 53 when the SQ's drain offers
moved into registers, because their lines are gone. Rows 55 to 60 were drawn in the reworked LSU.
