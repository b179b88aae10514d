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
connected at the top level, and the top-level tests that still fail are listed
in the known issues.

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
| Region guard on every engine write; DRAM port serves the write path first, limits background reads and writes, and takes a background read that has waited, or a background write that a redo boundary, start or restore waits for, as write-path traffic for one burst | Built |
| Trie walker with eight pipelined previous-trie claims kept in arrival order per page, burst fills of a claimed leaf, forward lookup in parallel with the current-trie walk, folds and a recoverable lost trie | Built |
| Forwarding window, redo copier (lines from walker leaf scans, line read at the interceptor grant, eight claims), MRAM free-list manager, metadata committer (post-order node copy, superblocks, drain on stop), base apply engine | Built and connected |
| Consolidator (merge of two tries into a free arena, newer pointer wins, lost lines folded back), started by the committer after each commit, ratios in `CONSOL_RATIO` | Built and connected in the full build |
| Restore engine (validate and apply passes from MRAM, choice between the two superblocks, consolidated chains), `CMD.RESTORE`, REDO policy and escalation from a failing undo record; the committer resumes on the restored chain | Built and connected |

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
| `make coverage` | RTL line and branch coverage and the test plan's cover points, merged from the top-level Verilator runs of the last `make test` |
| `make mutants` | The mutant table against each unit's test (deliberate test bugs, applied to copies) |
| `make formal` | SymbiYosys proofs of the FIFO, skid buffer, arbiter and memory port |
| `make model` | Murphi models with rumur, outside CI (`apt-get install rumur`) |
| `make synth` | Synthesis and static timing on IHP SG13G2, setup and hold at the slow and fast corners, outside CI |
| `make pnr` | OpenROAD flow on IHP SG13G2 to detailed route, unit by unit, outside CI |
| `make ports` | Yosys report of which unit ports leave or enter a flop directly, for the per-port budgets of the SDC |

CI (`.ci/run`) installs ccache, runs `make lint`, `make elab`, `make formal`,
`make test`, `make coverage` and `make mutants` with one compiler cache, and
prints the load, the wall and processor time of each phase and the costliest
test jobs.

## Measured results

Every figure below was printed by `make test` at a fixed DRAM latency with
random backpressure off, except where a unit test is named.

| Target | Specification | Measured | Test |
|---|---|---|---|
| Added write latency, line already logged | at most 2 cycles | 2 cycles | `fast_path`, `stream_latency` |
| Logged-write throughput | one line every 4 cycles | 4.00 cycles per line | `fast_path` |
| Fast path with the copier running | 2 cycles, one line every 4 cycles | 2 cycles, 4.00 cycles per line | `redo_fast_path_bg` |
| Fast path while a build slot is formatted | 2 cycles, one line every 4 cycles | 2 cycles (2.00 on average, 2 at worst), 4.00 cycles per line | `redo_fast_path_bg` |
| Fast path while the walker writes trie metadata | one line every 4 cycles | 3.94 cycles per line over the 57 of 60 streams with walker writes | `redo_fast_path_wb` |
| Redo checkpoints under an L2 write stream that never pauses, 150 undo periods of 2,000 cycles, ratio 2 | commits within the format and read bounds of section 10.1 (61,504, 59,944 and 112,960 cycles for the three seeds), undo advances every period | commits at most 36,010 and 35,704 cycles apart on logged lines, 49,221 with a first write on every write; every advance on its period, STAMP at most 16 | `redo_write_stream` seeds 1 to 3 |
| First writes, sequential lines, DRAM latency 40, 512 lines | one line every 12 cycles | 10.02 in steady state, 10.30 from the first AW | `first_write_seq` |
| First writes, a new page per write, DRAM latency 40, 512 lines | one line every 12 cycles | 11.14 in steady state, 11.63 from the first AW | `first_write_page` |
| First writes inside the forwarding window, sequential | one line every 12 cycles | 10.02 in steady state, 10.36 from the first AW | `redo_first_write_seq` |
| First writes inside the forwarding window, a new page per write | one line every 12 cycles | 10.99 in steady state, 11.33 from the first AW | `redo_first_write_page` |
| First writes while the copier runs | one line every 12 cycles | sequential 10.18 and 10.52, new page 13.56 and 13.88 (missed) | `redo_first_write_copier` |
| First writes during the start's full capture | one line every 12 cycles | sequential 10.02 and 10.30, new page 11.08 and 11.36 | `redo_first_write_capture` |
| First ownership hint after a start, and under load, DRAM latency 40 | at most 440 cycles to its record | 60 cycles alone, 74 under load | `hint_bound` |
| Undo replay, full build, DRAM latency 10 | one line every 10 cycles | 5.33 cycles per line | `rollback_basic` |
| Undo replay, undo-only build, DRAM latency 10 | one line every 10 cycles | 10.54 cycles per line (missed) | `rollback_basic` (undo-only) |
| Redo copy at the top level, L2 idle, DRAM and MRAM latency 40 | one line every 8 cycles | 7.11 cycles per line | `redo_copier_rate` |
| Redo copy, 8 claims, DRAM and MRAM latency 40 | one line every 8 cycles | 6.37 to 6.42 cycles per line; 8.75 to 8.82 with claim grants 0 to 40 cycles late | unit test `copier`, Verilator |
| Walker inside the forwarding window | 8 cycles per first write (unit budget) | 6.79 on Verilator (7.12 to the last forward), 6.78 on Icarus (7.16) | unit test `trie` |
| Trie claims, 8 in flight | a claim every 4 cycles | 2.17 cycles per claim on a resident leaf, 3.26 on leaves that are not resident | unit test `trie` |
| Restore apply pass, MRAM and DRAM latency 40 | several MRAM reads outstanding | 6.40 to 6.49 cycles per line (base and trie), 6.60 to 6.73 (trie only) | unit test `restore`, Verilator, three seeds |
| Consolidator merge, MRAM latency 40 | background | 6.72 to 6.75 cycles per line | unit test `consol` |
| Base apply, MRAM latency 40 | background | 6.1 cycles per line (7.6 with the pointer returns) | unit test `apply` |
| RTL line coverage, top-level Verilator runs | 90 % | 97.7 % (7,713 of 7,897 lines) | `make coverage` in `.ci/run` at 465b376 |
| RTL branch coverage, top-level Verilator runs | 90 % | 96.1 % (3,299 of 3,432 arms) | `make coverage` in `.ci/run` at 465b376 |
| Cover points of the test plan | every one | 37 of 37 | `make coverage` in `.ci/run` at 465b376 |

Corruption detection, sampled at the restore engine's own testbench (unit
test `restore`, Verilator): single-bit errors in a leaf and its header 70 of
70 and in the root and its header 137 of 137, bursts of 2 to 32 bits 31 of 31
each on a superblock, a leaf and the root. The top-level sample
(`redo_corrupt_sample`) detects 9 of 9, 3 of 3 each in the current
superblock, a leaf of the newest entry and a line tag.

Cell counts and the routed and placed timing per unit are in `doc/synthesis.rst`.

## Known issues

| Issue | Reason |
|---|---|
| Top-level tests that fail | Every redo and restore line of `dv/tests.list` passes except `redo_first_write_copier`, which is known-fail with its first failure and misses its rate (below), and the undo-only seed 1 of `mixed_random`, known-fail for the issue below (seeds 1 to 4 of the full build pass). |
| First writes on a new page while the copier runs | 13.86 cycles per line, 14.18 from the first AW, against 12 (`redo_first_write_copier`), after the interceptor's W beat was registered (13.53 and 14.21 before), and 13.08 and 13.48 while the copier still read T(n)'s leaves itself. The copier now takes its lines from walker scans of each leaf, so each leaf is read from DRAM once, and it copies faster (`redo_copier_rate`), but the first writes of the new-page phase still wait for their forward decisions while it runs. A copy of a sparse trie is slower, because every leaf costs a scan of 32 sectors (23.70 cycles per line at 5 % of lines valid against 17.08, unit test `copier`). |
| Walker figures | First writes during a flood of folds take 5.18 cycles per op against 4.41 without the flood (unit test `trie`, Verilator). Claims on a new page each time take 22.3 cycles per claim, because a missed claim reads the rest of its leaf in one burst even over sectors that are resident. The unit test's Icarus runs cover 6 of the 24 intervals, and the Icarus run with redo takes about 40 minutes of the unit-test phase on a loaded machine. |
| No recovery point after a bad base line | After a base apply that met a source line failing its check, that line's base copy fails its tag, so no superblock gives a recovery point until a later apply rewrites the line (`restore_apply_bad_src`). This follows the specification's rules and leaves no MRAM recovery for several commits. |
| Forward lookup after a head reset | Forward lookups held in the walker at the head reset that ends an abort are refused, and a forward decided before the reset but not yet sent is sent as no forward. This is covered by the unit test `trie` (a directed case with one lookup on each side of its pointer, and random abort intervals) and by the assertions `a_abort_no_take` and `a_abort_no_fwd`. No top-level test holds a forward lookup across the reset. |
| Pool lines after a restore | After a restore the committer returns the lines of the entries beyond the chosen prefix (section 10.12 of the specification), but not those under a node that fails its checks. The lines of a committed T(g) dropped by an undo rollback are returned the same way when a restore or a lost trie comes before their fold. Until the superblocks that publish these returns are written, the entries still to return are held only in registers. A later restore, good or failed, keeps them and returns them again, but a stop (`CTRL.ENABLE` = 0) or a power loss before those superblocks, followed by `CMD.RESTORE` with the engine disabled, leaves every pointer of those entries out of the free list until the next start. This can be more than P pointers, and the exhaustion recovery cannot bring them back, because they are in no chain and in no ring line. The same holds when the release superblock gets an error response and a later restore chooses the other slot, because the entries leave the list when that superblock is taken (found by reading, not tested). |
| Undo request absorbed by a refused rollback | An UNDO request no deeper than the running rollback, taken during its quiesce or drain, is left to that rollback. If the setup check then refuses the rollback, because its depth has left the ring meanwhile (for example by a wrap drop of a record written during the drain), the request is neither served nor refused. This was found by reading the recovery sequencer and is not covered by a test. |
| Rollback status after the command | `STATUS.ROLLBACK` shows the recovery sequencer at work and reads 0 for the few cycles in which an accepted `CMD.ROLLBACK` is on its way to it. Commands written in those cycles are refused with `BUSY` (`cmd_after_rollback`), but software that polls `STATUS.ROLLBACK` at once can miss the start. |
| Committer after a failed restore | After a restore that fails with the engine enabled, the committer goes on from the chain, head and tail of the newest superblock that it took, also when that write failed (`restore_failed_enabled`, unit cases `keep_apply` and `keep_final`). Returns made after that superblock are made again, and the places of its tail ring line before the tail are read back from MRAM first. If that line fails its check, its pointers before the tail are lost until the next start, as those of any bad ring line are. |
| Merge over a failed node of the newer trie | Section 10.13.1 of the specification makes every line of the older trie A in a range of B under a failed interior node a lost line, with A's pointer returned. The merge instead skips that range of B and keeps A's pointer for those lines. The result root is marked, so the entry gives no recovery point and a base apply of it folds every line, and the kept pointer is returned once when the entry is applied or merged again, so no pool line is lost. Found by reading the merge reader, not covered by a test. |
| Long background DRAM reads | A background DRAM read of more than 8 beats, such as a committer leaf read, waits for a cycle with no write-path read waiting or outstanding, or until it is due after 16 cycles a beat (section 9 of the specification), and meanwhile it holds the recovery client against recovery reads. No test holds such a read during a rollback. |
| Fast path while a redo boundary waits | While a redo boundary is postponed, and while a start or restore formats the build slots, background writes take up to 2 of every 16 W beats from a saturating write stream (section 9 of the specification), so the fast path is then slower than one line every 4 cycles. `redo_write_stream` measures 4.53 and 4.52 cycles per accepted write over streams that include first writes, with each boundary postponed for up to 14 intervals, and no test measures the fast path alone during such a wait. At other times background writes take only free cycles (`redo_fast_path_bg`, `redo_fast_path_wb`). |
| Wrap drops in the undo-only build | After an aborted interval, `CKPT_DROPPED` entries come at other points than the reference model's wrap drops (`mixed_random` undo-only seed 1). It is not yet decided whether the model or the design departs from section 8. |
| Reset of the redo units from logic | The clear that ends a stop or a restore in the redo cluster resets its units through `unit_rst_n`, which is the clock-domain reset combined with a decision that waits for every request of the cluster to be gone. `make ports` follows that decision back 25 RTL cells to the copier's MRAM AR valid, so the synchronous reset of those units is driven from unit outputs in the same cycle. It has not been timed (see the timing row) and has not been registered, because a request raised in the cycle after the decision would then be cut off by the reset. |
| Open combinational path through the top | `make ports` shows `o_dram_ar_valid` of the committer reaching its own `i_dram_ar_ready` through the read grants of the redo and write clusters, 46 RTL cells deep with the cones in the committer. The DRAM port no longer passes a client AR valid or class to its ready, but each grant still selects the ready from the valids. AXI4 lets a ready depend on its valid, so this is not a loop, but the path has not been timed as a whole. |
| Undo-only replay rate missed | 10.54 cycles per line against 10 at a fixed DRAM latency of 10 cycles (`rollback_basic`) after a second attempt (the check pass reads each page's records in one burst, 5.08 cycles per line alone). Each record is still read twice. |
| Timing at 96 MHz not closed | Layout figures of this release (`make pnr-<unit>`, section 5.1 of `doc/synthesis.rst`), setup at the slow and fast corners and hold at the fast corner: `fj_sched` routed with no router DRC violation, setup +1.131 ns slow and +1.976 ns fast, hold +0.186 ns. `fj_freelist` misses: its detailed route did not finish in the time given, so it has no routed net or DRC figure, and after global route it meets setup (+0.347 ns slow, +2.713 ns fast) and hold (+0.199 ns). `fj_mem_port` misses: its global route ended with congestion after timing repair, so it is not routed, and after clock tree synthesis setup fails at -4.416 ns slow and -3.815 ns fast (173 and 78 endpoints, worst from `i_c_ar_bg` to `o_c_ar_ready`, whose port budgets alone exceed the period), with hold at +0.199 ns. Not run, so with no routed, hold or fast-corner figure: `fj_trie`, `fj_undo_wr`, `fj_recov`, `fj_regs`, `fj_copier`, `fj_icpt`, `fj_filter`, `fj_commit`, `fj_apply` and `fj_restore`. Their only figures are slow-corner setup after placement with the earlier flow (section 5.2), where most of them fail. `make synth` has not been run since it loads the fast corner and times the reset as data, so the whole block has no hold figure and the distribution of `i_rst_n` to the units is not timed. Signals between units that are registered at neither end have split budgets in the SDC, and logic of the top or a cluster module between two units is covered only by `make synth` (`make ports`, section 3.1 of `doc/synthesis.rst`). |
| Files over the size rule | `fj_recov.sv` has 635 lines of logic, `fj_commit_ctl.sv` 634, `fj_cpr_write.sv` 609 and `fj_freelist.sv` 605, against the house limit of about 600. The first two grew with the rollback depth limit, the command window and the superblock stop and release states, the third with the scan port of the walker and the write-back class, and the fourth with the read-back of the tail ring line after a failed restore. A line of logic is a line that still holds code once comments and blank lines are removed. |
| Coverage below 90 % in single files | The totals meet the target, but `fj_ram_sp.sv` (81.8 % of lines, 87.5 % of branch arms), `fj_commit_step.sv` (84.6 %, 83.3 %) and `fj_ram_1r1w.sv` (88.0 % of lines) are below 90 %, and `fj_recov_server.sv`, `fj_commit_ctl.sv`, `fj_sched.sv` and `fj_commit_ev.sv` are below 90 % of their branch arms (`make coverage` in `.ci/run` at 465b376, section 10.2 of the test plan). The `default` items of fully decoded `case` statements are counted among the arms never reached. |
| Memory port proof | `make formal` proves the FIFO, skid buffer and arbiter, and checks the memory port to a bounded depth only. |
| Mutant rows | `make mutants` at main 8c83b8b printed 53 rows: 51 killed, 0 survived, 2 waived, 0 line-gone, 0 undecided (1,032 s wall, 1,898 s processor). M02 is waived with an eqy proof (it failed after `fj_ram_1r1w` changed, because a qualifier register was matched by name, and passes again at 9c749e7 with that register left to the sequential proof), and M56 because the specification does not say which of an operation and a claim offered together the walker takes first. The trie and walker rows run the trie unit test with `+no_window_budget`, which passes on the unmutated design, so each is decided by every check except the window rate. For 27 kills the unit script printed only that its run failed. The runner now reads the simulator log, and a second run of those rows found a failing check for every one. The rows were not redrawn for this release's changes to the trie and DRAM port units. Later, M57 and M58 (regs), M59 (commit, after its split) and M60 (restore) were drawn and M36 was moved to the line it was drawn on, and these rows were run by `python3 dv/mutants/run.py --ids` with `-j 2` (section 9.3 of the test plan): M36, M57 and M59 killed, M58 proved equivalent by `dv/mutants/eqy/M58.eqy`, which the runner now runs for a survivor without a waiver. M60 survived at first: it accepts a superblock whose apply index equals its chain length while the apply mark is set, and the restore unit test had no such superblock. The case "apply mark at the chain length" was added to that test, and `python3 dv/mutants/run.py --ids M60` then printed it killed by that case. No copier or walker rows have been drawn for the leaf-frame scan, which reached main after the draw. No rows have been drawn for the exhaustion recovery (`fj_commit_exh.sv`), the marked-root checks of the apply and merge readers or the resume of a kept chain. In `.ci/run` at 32ed788 `make mutants` printed 57 rows: 54 killed, 0 survived, 2 waived, 1 equivalent (M58), 0 line-gone, 0 undecided. In `.ci/run` at f23a482 `make mutants` printed the same 57 rows: 54 killed, 0 survived, 2 waived, 1 equivalent (M58), 0 line-gone, 0 undecided. The rows were not redrawn for the changes of that release. In `.ci/run` at 0634663 `make mutants` printed the same 57 rows: 54 killed, 0 survived, 2 waived, 1 equivalent (M58), 0 line-gone, 0 undecided. M36 was then pointed again at the format branch of the free-list packer, which had moved, and in `.ci/run` at 465b376 `make mutants` printed the same 57 rows with the same verdicts. |
| CI time | A clean clone of main at 0294a8e under `env -i PATH=$PATH HOME=<empty folder> JOBS=2 bash .ci/run`, on the shared machine at a load average of 7 to 10, took 3,573 s and 7,914 s of processor time (lint 27, elab 53, formal 73, test 6,447, coverage 17, mutants 1,296) and exited 0: 137 passed, 4 known-fail, coverage 97.2 % of lines, 95.4 % of branch arms, 37 of 37 cover points, mutants 51 killed and 2 waived. The 30-minute target needs about 3,300 s of processor time. Icarus runs take about 3,600 s of the test phase, 1,888 s of it in the two Icarus lines of the trie unit test, and the three instrumented top-level Verilator builds take 1,026 s (section 5.1 of the test plan). A clean clone of main at 32ed788 with an empty HOME on all 8 cores (`bash .ci/run`, nothing else running) took 1,347 s and 6,569 s of processor time (lint 17, elab 35, formal 43, test 4,941, coverage 12, mutants 1,520): 140 passed, 5 known-fail, and 1 failed, the Icarus run of the trie unit test with redo, whose reach check failed beside its known rate. That check is in its known-fail pattern since 1c52158, which changed only the test list and this file. Coverage 97.4 % of lines, 95.7 % of branch arms, 37 of 37 cover points; mutants 57 rows, 54 killed, 2 waived, 1 proved equivalent. A clean clone of main at f23a482 with an empty HOME on all 8 cores (`env -i PATH=$PATH HOME=<empty folder> CI=true bash .ci/run`, nothing else running for most of it) took 3,404 s and 15,323 s of processor time (lint 14, elab 35, formal 72, test 2,435, coverage 31, mutants 816 s of wall time) and exited 0: 166 passed, 0 failed, 5 known-fail, of which the Icarus trie line with redo passed and is now an ordinary line. That line took about 2,400 s alone and sets the length of the test phase. A clean clone of main at 0634663 on all 8 cores (`env -i PATH=$PATH HOME=<empty folder> CI=true bash .ci/run`, nothing else running) took 2,935 s and 14,551 s of processor time (lint 11, elab 21, formal 57, test 2,029, coverage 35, mutants 781 s of wall time) and exited 0: 182 passed, 0 failed, 3 known-fail. The Icarus trie lines took 2,029 s and 1,435 s and set the length of the test phase. A clean clone of main at 465b376 on all 8 cores, run the same way, took 1,842 s and 9,660 s of processor time (lint 7, elab 16, formal 39, test 1,272, coverage 17, mutants 490 s of wall time) and exited 0: 194 passed, 0 failed, 3 known-fail. The Icarus trie line with redo took 1,272 s and set the length of the test phase. |
| Icarus and assertions | Icarus does not run the concurrent assertions. The hint-bound test and most top-level redo and restore tests run on Verilator only, the commit unit test has no Icarus run, and the copier unit test runs two short seeds on Icarus. |
