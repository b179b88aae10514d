# Mutants

The rows of `mutants.tsv` are deliberate test bugs: one-line faults drawn by
`draw.py` with shuf from the lines of each unit listed in `units.txt`, each
fault taken from the script's fixed operator list. A row is applied only to a
temporary copy of the tree by `run.py`, never to the product, and is counted
as killed only when its unit test builds, runs and reports a failure. Lines
that declare generate loops or test the reset are not drawn, because such a
fault either does not build or stops every test at once. Later draws only add
rows. A survivor needs a new test or an equivalence proof. The proof of a
row is `eqy/<id>.eqy`, which `run.py` runs on the unmodified tree for every
survivor without a waiver, and the row counts as equivalent only when eqy
reports a pass. At most two survivors are waived, and `waivers.tsv` gives
the reason of each.

A test that fails on the unmutated tree (a `known_fail:` line of
`dv/tests.list` that names the same unit script or top-level test) is first
run once on an unmodified copy as a baseline. Its rows then run every part of
the test, and a row is killed only by a failing check that the baseline does
not show. Cycle numbers, values and log paths are removed before the checks
are compared. A row whose test fails only the baseline's checks is
undecided, because its fault may show only in those checks. `--baseline all`
runs a baseline for every test.

A row may run a part of its unit test when that part is the one that covers
its line: the trie rows run the two Verilator parts of the trie unit test
(the `unit trie` line of the test list), and the commit unit script takes
the names of its tests from `FJ_TESTS`. The trie and walker rows also pass
`+no_window_budget` through `FJ_SIM_ARGS`, which prints the window rate of
the trie testbench without checking it, because the unmutated walker misses
that budget. Their baseline then passes and every other check decides them.

A row's test is usually its unit script. A row whose fault only shows at the
top level runs one top-level test through `dv/run_tests.py` instead, and its
build is the longest, so `run.py` starts such rows first. Every build compiles
its model unoptimized (the trie unit script raises the level to `-Og`) and
copies the Verilator runtime library from a cache in the folder given by
`--build` (`dv/model_compile.py`). `--ids` runs chosen rows, for example
`python3 dv/mutants/run.py --ids M22 -j 1`. Each result line gives the row's
wall time and processor time, and a killed row is followed by its first
failing check. When a unit script prints only that a run failed, that check
is read from the simulator log that the script names, and a failing run
whose log holds no failing check is undecided.
