# Equivalence proofs for surviving mutants

Each `<id>.eqy` file proves that the row of `mutants.tsv` with that id leaves
its module unchanged at the ports. `run.py` runs the proof of every survivor
without a waiver (M02 has a proof and is also waived). The gold design is
read from `rtl`, and the gate design is the same file with the row applied
by `sed` into `/tmp`. Run it from the repository root:

```
eqy -f -d /tmp/eqy_M02 dv/mutants/eqy/M02.eqy
```

## M02

The mutant changes the reset value of `scrub_stale_r` in `fj_ram_1r1w`. The
flag is read only while `scrub_check_r` is high, and `scrub_check_r` is high
only two cycles after a scrub read (through `scrub_load_r`), which loads the
flag. The reset value therefore never reaches a port. The proof uses a small
instance (`DATA_W` = 8, `DEPTH` = 4) so that the array maps to flops. The
logic around the stale flag does not depend on either parameter. The flag and
both stages of its qualifier are excluded from name matching, so the sby
strategy proves the partition that contains them by induction. When
`scrub_load_r` is matched, it becomes a free input of that partition, and
the proof fails on a trace in which the qualifier rises without a scrub read.

A negative control, in which the scrub read loads the flag with 1, fails the
same proof in partitions `wb_pending_r`, `o_scrub_corr` and `o_scrub_uncorr`.

## M58

The mutant changes the reset value of `mram_overlap_r` in `fj_regs_check`.
The flag is read only in `CK_FINAL`, and the sequencer reaches that state
only from `CK_IDLE` through a start, which clears the flag. The reset value
therefore never reaches a port. The flag, the state and the two counters of
the sequencer are excluded from name matching and proved by induction with
the `abc pdr` engine. The combinational nets are excluded too, so that each
partition ends at a register or a port. This gives 18 partitions instead of
1,366 and half the processor time (439 s against 875 s).

A negative control, in which the start no longer clears the flag, fails the
same proof in partition `code_r`.
