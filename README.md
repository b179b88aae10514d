# Fornjot-CPR

Fornjot-CPR is a memory-side checkpoint and rollback engine in SystemVerilog.
It sits between a shared L2 cache and the DRAM controller of a spacecraft SoC.
Before the first write to a protected 64-byte line in each undo interval lands,
the engine logs the old line as a CRC-checked record in a DRAM ring. A rollback
replays the ring backwards, checking every record, and returns the protected
regions to the start of a chosen interval. The redo path to MRAM is specified
but not built in this release.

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
| Redo checkpoints to MRAM (copier, free list, committer, consolidator, restore) | Not built |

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

CI (`.ci/run`) runs `make lint elab mutants test`.

## Measured results

Every figure below was printed by `make test`, at a fixed DRAM latency with
random backpressure off.

| Target | Specification | Measured | Test |
|---|---|---|---|
| Added write latency, line already logged | at most 2 cycles | 2 cycles | `fast_path` |
| Logged-write throughput | one line every 4 cycles | 4.00 cycles per line | `fast_path` |
| First writes, sequential lines, DRAM latency 40 | one line every 12 cycles | 9.75 cycles per line (10.14 from the first AW) | `first_write_seq` |
| First writes, a new page per write, DRAM latency 40 | one line every 12 cycles | 10.27 cycles per line in steady state (13.42 from the first AW over 64 lines) | `first_write_page` |
| Undo replay, full build | one line every 10 cycles | 5.32 cycles per line | `rollback_basic` |
| Undo replay, undo-only build | one line every 10 cycles | 10.52 cycles per line (missed, see below) | `rollback_basic` (undo-only) |

The Murphi models pass at their documented sizes (`make model`, see
`doc/models.rst`). `make synth` runs, but its timing is not yet usable
(see below).

## Known issues

| Issue | Reason |
|---|---|
| Redo path not built | The copier, free-list manager, committer, consolidator and redo recovery are specified (interface specification, section 10) but not implemented. The MRAM port carries nothing, the forwarding window closes at once, the REDO policy is refused and `CMD.RESTORE` returns `NOT_BUILT`. A failing record in the full build stops the rollback with DRAM partly rolled back and reports the failure, because the redo recovery it escalates to does not exist. |
| Undo-only replay rate missed | The undo-only build reads and checks every record before it writes any line, so two passes share the read channel: 10.52 cycles per line against the specification's 10 (`make test`, `rollback_basic` on the undo-only build, listed as known-fail). The write pass alone runs at 7.1 cycles per line (unit test `recov`). |
| Timing at 96 MHz not established | `make synth` completes on IHP SG13G2 with the SRAM macros, but nets of several thousand loads (reset, the trie cache's request and frame tables) are left unbuffered by the hierarchical synthesis, so its slack figures (WNS -359 ns) describe fan-out, not logic depth. No placement has been run, and `make pnr` does not exist yet. The trie cache's frame tables should be rewritten as packed vectors with decoded enables. |
| Coverage and formal targets not built | `make coverage` and `make formal` are not written yet. |
| Three open mutant survivors | M12 (`o_idle` of the undo-log writer during reset is unspecified), M22 (a one-cycle W delay in a rare buffer state, not checked by any test) and M31 (the replay engine's done flag in reset, which looks equivalent but is not proved) survive their unit tests and are listed in `dv/mutants/known.tsv`. M02 is proved equivalent with eqy and waived. |
| CI time | A clean-clone run of `.ci/run` took about 25 minutes on 8 cores, most of it `make mutants`; on 2 cores `make test` alone took about 30 minutes. The aim is 10 minutes on 2 cores. |
| Icarus and assertions | Icarus does not run the concurrent assertions, so they are checked only in the Verilator runs. |
| Trie claim path | Previous-trie claims are served one at a time and have not been checked against the copier's needs, because the copier is not built. |
