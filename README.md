# Fornjot-CPR

Fornjot-CPR is a memory-side checkpoint and rollback engine in SystemVerilog.
It sits between a shared L2 cache and the DRAM controller of a spacecraft SoC.
Before the first write to a protected 64-byte line in each undo interval lands,
the engine logs the old line as a CRC-checked record in a DRAM ring. A rollback
replays the ring backwards, checking every record, and returns the protected
regions to the start of a chosen interval. The units of the redo path to MRAM
(copier, free-list manager, committer with its node mover and superblock
writer, base apply) are built and tested on their own, but are not yet
connected at the top level, so the MRAM port stays idle in this release.

```
        L2 (AXI4 slave)   hint        APB4      err[15:0]
              |             |           |           |
        +-----v-------------v---+  +----v----+  +---v------+
        | write interceptor     |  | regs,   |  | recovery |
        | hazard CAM, buffers   |  | err log |  | sequencer|
        +--+---------------^----+  +---------+  +----+-----+
           | decisions     | release                 | replay
        +--v-----+  miss +-+-------+  log  +---------+  |
        | filter |------>| trie    |------>| undo-log |  |
        | 512x4  |<-fill-| walker, |       | writer   |  |
        +--------+       | cache   |       +----+-----+  |
                         +----+----+            |        |
        +---------------------v-----------------v--------v--+
        | DRAM master port: arbitration, region guard       |
        +-----------------------------+---------------------+
                                      v  AXI4 to DRAM
        interval scheduler: timers, quiesce handshake, advance
```

## Features

| Feature | State |
|---|---|
| AXI4 128-bit L2 slave, 16 writes and 32 reads in flight, hazard CAM over 60 entries | Built |
| First-write filter (512 sets of 4 ways) and a trie of per-line stamps as second filter | Built |
| Sectored node cache (32 leaf and 64 interior frames), each 16-byte sector with its own CRC-32C | Built |
| Three trie build slots, formatted at start and in the background | Built |
| Undo log in a DRAM ring, 80-byte records with CRC-32C, 8 retained intervals | Built |
| Quiesce handshake, periodic, software and forced checkpoints, redo generations | Built |
| Undo rollback with every record checked, error intake with per-class policy | Built |
| APB4 registers, programming checks, error log, counters, interrupts, C header | Built |
| SECDED on every internal RAM over 4,096 bits, with background scrubbing | Built |
| Region guard on every engine write | Built |
| Trie walker with eight pipelined previous-trie claims, forward lookup in parallel with the current-trie walk, folds and a recoverable lost trie | Built |
| Redo copier, MRAM free-list manager, metadata committer (post-order node copy, superblocks), base apply engine | Built and tested as units; not connected at the top level |
| Consolidator and recovery from MRAM (`CMD.RESTORE`, REDO policy) | Not built |

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file; `rtl/fj_cpr.f` lists every build |
| `dv/` | Testbench, bus-functional models, reference model, tests, unit tests, runner, mutants |
| `doc/` | Interface specification, microarchitecture and unit datasheets, design review, verification plan, models, synthesis |
| `sw/` | C register header |
| `syn/` | Elaboration, synthesis and timing scripts |
| `model/` | Murphi models of the write path and of commit and recovery |

## Use

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full, no-consolidator and undo-only builds |
| `make elab` | Yosys (read_slang) elaboration of each build with latch, loop and driver checks |
| `make test` | Unit and top-level tests on Verilator and Icarus; the test command of CI |
| `make mutants` | The mutant table against each unit's test (deliberate test bugs, applied to copies) |
| `make model` | Murphi models with rumur, outside CI (`apt-get install rumur`) |
| `make synth` | Synthesis and static timing on IHP SG13G2, outside CI |
| `make pnr` | OpenROAD flow on IHP SG13G2 through global placement with repair, unit by unit, outside CI |

CI (`.ci/run`) runs `make lint elab mutants test`.

## Measured results

Every figure below was printed by `make test` at a fixed DRAM latency with
random backpressure off, except where a unit test is named.

| Target | Specification | Measured | Test |
|---|---|---|---|
| Added write latency, line already logged | at most 2 cycles | 2 cycles | `fast_path`, `stream_latency` |
| Logged-write throughput | one line every 4 cycles | 4.00 cycles per line | `fast_path` |
| First writes, sequential lines, DRAM latency 40, 512 lines | one line every 12 cycles | 9.79 in steady state, 10.18 from the first AW | `first_write_seq` |
| First writes, a new page per write, DRAM latency 40, 512 lines | one line every 12 cycles | 12.74 in steady state, 13.12 from the first AW (missed) | `first_write_page` |
| Undo replay, full build | one line every 10 cycles | 5.32 cycles per line | `rollback_basic` |
| Undo replay, undo-only build | one line every 10 cycles | 10.52 cycles per line (missed) | `rollback_basic` (undo-only) |
| Redo copy, 8 claims, DRAM and MRAM latency 40 | one line every 8 cycles | 7.27 to 7.35 cycles per line | unit test `copier` |
| Base apply, MRAM latency 40 | background | 6.1 cycles per line (7.6 with the pointer returns) | unit test `apply` |
| Trie claims, 8 in flight, resident leaf | a claim every 4 to 6 cycles | 3.05 cycles per claim | unit test `trie` |

Cell counts and placed slack per unit are in `doc/synthesis.rst`.

## Known issues

| Issue | Reason |
|---|---|
| Redo cluster not connected at the top level | The copier, free list, committer and base apply pass their unit tests, but when they were connected at the top level several tests failed (a write decision changed while the filter stalled under the full capture, a trie read answered with no read outstanding, a stop while a redo job runs, first writes slowed to 17 cycles per line by the capture). The top level therefore ties the cluster off: the MRAM port is idle, the forwarding window closes at once and no superblock is written. The 21 redo tests in `dv/tests.list` are listed as known-fail for this reason. |
| Consolidator and recovery from MRAM not built | `CMD.RESTORE` returns `NOT_BUILT`, the REDO policy is refused, and a failing record in a full-build rollback stops the rollback with DRAM partly rolled back. |
| First writes on a new page miss the target | 12.74 cycles per line in steady state and 13.12 from the first AW over 512 lines against 12 (`first_write_page`, known-fail). Inside the forwarding window the walker alone needs 8.52 cycles per operation (unit test `trie`). |
| Undo-only replay rate missed | 10.52 cycles per line against 10 after a second attempt (the check pass now reads each page's records in one burst, 5.08 cycles per line alone). Each record is still read twice. |
| Lone hint after start | The first hint after a start takes 544 cycles to its record against the specified bound of 440 at DRAM latency 40 (`hint_bound`, known-fail); hints under load take 57 to 71 cycles. |
| Timing at 96 MHz not closed | Placed figures exist for three units only (`make pnr`); `fj_undo_wr` and `fj_mem_port` have failing paths (see `doc/synthesis.rst`). The CRC-32C step was rewritten as parallel XOR trees after that run and is not yet re-timed. |
| `fj_commit.sv` over the size rule | About 1,000 lines of logic against the house limit of about 600; `fj_trie_walk.sv` is close to it. |
| Coverage and formal targets not built | `make coverage` and `make formal` are not written yet. |
| Mutant survivors and undecided rows | M34 (the copier's return valid set in reset) and M36 (the free list's packer dirty flag set in reset) are open survivors in `dv/mutants/known.tsv`. M26 to M30 run the trie unit test, which fails on the unmutated design (its window-rate check), so their kills decide nothing until that test passes. M02 is waived with an eqy proof. M20 is reported line-gone, because formatting changed the spacing of its line; the table keeps it until a replacement row is drawn. |
| Trie unit test | Fails one check: the walker needs 8.52 cycles per first write inside the forwarding window against its 8-cycle budget (known-fail in `dv/tests.list`). |
| CI time | A clean-clone run of `.ci/run` took 15 minutes on 8 cores (`JOBS` = 8, 80 minutes of processor time). It has not been measured on an idle 2-core machine, where the aim is 10 minutes and the processor time suggests about 40. |
| Icarus and assertions | Icarus does not run the concurrent assertions, and the hint-bound test runs on Verilator only. |
