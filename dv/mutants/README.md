# Mutants

Each block has its own table of mutants (scu.tsv for the supervisor,
lockstep.tsv for the lockstep checker, foc.tsv for the current controller). The rows are deliberate test bugs.
Each row is one line of the block's RTL with one fault from a fixed list of
operators, drawn once with shuf by `scripts/mutants.py draw --block BLOCK`,
half in control logic and half in the datapath. `make mutants` applies each row whose `ci` column is `yes` to a copy of the
sources and runs its catching test against that copy. A row is killed when its
build succeeds and the test fails. A build error or a wall-clock time-out is
no kill, and so is a pytest error other than a failed test. The old and new
text of a row never change after the draw.

A run finds each row by its old text, which must equal the stripped source
line. Where the text occurs more than once, the occurrence nearest the
recorded line is taken, and a row whose text is gone fails the run. The line
column is only a hint, which `scripts/mutants.py relocate` brings up to date
after an edit has moved the rows.

A survivor gets a test that catches it, named in its `test` column, or is
proved equivalent by the eqy jobs in formal/BLOCK/equiv. A row leaves the table
only if it does not build or its line is gone, and later draws only add rows.
The `waiver` column names the proof of a row proved equivalent, which
`scripts/equiv.sh` reruns under `make mutants`, or gives the reason for a
survivor accepted without a test or a proof, at most two in all.
