# Planted faults

`mutants.tsv` lists deliberate test bugs. Each row is one line of RTL, drawn at random by
`dv/scripts/mutants.py draw` (half in control logic), with the one-line fault picked from the script's fixed list of
operators and the test that must catch it. `make mutants` applies each row to a copy of the tree, never to the tree
itself, and runs its test there. A row leaves the table only if it does not build or its line is gone. Later draws
only add rows. A fault that survives gets a new test or a proof that it is equivalent. A row whose test is `eqy` is such a proof:
the script runs eqy on the original and the faulty module and counts the row as caught only when eqy proves the two
equivalent. At most two rows may carry a written waiver.

A row with text in its `known` column survives and is a listed known issue: `make mutants` reports it and does not
run it, so it does not fail CI, until a test catches it or a proof closes.

`make mutants MUTANT_ROWS="2 15"` runs only the rows with those ids, for example after a new test for them.
