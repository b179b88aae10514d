.. ============================================================================
.. models.rst : Murphi models of the write path and recovery
.. ============================================================================

=====================================
Fornjot-CPR Protocol Models
=====================================

1 Write-path model
==================

1.1 Contents
------------

``model/write_path.m`` follows the decision pipeline cycle by cycle, with
every table of the interceptor and only the stalls and bypasses of the
microarchitecture. Data is abstracted to a version number per line, and
every accepted write carries the next version of its line. Each rule is one
step of one unit, so the checker tries every relative timing of the units.

The model contains the units below.

.. list-table:: Units in the write-path model
   :header-rows: 1

   * - Unit
     - Behaviour in the model
   * - Interceptor
     - Write, hint, claim and read tables. A write is issued to DRAM once it is
       released and no older entry on its line is outstanding. A read waits
       for older writes. A copier claim is granted when no older write on its
       line is outstanding. AW and hints are held while a mark waits for room.
   * - Filter
     - One set of one way, so every fill evicts. Lookup in the handshake
       cycle, hit release, fill at the trie decision, sweep after each mark.
   * - Trie walker
     - Two operation slots, decided in any order except on the same line.
       Stamp on the current trie, logged-before release, forward check on the
       previous trie with pointer allocation. A mark passes only with both
       slots empty and swaps trie roles when it opens a new generation.
   * - Undo-log writer
     - In order, one record at a time: old-line read, record B, release. A
       forward writes the same old line to MRAM.
   * - Redo copier
     - Walks the previous trie in address order, takes an interceptor claim,
       then a previous-trie claim (ALLOC or SKIP), reads DRAM after the grant,
       drops the claim and writes MRAM. When done it closes the forwarding
       window.
   * - DRAM
     - A write lands and returns B in one step. A read samples the line in
       one step, so a read that does not wait for an older write's B may see
       either value.

1.2 Size
--------

The size is the smallest at which requests collide. It is set by the
constants at the top of the file.

.. list-table:: Write-path model size
   :header-rows: 1

   * - Item
     - Value
   * - Lines
     - 2
   * - Write, hint, claim, read table entries
     - 2, 2, 2, 1
   * - Filter
     - 1 set of 1 way
   * - Filter-to-walker queue, walker slots, walker-to-writer queue
     - 2, 2, 2
   * - Interval advances
     - 1, which also starts redo generation 1
   * - Writes, hints, reads accepted in one run
     - 3, 1, 1

Entry ages are renumbered to 0..n-1 whenever an entry leaves, and table
entries and walker slots are scalarsets, so equivalent states are merged.

1.3 Properties
--------------

The properties below are checked in every reachable state. A stuck state
that is not idle is reported as a deadlock, because every other rule either
spends budget or moves a request forward and the only enabled rule in an
idle state is the idle rule.

.. list-table:: Write-path properties
   :header-rows: 1

   * - Property
     - Where
   * - No DRAM write to a line before the record of its old line in that
       write's interval has its B
     - Assertion at DRAM issue
   * - At most one record per line per interval, in the ring segment of its
       interval, holding the line as it was at the interval start
     - Assertion at the record B
   * - Forwards and the copier write the version of the line at the advance
       that started the generation
     - Assertions at the MRAM write
   * - Every valid entry of the previous trie is copied once the copier is
       done and the pipeline is idle
     - Invariant
   * - Writes to a line land in acceptance order, and a read returns the data
       of the last older write
     - Invariant and assertion
   * - After a sweep no filter entry carries an older interval tag
     - Invariant
   * - Decisions are made on the trie of the write's own generation
     - Assertion in the walker
   * - No deadlock
     - Deadlock detection

1.4 Decisions
-------------

The following points are not fixed by the microarchitecture and were decided
for the model. The RTL must do the same.

* Operations on the same line are decided in acceptance order, and
  operations on different lines in any order.
* The walker serves copier claims even while its operation path waits for
  room toward the undo-log writer. A claim can be older than a write that the
  writer's head waits for, so routing claims through the operation path can
  close a cycle.
* A hint retires at its release, and a later write to its line waits behind it.

1.5 Findings
------------

Each switch below, set to 0, restores the design without the fix, and the
checker then fails as shown. With every switch at 1 the model passes.

.. list-table:: Write-path counterexamples
   :header-rows: 1

   * - Switch
     - Case and result
     - Fix
   * - ``FIX_OLD_READ``
     - Write W0 to A is released and issued but has no B. After an advance,
       W1 to A is logged and forwarded, and the old-line read samples A
       before W0 lands. The interval's record and the MRAM forward miss W0.
     - The writer issues an old-line read only when the interceptor reports
       no older write on the line without its B.
   * - ``FIX_COPY_SWAP``
     - A write of interval 0 waits in the walker at the advance. The copier
       starts (at once with ``REDO_RATIO`` of 1), walks the previous trie,
       skips the line and closes the window. The write then stamps the line,
       which is never copied.
     - The copier starts only after the mark of the new generation has passed
       the walker.
   * - ``FIX_GRANT``
     - The copier's previous-trie claim overtakes the decision of an older
       write on the line, which then does not forward. The copier reads after
       the write lands and copies the new data.
     - The previous-trie claim is sent only after ``o_claim_granted``.
   * - ``FIX_STALE``
     - A fill of interval i arrives after the filter has passed the mark and
       swept, and evicts a current entry. Hits are lost but no data is wrong.
     - The filter drops a fill whose tag is not its current tag.

1.6 Left out
------------

The model leaves out the following.

* Interval aborts, ring overflow, trie loss, AXI error responses and ECC
  events, so logging is never switched off.
* Node cache fills and write-backs, which only delay a decision. Their
  ordering is covered by the two walker slots.
* Writer pipelining: one record is in flight at a time.
* More than one advance in the default run. A second advance in the same
  generation (``ADVANCES=2``) passes with 26,443,373 states in about
  10 minutes, so it is run only by hand.
* Undo replay, fold and commit, which are in the second model.

2 Commit and recovery model
===========================

2.1 Contents
------------

``model/commit_recovery.m`` models the MRAM side as messages. The committer
issues writes, the MRAM lands them in any order and returns a B for each, and
a response that the committer's state does not expect is an error. DRAM is
one protected line with a version per write, and a history records memory at
each redo boundary and whether that boundary is still part of the run.

The model contains the state below.

.. list-table:: State in the commit and recovery model
   :header-rows: 1

   * - Item
     - Behaviour in the model
   * - Superblocks
     - Two slots written alternately, with sequence number, CRC (valid or
       corrupt), chain of tries, base-image area and boundary, apply mark,
       free-list head and tail
   * - Trie arenas
     - Leaf and root written separately, each with the boundary it belongs to
   * - Data pool
     - Lines with version, line-address tag and CRC
   * - Base image
     - Two areas
   * - Free list
     - Ring of line pointers with head and tail. A line returned by superblock
       k becomes allocatable when superblock k+1 has its B.
   * - Committer
     - Commit (data lines, then leaf and root, then superblock),
       consolidation of the two oldest tries, base apply, drop of a committed
       trie, chain cut after recovery
   * - Environment
     - L2 writes, undo boundaries, redo boundaries, an undo rollback across
       the last redo boundary, a lost trie, one corruption of a superblock,
       trie node or data line, and one power loss at any point

Power loss drops every write in flight, and may leave each of them half
written so that its target fails its CRC. Recovery then picks the newest
valid superblock, finds its longest valid prefix, falls back to the other
superblock if the shortest allowed prefix fails, restores DRAM, and restarts
the committer with every line folded into the current trie.

The four binding decisions are modelled as follows. Validation checks the
CRC and address tag of every data line. The redo boundary waits for a
formatted build slot. At start and after a lost trie every line is entered in
the current trie, and on blank MRAM the base image is not a recovery point
until the first apply. Base apply copies every line into the second area and
switches to it with one superblock write, and an area is written only when
neither superblock image uses it.

2.2 Size
--------

The main configuration is given below.

.. list-table:: Commit and recovery model size
   :header-rows: 1

   * - Item
     - Value
   * - Protected lines
     - 1
   * - Data-pool lines, ring entries, arenas
     - 4, 5, 4
   * - Tries in the chain
     - 3
   * - Redo boundaries
     - 3
   * - L2 writes
     - 2
   * - Power losses, corruptions, rollbacks, lost tries
     - 1, 1, 1, 0

A second configuration (``BOUNDS=3 LOST_BUDGET=1``) adds the lost trie and
has two boundaries, so it has no consolidation.

2.3 Properties
--------------

The properties below are checked in every reachable state. Because recovery
is evaluated in every state, a power loss at any point is covered even though
only one is taken.

.. list-table:: Commit and recovery properties
   :header-rows: 1

   * - Property
     - Where
   * - Recovery restores memory equal to a redo boundary that is still part
       of the run
     - Invariant and power-loss rule
   * - Recovery finds a point whenever a superblock offers a valid base image
     - Invariant
   * - No allocatable line is referenced by a superblock with a valid CRC
     - Invariant
   * - No data line, arena or base area is written while a valid superblock
       references it, and no ring entry that a valid superblock lists as free
       is overwritten
     - Assertions where the write lands
   * - Every response is expected by the committer
     - Assertion
   * - No deadlock
     - Deadlock detection

2.4 Decisions
-------------

The following points were decided for the model, and the RTL must do the same.

* A redo boundary with no written line still commits an empty trie, so
  every boundary is a recovery point.
* After recovery nothing is allocatable until the cut superblock has its B.
  From then on the chosen superblock's tail is the limit.
* A failed source check stops a base apply for good. The old area stays in
  use and the chain is reduced by consolidation only.

2.5 Findings
------------

As in the first model, each switch set to 0 restores the design without the
fix and the checker fails as shown.

.. list-table:: Commit and recovery counterexamples
   :header-rows: 1

   * - Switch
     - Case and result
     - Fix
   * - ``FIX_DROP_FIRST``
     - An undo rollback across boundary n+1 replays DRAM while T(n)'s
       superblock is in flight. The superblock lands, and recovery after a
       power loss restores the rolled-back boundary.
     - The replay starts only after the crossed trie is aborted or its drop
       has its B.
   * - ``FIX_DROP_BOTH``
     - The dropping superblock has no recovery point (blank base, empty
       chain), so recovery falls back to the older superblock, which still
       offers the dropped trie.
     - The drop is written to both slots before the replay.
   * - ``FIX_CUT_WAIT``
     - After a recovery to boundary 1 the SoC resumes. The chosen superblock
       is then corrupted, and the other slot still offers boundary 2.
     - The quiesce is released only after the cut superblock has its B.
   * - ``FIX_DRAIN``
     - An abort resets the free-list head while a data write is in flight.
       Its B arrives in a state that expects none, and the line can be handed
       out again before the old write lands.
     - An abort waits for every outstanding MRAM B. If the superblock was
       already sent, the trie is committed and then dropped.
   * - ``FIX_SRC_CHECK``
     - A corrupted data line of the oldest trie is copied into the new base
       area with a fresh CRC. After the newer trie is dropped, recovery
       restores the corrupted data.
     - The apply checks every source line's CRC and tag and stops on a
       failure.
   * - ``FIX_RING_ROOM``
     - With one ring entry per pool line, a tail write overwrites an entry
       that the fall-back superblock still lists as free.
     - The ring holds at least as many entries as pool lines plus protected
       lines, and start rejects a smaller ring.
   * - ``FIX_MARK_BASE``
     - With a second base area, the rule that a marked apply makes the base
       alone no recovery point only loses availability.
     - While the mark is set the base alone remains a recovery point.

Three of the binding decisions are shown to be needed in the same way.
Without the data-line CRC (``DEC_LINE_CRC``) a corrupted data line is
restored. Without folding every line after a lost trie (``DEC_FOLD_ALL``)
the next boundary is committed without the last write. Without late
publication (``DEC_LATE_FREE``) a line returned by a drop is allocatable
while the older superblock references it.

2.6 Left out
------------

The model leaves out the following.

* More than one protected line, so a trie holds one line and the union in
  consolidation is trivial. A blank-MRAM start whose first checkpoint is
  later dropped is not checked for lines missing from the next one.
* Free-list exhaustion and the early apply, MRAM error responses, and the
  overrun abort.
* Ring-line CRCs and the skipping of a bad ring line.
* The contents of the DRAM build slots. Of the three slots only the wait of
  the redo boundary for a formatted slot is modelled, and the fold is a
  union of the two tries.
* Undo replay record checks and the write path, which is in the first model.
* A second power loss, and power loss during the recovery passes, which only
  read MRAM and write DRAM before the cut superblock.
* The minute and hour levels. Consolidation always merges the two oldest
  tries and never the newest.

3 Running the models
====================

``model/run.sh MODEL [BUILD_DIR] [NAME=VALUE ...]`` generates the verifier
with rumur, compiles it with ``gcc -O2 -mcx16`` and runs it on two threads.
It prints PASS with the state count, or FAIL with the failing property and
the trace, and exits non-zero on any error. A ``NAME=VALUE`` argument
overrides a constant. rumur is the Debian package ``rumur``.

``make model`` runs the three configurations below. The times were measured
with two threads on an 8-core machine shared with other jobs (load average
about 20). On the same machine at light load the first two took 92 s and
192 s.

.. list-table:: Model runs
   :header-rows: 1

   * - Command
     - States
     - Time
     - Result
   * - ``run.sh write_path``
     - 4,305,200
     - 223 s
     - pass
   * - ``run.sh commit_recovery``
     - 3,546,900
     - 253 s
     - pass
   * - ``run.sh commit_recovery BOUNDS=3 LOST_BUDGET=1``
     - 459,097
     - 41 s
     - pass

A counterexample is reproduced by adding ``NAME=0`` for one switch. In the
configuration ``BOUNDS=3 LOST_BUDGET=1`` each commit and recovery switch
fails within 20 s, except ``FIX_RING_ROOM`` and ``FIX_MARK_BASE``, which need
the main configuration and fail within about 2 minutes. Each write-path
switch fails within 15 s.
