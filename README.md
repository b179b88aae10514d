# Fornjot-CPR

Fornjot-CPR is a memory-side checkpoint and rollback engine in SystemVerilog.
It sits between a shared L2 cache and the DRAM controller of a spacecraft SoC.
Before the first write to a protected 64-byte line in each undo interval lands,
the engine logs the old line as a CRC-checked record in a DRAM ring. A rollback
replays the ring backwards, checking every record, and returns the protected
regions to the start of a chosen interval. Every redo interval the lines
modified in it are copied to MRAM, first by forwarding old lines as they are
logged and then by the redo copier, and a committer writes the trie of their
metadata and a superblock after them. A restore rebuilds the protected regions
from the base image and the chain of tries in MRAM. The whole redo cluster is
connected at the top level in this release, but several of its top-level tests
still fail (see the known issues).

```
        L2 (AXI4 slave)   hint        APB4      err[15:0]
              |             |           |           |
        +-----v-------------v---+  +----v----+  +---v------+
        | write interceptor     |  | regs,   |  | recovery |
        | hazard CAM, buffers   |  | err log |  | sequencer|
        +--+---------------^----+  +---------+  +----+-----+
           | decisions     | release                 | replay, restore
        +--v-----+  miss +-+-------+  log  +----------+ |
        | filter |------>| trie    |------>| undo-log | |
        | 512x4  |<-fill-| walker, |       | writer   | |
        +--------+       | cache   |       +--+----+--+ |
                         +--+---^--+          |    |    |
                            |   | claims      |    | forwards
                            |   |        +----|----v----v---------+
                            |   +--------+ redo cluster: copier,  |
                            |            | committer, free list,  +--> AXI4 to MRAM
                            |            | consolidator, apply,   |
                            |            | restore, MRAM port     |
                            |            +--+---------------------+
        +-------------------v---------------v-----v---------------+
        | DRAM master port: write path first, background after,  |
        | region guard on every engine write                     |
        +---------------------------+-----------------------------+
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
| Undo log in a DRAM ring, 80-byte records with CRC-32C, 8 retained intervals, old-line read issued at the filter miss | Built |
| Quiesce handshake, periodic, software and forced checkpoints, redo generations | Built |
| Undo rollback with every record checked, error intake with per-class policy | Built |
| APB4 registers, programming checks, error log, counters, interrupts, C header | Built |
| SECDED on every internal RAM over 4,096 bits, with background scrubbing | Built |
| Region guard on every engine write; DRAM port serves the write path first and limits background reads and writes | Built |
| Trie walker with eight pipelined previous-trie claims kept in arrival order per page, burst fills of a claimed leaf, forward lookup in parallel with the current-trie walk, folds and a recoverable lost trie | Built |
| Forwarding window, redo copier (line read at the interceptor grant, eight claims), MRAM free-list manager, metadata committer (post-order node copy, superblocks, drain on stop), base apply engine | Built and connected; some top-level redo tests fail (known issues) |
| Consolidator (merge of two tries into a free arena, newer pointer wins, lost lines folded back), started by the committer after each commit, ratios in `CONSOL_RATIO` | Built and connected in the full build |
| Restore engine (validate and apply passes from MRAM, choice between the two superblocks, consolidated chains), `CMD.RESTORE`, REDO policy and escalation from a failing undo record; the committer resumes on the restored chain | Built and connected; the top-level restore tests fail (known issues) |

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
| `make formal` | SymbiYosys proofs of the FIFO, skid buffer, arbiter and memory port |
| `make model` | Murphi models with rumur, outside CI (`apt-get install rumur`) |
| `make synth` | Synthesis and static timing on IHP SG13G2, outside CI |
| `make pnr` | OpenROAD flow on IHP SG13G2 through global placement with repair, unit by unit, outside CI |
| `make ports` | Yosys report of which unit ports leave or enter a flop directly, for the per-port budgets of the SDC |

CI (`.ci/run`) installs ccache, runs `make lint`, `make elab`, `make formal`,
`make test` and `make mutants` with one compiler cache, and prints the load,
the wall and processor time of each phase and the costliest test jobs.

## Measured results

Every figure below was printed by `make test` at a fixed DRAM latency with
random backpressure off, except where a unit test is named.

| Target | Specification | Measured | Test |
|---|---|---|---|
| Added write latency, line already logged | at most 2 cycles | 2 cycles | `fast_path`, `stream_latency` |
| Logged-write throughput | one line every 4 cycles | 4.00 cycles per line | `fast_path` |
| Fast path with the copier running | 2 cycles, one line every 4 cycles | 2 cycles, 4.00 cycles per line | `redo_fast_path_bg` |
| Fast path while a build slot is formatted | 2 cycles, one line every 4 cycles | 2 cycles (2.00 on average, 2 at worst), 4.00 cycles per line | `redo_fast_path_bg` |
| First writes, sequential lines, DRAM latency 40, 512 lines | one line every 12 cycles | 10.01 in steady state, 10.29 from the first AW | `first_write_seq` |
| First writes, a new page per write, DRAM latency 40, 512 lines | one line every 12 cycles | 10.47 in steady state, 10.81 from the first AW | `first_write_page` |
| First writes inside the forwarding window, sequential | one line every 12 cycles | 10.01 in steady state, 10.36 from the first AW | `redo_first_write_seq` |
| First writes inside the forwarding window, a new page per write | one line every 12 cycles | 10.98 in steady state, 11.33 from the first AW | `redo_first_write_page` |
| First writes while the copier runs | one line every 12 cycles | sequential 9.99 and 10.38, new page 13.08 and 13.48 (missed) | `redo_first_write_copier` |
| First writes during the start's full capture | one line every 12 cycles | sequential 10.01 and 10.29, new page 10.73 and 11.01 | `redo_first_write_capture` |
| First ownership hint after a start, and under load, DRAM latency 40 | at most 440 cycles to its record | 60 cycles alone, 75 under load | `hint_bound` |
| Undo replay, full build | one line every 10 cycles | 5.33 cycles per line | `rollback_basic` |
| Undo replay, undo-only build | one line every 10 cycles | 10.54 cycles per line (missed) | `rollback_basic` (undo-only) |
| Redo copy at the top level, L2 idle, DRAM and MRAM latency 40 | one line every 8 cycles | 7.59 cycles per line | `redo_copier_rate` |
| Redo copy, 8 claims, DRAM and MRAM latency 40 | one line every 8 cycles | 6.70 to 6.76 cycles per line; 8.90 to 8.97 with claim grants 0 to 40 cycles late | unit test `copier`, Verilator |
| Walker inside the forwarding window | 8 cycles per first write (unit budget) | 8.34 on Verilator (missed) | unit test `trie` |
| Trie claims, 8 in flight | a claim every 4 cycles | 2.17 cycles per claim on a resident leaf, 3.26 on leaves that are not resident | unit test `trie` |
| Restore apply pass, MRAM and DRAM latency 40 | several MRAM reads outstanding | 6.55 cycles per line (base and trie), 6.63 (trie only) | unit test `restore`, Verilator, seed 1 |
| Consolidator merge, MRAM latency 40 | background | 6.72 to 6.75 cycles per line | unit test `consol` |
| Base apply, MRAM latency 40 | background | 6.1 cycles per line (7.6 with the pointer returns) | unit test `apply` |

Corruption detection, sampled at the restore engine's own testbench (unit
test `restore`, Verilator): single-bit errors in a leaf and its header 70 of
70 and in the root and its header 137 of 137, bursts of 2 to 32 bits 31 of 31
each on a superblock, a leaf and the root. The top-level sample
(`redo_corrupt_sample`) does not yet run to its count (known issues).

Cell counts and placed slack per unit are in `doc/synthesis.rst`.

## Known issues

| Issue | Reason |
|---|---|
| Top-level redo tests that fail | With the cluster connected, `redo_copier_rate`, `redo_copier_page_race`, `redo_reset_before_sb`, `redo_exhaustion`, `redo_boundary`, `redo_cr4_order`, `redo_cr8_spec_err`, `redo_cr_drain` and `redo_start_twice` (Verilator) pass, and so do `redo_base_apply`, `redo_stop`, `redo_cr_mark_base` and `redo_cr_src_check` on the build without the consolidator, and `redo_cr_ring_room`. The Icarus run of `redo_start_twice` (over 4 pages with `+REDO_PAGES=4`) reaches its last commit at the same cycle as Verilator and then does not finish its final checks within the runner's limit, which is not yet explained. The other redo lines of `dv/tests.list` are known-fail, each with the first failure it shows. They include a redo boundary that does not follow an abort at the next advance (`redo_mram_err_commit`, `redo_abort_claims`), a second commit that does not come after a superblock error (`redo_sb_err`), a rollback across a redo boundary that does not drop the crossed trie (`redo_rollback_cross`, `redo_cr_drop_first`, `redo_cr_drop_both`), a copier that issues no further line read after a rollback with claims held (`redo_rollback_claims`, a possible hang), pool lines neither free nor referenced after a corrupt ring line (`redo_ring_corrupt`), checkpoints that do not complete after a lost trie or during the start's capture (`redo_lost_trie`, `redo_first_write_capture`) and two DRAM monitor errors in `redo_intervals`. These are open faults of the redo path or its tests, not yet diagnosed one by one. |
| Restore at the top level | Every full-build restore test fails after the restore has written DRAM and STATUS, and so do `redo_cr_cut_wait` and `redo_corrupt_sample`. After a power loss the generation count starts again from 0, so the new generation after a restore does not rise above the restored chain's last one. The restore writes its second superblock to the chosen slot with the next sequence number, which breaks the alternation of slots that the testbench's checker expects, and that case is not yet settled against the specification. The top-level detection sample found 7 of 8 injected corruptions in its last complete run. A resume loses up to 14 free pool lines in the restored tail's ring line until the next start. |
| Redo intervals with back-to-back checkpoints | A commit of the start's full trie takes about 7,000 cycles, and software checkpoints every 47 cycles reach stamp 127 before it ends, which is an overrun by the specification. `redo_intervals` now waits for each commit before the next boundary, and the copy start of the redo tests follows `STATUS.STAMP`. The scheduler raises the overrun as soon as the stamp reaches 127 while the commit is held, rather than when an advance at 127 is wanted. |
| Forward lookup after a head reset | The committer resets the free-list head at the end of an abort while a forward lookup may still be in the walker and take a pointer after the reset. Claims are refused at the reset, but this case is not covered and may hand out a line twice. |
| First writes on a new page while the copier runs | 13.08 cycles per line, 13.48 from the first AW, against 12 (`redo_first_write_copier`) after a second attempt. The first writes of the new-page phase wait several hundred cycles for their forward decisions while the copier claims T(n) nearby, and a missed claim still reads the rest of its leaf in one burst. The copier also reads T(n)'s leaves itself instead of taking them from the walker's leaf frame, so each leaf is read twice. `redo_first_write_page` and `redo_first_write_capture` meet the rate and then fail on a checkpoint that does not complete after the measurement. |
| Walker figures | The forwarding-window rate is 8.34 cycles per first write on Verilator against the unit budget of 8 (unit test `trie`, known-fail). Claims on a new page each time take 22.3 cycles per claim, because a missed claim reads the rest of its leaf in one burst even over sectors that are resident. The unit test's two Icarus runs have lines of their own (`trie_icarus_on`, `trie_icarus_off`) and cover 6 of the 24 intervals. The redo run misses the same budget on Icarus with 8.04 cycles (known-fail), and the two took 1,250 s and 607 s of processor time on the loaded development machine. |
| Undo-only replay rate missed | 10.54 cycles per line against 10 after a second attempt (the check pass reads each page's records in one burst, 5.08 cycles per line alone). Each record is still read twice. |
| Timing at 96 MHz not closed | Placed figures (`make pnr-<unit>`, `doc/synthesis.rst`): `fj_sched` +3.455 ns, `fj_mem_port` +0.336 ns (before the traffic classes), `fj_freelist` +0.024 ns, `fj_undo_wr` -0.079 ns after two attempts, `fj_recov` -0.265 ns, `fj_copier` -0.867 ns, `fj_regs` -2.353 ns after two attempts, `fj_filter` -3.946 ns, `fj_apply` -5.568 ns, `fj_commit` -1.103 ns (beat store macro through SECDED into the output queue), and before timing repair `fj_icpt` -13.703 ns. The SRAM macros take 6.4 to 7.4 ns from clock to output at the slow corner, and the filter, base apply, copier, interceptor and register file decode the read word in the same cycle. `fj_restore` was stopped in global placement and `fj_trie` in synthesis after two and a half hours. Of 290 signals between units, 105 are not registered at both ends (`make ports`); 81 of them have split budgets in the SDC and 24 are covered only by `make synth`. |
| Files over the size rule | `fj_cpr_top.sv` has 1,243 lines of logic and `fj_cpr_redo.sv` 748, most of them instance connections, and `fj_regs.sv` 684, `fj_commit_ctl.sv` 629, `fj_commit.sv` 626 and `fj_mem_port.sv` 615, against the house limit of about 600. |
| Coverage target not built | `make coverage` is not written yet. `make formal` proves the FIFO, skid buffer and arbiter, and checks the memory port to a bounded depth only. |
| Mutant rows | M02 survives and is waived with an eqy proof. The other rows are killed (`make mutants`). Rows M26, M27, M29, M30 and M44 run the trie unit test, which fails its window-rate check on the unmutated design, so their kills decide nothing. |
| CI time | The 2-core clean-clone time of this release is not measured. A run of `.ci/run` on a clone of main (`env -i ... JOBS=2 taskset -c 0,1 bash .ci/run`) was started at 09:35 UTC on the shared development machine at a load average of 21 and had not finished at 10:29 (load 8). Lint, elaboration and formal ended within about 4 minutes. In the test phase the top-level builds took 1,064 s (full, `-O2`), 677 s (no consolidator, `-O2`, 9 tests) and 73 s (undo-only, `-O0`, 5 tests) of processor time, against 1,098, 1,118 and 495 s before the subset builds, and the Icarus runs of the trie unit test took 607 s (redo off, pass) and 1,250 s (redo on, known-fail) of processor time. Breakdown of an earlier `make test` in `doc/verification.rst`, section 5.1. The last complete clean-clone run, on 8 cores before these changes, took 1,632 s and 7,766 s of processor time. |
| Icarus and assertions | Icarus does not run the concurrent assertions. The hint-bound test and most top-level redo and restore tests run on Verilator only, the commit unit test has no Icarus run, and the copier unit test runs two short seeds on Icarus. |
