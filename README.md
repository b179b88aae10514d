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
| Redo copier, MRAM free-list manager, metadata committer (post-order node copy, superblocks, drain on stop), base apply engine | Built and tested as units; not connected at the top level |
| Restore engine (validate and apply passes from MRAM, choice between the two superblocks) | Built as a unit, which fails part of its unit test; not connected |
| Consolidator, `CMD.RESTORE` and the REDO policy | Not built |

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

CI (`.ci/run`) installs ccache, runs `make lint`, `make elab`, `make test` and
`make mutants` with one compiler cache, and prints the wall and processor time
of each phase.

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
| Redo copy, 8 claims, DRAM and MRAM latency 40 | one line every 8 cycles | 7.27 to 7.34 cycles per line | unit test `copier` |
| Restore apply pass, MRAM and DRAM latency 40 | several MRAM reads outstanding | 6.55 cycles per line (base and trie), 6.63 (trie only) | unit test `restore`, Verilator, seed 1 |
| Base apply, MRAM latency 40 | background | 6.1 cycles per line (7.6 with the pointer returns) | unit test `apply` |
| Trie claims, 8 in flight, resident leaf | a claim every 4 to 6 cycles | 3.05 cycles per claim | unit test `trie` |

Cell counts and placed slack per unit are in `doc/synthesis.rst`.

## Known issues

| Issue | Reason |
|---|---|
| Redo cluster not connected at the top level | The copier, free list, committer and base apply pass their unit tests. When the cluster is connected, the start completes and `redo_base_apply`, `redo_exhaustion`, `redo_cr_src_check` and `redo_cr_mark_base` pass, but the copy runs at 25.94 cycles per line against 8 (`redo_copier_rate`), `redo_cr_ring_room` reports record-count errors, and the other redo tests were not run to their end. The top level therefore ties the cluster off: the MRAM port is idle, the forwarding window closes at once and no superblock is written. The 22 redo tests in `dv/tests.list` are known-fail for this reason. |
| Restore engine unfinished | The engine passes its 25 directed cases and every sampled error injection on Verilator, but one random case finds no recovery point where the testbench model expects one, and the Icarus build of its testbench fails (unit test `restore`, known-fail). It is not connected, so `CMD.RESTORE` returns `NOT_BUILT`, the REDO policy is refused, and a failing record in a full-build rollback stops the rollback with DRAM partly rolled back. |
| Consolidator not built | Builds with `CONSOLIDATOR_EN` = 1 behave as builds without it. |
| Committer stop test | `stop_commit` fails on seed 3 of the committer's unit test: the controller is not idle 50 cycles after the clear that ends a stop (unit test `commit`, known-fail). |
| First writes on a new page miss the target | 12.74 cycles per line in steady state and 13.12 from the first AW over 512 lines against 12 (`first_write_page`, known-fail). |
| Forwarding-window rate of the walker | Inside the forwarding window the walker alone needs 8.97 cycles per first write against its budget of 8 (unit test `trie`, known-fail). Its lookup stage is busy in about 85 % of the cycles, so a lookup of the leaf tag and the level-2 node in one cycle is needed. |
| Undo-only replay rate missed | 10.52 cycles per line against 10 after a second attempt (the check pass reads each page's records in one burst, 5.08 cycles per line alone). Each record is still read twice. |
| Lone hint after start | The first hint after a start takes 544 cycles to its record against the specified bound of 440 at DRAM latency 40 (`hint_bound`, known-fail); hints under load take 57 to 71 cycles. |
| Timing at 96 MHz not closed | Placed figures exist for three units only (`make pnr`). `fj_mem_port` fails by 0.358 ns; a version with registered outputs meets timing but adds a cycle of write latency, so it is not in this release. `fj_undo_wr` failed by 27.5 ns before the CRC-32C step was rewritten as XOR trees and has not been re-timed. See `doc/synthesis.rst`. |
| Files over the size rule | `fj_trie_walk.sv` has about 830 lines of logic and `fj_commit_ctl.sv` about 650, against the house limit of about 600. |
| Coverage and formal targets not built | `make coverage` and `make formal` are not written yet. |
| Undecided mutant rows | M26 to M30 run the trie unit test, which fails on the unmutated design (its window-rate check), so their kills decide nothing until that test passes. M02 survives and is waived with an eqy proof. M20 is reported line-gone, because formatting changed the spacing of its line; the table keeps it until a replacement row is drawn. The other 30 rows are killed (`make mutants`). |
| CI time over the limit on 2 cores | A clean-clone run of `.ci/run` under `taskset -c 0,1` with `JOBS` = 2 took 2,030 s (34 minutes: 1,224 s of tests, 764 s of mutants) against the limit of 30 minutes and the aim of 10. On 8 cores it took 956 s. |
| Icarus and assertions | Icarus does not run the concurrent assertions, and the hint-bound test runs on Verilator only. |
