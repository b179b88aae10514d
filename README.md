# Fornjot-CPR

Fornjot-CPR is a memory-side checkpoint and rollback engine in SystemVerilog.
It sits between a shared L2 cache and the DRAM controller of a spacecraft SoC.
Before the first write to a protected 64-byte line in each undo interval lands,
the engine logs the old line as a CRC-checked record in a DRAM ring. A rollback
replays the ring backwards, checking every record, and returns the protected
regions to the start of a chosen interval.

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
| AXI4 128-bit L2 slave, 16 writes and 32 reads in flight, hazard ordering | Built |
| First-write filter (2,048 entries) and trie of per-line stamps as second filter | Built |
| Undo log in a DRAM ring, 80-byte records with CRC-32C, 8 retained intervals | Built |
| Quiesce handshake, periodic, software and forced checkpoints | Built |
| Undo rollback with every record checked, error intake with per-class policy | Built |
| APB4 registers, programming checks, error log, counters, interrupts | Built |
| SECDED on internal RAMs with background scrubbing | Built |
| Redo checkpoints to MRAM (copier, free list, committer, consolidator) | Not built |

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file; `rtl/fj_cpr.f` lists the build |
| `dv/` | Testbench, bus-functional models, reference model, tests and runner |
| `doc/` | Interface specification, microarchitecture, design review, verification plan |
| `sw/` | C register header |
| `syn/` | Elaboration script |
| `model/` | Murphi models of the write path and of commit and recovery |

## Use

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make elab` | Yosys (read_slang) elaboration with latch, loop and driver checks |
| `make test` | Unit and top-level tests on Verilator and Icarus; the test command of CI |
| `make model` | Murphi models with rumur (outside CI) |

## Measured results

No figure is claimed until a make target has measured it.

## Known issues

| Issue | Reason |
|---|---|
| Redo path not built | Copier, free-list manager, committer, consolidator and redo recovery are specified but not implemented. The MRAM port is idle. |
