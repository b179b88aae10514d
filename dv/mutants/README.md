# Mutants

The rows of `mutants.tsv` are deliberate test bugs: one-line faults drawn by
`draw.py` with shuf from the lines of each unit listed in `units.txt`, each
fault taken from the script's fixed operator list. A row is applied only to a
temporary copy of the tree by `run.py`, never to the product, and is counted
as killed only when its unit test builds, runs and reports a failure. Lines
that declare generate loops or test the reset are not drawn, because such a
fault either does not build or stops every test at once. Later draws only add
rows. Survivors that are proved equivalent are listed in `waivers.tsv` with
their reason.
