.. ============================================================================
.. copier.rst : redo copier datasheet
.. ============================================================================

=====================
fj_copier Redo Copier
=====================

1 Design
========

The copier walks the previous trie in its DRAM build slot and acts on its
leaf entries. A ``COPY`` job copies every valid line with pointer 0 into a
pool line in MRAM and writes the line tag beside it. ``FOLD`` and
``FOLD_FREE`` send the valid lines of the trie to the walker as folds, and
``FOLD_FREE`` also returns every pointer the trie holds. ``CAPTURE`` folds
every sector of every protected page without reading the trie. One job runs
at a time.

The walk reads sectors well ahead of their use. Each of the four trie levels
has its own queue of nodes to read, its own sector queue and its own reader,
and a level passes the children it finds to the next level in order. Because
every level keeps the order of its input, leaf sectors leave the walk in
address order without a stack. A ``COPY`` job reads only the interior nodes.
Each leaf it reaches is sent to the trie walker as a scan, and the walker
answers with the lines of the leaf that still need a copy, taken from its own
leaf frame. Each leaf is therefore read from DRAM once per copy, by the
walker's fill, and the walker claims that follow find it resident. The copy
path keeps eight interceptor claims in flight, one per claim tag, and holds
each claim only from its acceptance until the line data is buffered. The
walker's answer, which may come later, decides whether the buffered line is
written to MRAM.

The unit is split into the modules below.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Function
   * - ``fj_copier``
     - Job sequence, leaf scans, leaf actions, capture generator, fold and
       return outputs, DRAM read arbitration
   * - ``fj_copier_walk``
     - Sector reads of the four levels, sector CRC and child checks, leaf
       sector stream
   * - ``fj_copier_line``
     - Line slots, interceptor and walker claims, line reads, line buffer,
       buffer decision, tag CRC
   * - ``fj_copier_mwr``
     - Pool line and tag writes, write responses
   * - ``fj_copier_pkg``
     - Job and status types, buffer and ticket sizes

2 Ports
=======

The job port is used as follows.

.. list-table:: Job port
   :header-rows: 1

   * - Signal
     - Use
   * - ``i_job_valid``, ``o_job_ready``, ``i_job``
     - Valid/ready. ``o_job_ready`` is high while no job runs and the line
       buffer has finished its initialization. ``i_job`` holds the mode, the
       build slot and the interior and leaf counts of the trie
   * - ``o_job_done``, ``o_job_status``
     - One-cycle pulse with the status, given when every read has returned,
       every claim is dropped and every MRAM write has its B response
   * - ``i_abort``
     - Pulse. Stops a ``COPY`` job, which then ends with ``ABORTED``. It is
       ignored in the other modes
   * - ``i_halt``
     - Level, used for a pause or a stop of the engine. Stops the walk and
       the claims in every mode as in 3.4 and refuses new jobs. The job
       still ends with ``o_job_done`` once the lines in flight are settled
   * - ``o_idle``
     - High while no job runs
   * - ``o_cnt_copied``
     - One pulse per line whose data and tag writes both returned OKAY

The scan port to the walker is listed below. Its answers share the claim
answer port.

.. list-table:: Scan port
   :header-rows: 1

   * - Signal
     - Use
   * - ``o_scan_valid``, ``i_scan_ready``, ``o_scan``
     - Valid/ready. ``scan_req_t`` with the page of a leaf of the previous
       trie and the scan's tag (0 or 1)
   * - ``i_pclaim_rsp_valid``, ``i_pclaim_rsp``
     - Code ``CLAIM_SCAN`` marks a scan answer. Its tag names the scan, and
       its pointer field holds a ``scan_ans_t`` with the sector, the mask of
       its valid lines with pointer 0, and the last and fail flags

The job ends with one of the status codes below. When several causes are
seen, the first in the table is reported.

.. list-table:: Job status
   :header-rows: 1

   * - Status
     - Cause
   * - ``COPY_MRAM_ERR``
     - An MRAM write response other than OKAY
   * - ``COPY_NODE_BAD``
     - A trie sector read by the copier failed its CRC or came with an error
       response, a child number was not below the interior or leaf count, or
       the read of a line that the walker allocated came with an error
       response
   * - ``COPY_EXHAUSTED``
     - The walker answered a claim with ``CLAIM_FAIL`` or failed a scan
   * - ``COPY_ABORTED``
     - ``i_abort`` during a ``COPY`` job
   * - ``COPY_OK``
     - None of the above

The copier reads DRAM through the shared recovery source and sets ID[5:4]
to 2'b10 itself. It writes MRAM as source 1 and uses the whole 6-bit ID. The
IDs are given below.

.. list-table:: Memory IDs
   :header-rows: 1

   * - Port
     - ID
     - Use
   * - DRAM
     - ``{2'b10, 2'b00, level}``
     - Sector reads of trie level 0 (root) to 3 (leaves, fold modes only)
   * - DRAM
     - ``{2'b10, 1'b1, tag}``
     - Line read under claim tag 0 to 7
   * - MRAM
     - ``{1'b0, ticket}``
     - Pool line write, ticket 0 to 31
   * - MRAM
     - ``{1'b1, ticket}``
     - Tag write of the same line

The MRAM read channel is tied off.

3 Operation
===========

3.1 Trie walk
-------------

The slot starts at ``META_BASE`` + slot x ``META_SLOT_PAGES`` pages, and the
leaf pool at ``META_INT_NODES`` x 1024 bytes after it. Both are computed in the
two cycles after a job is taken. The root is pushed as the first node of
level 0.

Each level reads the sectors of the node at the head of its node queue in
aligned INCR bursts, so no burst crosses a 4 KB boundary. A level issues a
burst only when its sector queue has room for all of the burst's beats,
because R is always taken. The sizes are given below.

.. list-table:: Level read-ahead
   :header-rows: 1

   * - Level
     - Burst
     - Sector queue
     - Bursts in flight
   * - Root, level 1, level 2
     - 8 beats
     - 16 x 97 bits
     - 2
   * - Leaf
     - 16 beats
     - 64 x 51 bits
     - 4

Bursts of one level share one ID, so their beats return in issue order. Every
beat is registered, checked against ``sector_crc`` with its pool, node and
sector position, and pushed to its level with a bad flag. The four levels
take turns on the read channel through a round-robin arbiter, and line reads
of the copy path go before all of them.

An interior level passes every non-zero child of a sector to the next level,
one child a cycle, with the page prefix built from the sector and position.
Children of level 2 are leaves and must be below the leaf count. All other
children must be below the interior count. In a ``COPY`` job the leaf level
issues no reads, and each leaf leaves the walk as a scan of its page
instead (3.2). A leaf sector is sent on when
either entry is valid or holds a pointer. A bad sector, or a child out of
range, stops the walk. The reads already issued are then drained and their
data dropped.

3.2 Copy
--------

Each leaf of the walk is sent to the walker as a scan of its page, with the
tag of a free scan buffer. There are two buffers, so one leaf is scanned
while the lines of the one before it are claimed. The walker steps through
the leaf's 32 sectors in its node cache, filling the leaf in one burst when
it is not resident. It answers every sector that holds a valid line with
pointer 0 with the mask of those lines, and the last sector in any case. The
buffer collects the masks, and its lines leave as candidates, lowest first,
while the scan still runs, because the walker answers the sectors in order.
Buffers are emptied in walk order, so lines are claimed in address order. A
scan fails when the walker has no walkable previous trie, and the job then
stops with ``COPY_EXHAUSTED``. A line that a forward took after its sector
was scanned is still a candidate, and its walker claim is answered
``CLAIM_SKIP``.

Every candidate takes one of 16 line slots, numbered {tag, bank}, and uses
the slot's claim tag at the interceptor, on its DRAM read and at the walker. The two slots of a tag may
share it only in different phases, so a slot waits when its sibling holds
the same tag in the phase it needs. A line passes through the steps below.

1. The line is claimed at the interceptor with the lowest tag that has no
   open claim and a free slot.
2. When ``i_claim_granted`` is high for the tag, the 4-beat DRAM read of the
   line and the walker claim are both requested. Neither waits for the
   other, and the walker claim is never sent before the grant.
3. Each beat is written to the slot in the line buffer and advances the
   slot's CRC-32C. The interceptor claim is dropped in the cycle after the
   fourth beat is buffered, whatever the walker has answered.
4. The walker's answer decides the buffered line. With ``CLAIM_ALLOC`` the
   tag CRC is finished one cycle later over the tag beat, with the CRC field
   zero, and the line joins the MRAM write queue. With ``CLAIM_SKIP`` the
   buffer is discarded, and the slot is free again.
5. The pool line is written at ``MRAM_POOL_BASE`` + p x 64 as one 4-beat
   burst, then its tag at ``MRAM_TAG_BASE`` + p x 16 as one beat. The slot is
   given back after its last data beat has been read for the W channel.

The interceptor claim therefore covers the grant, the DRAM latency and the
four data beats, but not the walker's latency. Answers may lag the data by
any time. Up to eight walker claims are outstanding, one per tag, and the
lines waiting for them keep their slots, so eight answers can be
outstanding while eight other lines are claimed and read. The line buffer
(``fj_ram_1r1w``) holds 64 x 128 bits. A line answered with ``CLAIM_SKIP``
or ``CLAIM_FAIL`` before its read was sent is not read, and its claim is
dropped at once.

Ordering is kept by the grant. A forward of an older write to the line
decides before that write lands, and so before the grant, and no write
lands between the grant and the buffered read. Whichever of the copy and a
later forward takes the pointer therefore carries the line's value at the
redo boundary.

An error response on a line read marks the slot. It is reported as a line
read error only if the walker allocates the line, in which case the pool
line stays unwritten. On a skipped line the error has no effect, because
the data is discarded.

An uncorrectable error in the line buffer is not reported by the copier.
The tag CRC is taken from the DRAM beats, so the corrupted copy fails its tag
check when it is used.

Each line written to MRAM holds one of 32 tickets until both of its write
responses are back. Tickets are taken in order, and the writer waits when the
next ticket is still in flight. ``o_cnt_copied`` pulses when the second
response of a ticket arrives and neither response was an error.

3.3 Folds, returns and capture
------------------------------

In ``FOLD`` and ``FOLD_FREE`` each leaf sector with a valid entry gives one
fold with the mask of its valid lines. ``FOLD_FREE`` also returns the pointer
of every entry that holds one, whether the entry is valid or not. Folds and
returns are held in output registers until taken.

``CAPTURE`` sends one fold with mask 2'b11 for every sector of every page of
every region with a non-zero page count, one fold a cycle. A ``FOLD`` or
``FOLD_FREE`` walk that meets a bad node drains its reads, finishes the leaf
actions already started and then runs the same capture. It ends with
``COPY_NODE_BAD``.

3.4 Stops
---------

A ``COPY`` job stops on ``i_abort``, ``i_halt``, a ``CLAIM_FAIL`` answer, a
failed scan, a bad node, a line read error on an allocated line or an MRAM
write error. After the stop no new interceptor claim, walker claim or scan
is issued. A scan already sent runs to its last answer, and its lines are
dropped. Every granted
claim is allowed to finish, because writes held by the claim would
otherwise never drain. The rules are listed below.

.. list-table:: Lines in flight at a stop
   :header-rows: 1

   * - State at the stop
     - Action
   * - Claim accepted, not yet granted
     - Waits for its grant and is then dropped without a read
   * - Granted, walker claim not yet sent
     - Finishes a read already sent, then drops and discards the line.
       Without a read it is dropped at once
   * - Granted, walker claim sent
     - Reads the line, drops the claim at the data and waits for the
       answer. An allocated line is written to MRAM

The job ends when every claim is dropped, every walker claim and scan has
its last answer and every MRAM write has its response. At a stop of the
engine the cluster holds back the copier's new MRAM writes but not its DRAM
reads, so the job does not end. Its claims, walker claims, scans and line
reads still close, and the cluster then resets the unit.

4 Verification
==============

The unit testbench (``dv/unit/copier``) runs on Verilator with the
assertions and on Icarus without them, because Icarus does not parse the
concurrent assertions. Verilator runs the full sequence with seeds 1 to 5.
Icarus runs the quick sequence, with a quarter of the trie pages, for seeds 1
and 2, because one quick run takes over 200 s of CPU time on Icarus.

A generator in the testbench builds a random trie in a build slot with its
own bytewise CRC-32C. Pages and lines are drawn at random over three regions,
node numbers are shuffled so that node order differs from address order, and
some entries carry a preset pointer or a stale pointer in an invalid entry.
The models are listed below.

.. list-table:: Models
   :header-rows: 1

   * - Model
     - Behaviour and checks
   * - DRAM
     - Random latency and gaps, beats of different IDs interleaved, an
       error response on a chosen allocated line or on every skipped line.
       In the out-of-order run, reads of different IDs also complete out of
       order. Checks that a line read is sent under its open, granted claim,
       that no burst crosses 4 KB and that a ``COPY`` job reads no leaf
       sector
   * - Interceptor
     - Random ready and grant delay. Checks that a tag is not claimed twice,
       that a drop follows the grant and the fourth data beat, that claims
       come in address order and that a claimed line was offered by a scan
       answer before its claim
   * - Walker
     - Random ready and answer latency, answers out of order. ``CLAIM_SKIP``
       for lines taken by a simulated forward, ``CLAIM_FAIL`` after a chosen
       number of allocations, fresh pointers otherwise. Checks that a walker
       claim follows the grant of its line, once per line and tag.
       A scan is answered from the trie model after the walker latency and
       the DRAM latency, then one sector every 3 cycles (plusarg
       ``SCAN_STEP``), as the walker steps through a leaf it has filled.
       Half of the lines that a simulated forward took are left out, as if
       the forward had written its pointer first, and a leaf sector that
       fails its CRC in DRAM fails the scan, as the walker loses its trie.
       Checks that scans come only in a ``COPY`` job, in address order and
       one per tag at a time
   * - MRAM
     - Random ready and latency, W only behind its AW, an error response on
       a chosen write. Checks that every write lands on the pool line or tag
       of a pointer that the walker model allocated

The order of the copy is checked against the model's own event times, as
listed below. Times are counted from the clock edge at which the copier
samples the event, and a wait behind other lines' reads or drops in the
same span is not counted.

.. list-table:: Order checks
   :header-rows: 1

   * - Check
     - Rule
   * - Read at the grant
     - Without backpressure the line read is accepted at most 2 cycles after
       the grant
   * - Drop at the data
     - The drop comes at most 3 cycles after the fourth beat is driven,
       whatever the walker has answered
   * - Read before the answer
     - With walker answers 60 to 100 cycles late, every line is read before
       its answer
   * - Allocated lines read
     - A line that the walker allocated is never dropped without its read.
       Without backpressure, no granted line is, unless it was granted less
       than 8 cycles before a stop
   * - Skipped lines
     - No MRAM write for a line answered with ``CLAIM_SKIP``, and a read
       error on such a line leaves the job at ``COPY_OK``

After each job the testbench checks the status, that the unit is idle, and
that no claim, read, answer or write is left open. It also checks that no
output is valid during reset and in the 20 cycles after it. The checks per
mode are listed below.

.. list-table:: Job checks
   :header-rows: 1

   * - Job
     - Checks
   * - ``COPY``
     - Every leaf scanned once. Every line offered by a scan claimed exactly
       once and no other line claimed. Every allocated pool line holds the
       DRAM line and a tag with the right line, pointer and CRC. Two writes
       and one count per line
   * - ``FOLD``
     - One fold per sector with a valid entry, with its mask, in address
       order
   * - ``FOLD_FREE``
     - As ``FOLD``, and the returns are exactly the non-zero pointers
   * - ``CAPTURE``
     - Every sector of every used region page exactly once, no trie read
   * - Stops
     - ``EXHAUSTED`` after the set number of allocations and on a failed
       scan of a leaf with a flipped bit, ``ABORTED`` with random and with
       prompt timing, a pause by ``i_halt``, ``MRAM_ERR`` with the failed
       line not counted, ``NODE_BAD`` on a read error of an allocated line,
       a flipped bit in a leaf (fold modes) or interior sector, and an
       interior count below a child, followed by a full capture in the fold
       modes
   * - Engine stop
     - ``i_halt`` while a granted claim is open, with MRAM taking no new
       write from then on. Within 20,000 cycles every interceptor claim,
       walker claim, scan and line read must close with no request left
       offered, while the job does not end. After a reset the unit runs a
       full copy of the same trie

The rate is measured on a ``COPY`` job with DRAM and MRAM latency 40, no
backpressure, a grant delay of 2 cycles and a walker latency of 3 cycles
(plusargs ``GRANT_DELAY``, ``WALKER_LAT`` and ``LINE_PCT``). It is job cycles
divided by lines copied, so it includes the start of the walk. The run fails
above 8 cycles per line when at least half of the lines of a leaf are valid.
The figures below are for seed 1 unless a range over seeds 1 to 5 is given,
with the copier reading the leaves itself (line read at the grant) and with
the leaves taken from walker scans.

.. list-table:: Copy rate
   :header-rows: 1

   * - Trie
     - Grants
     - Copier reads leaves (cycles per line)
     - Walker scans (cycles per line)
   * - 85 % of lines valid (default)
     - 2 cycles
     - 6.72 (6.70 to 6.76)
     - 6.38 (6.37 to 6.42)
   * - 85 % of lines valid
     - 0 to 40 cycles late
     - 8.97 (8.90 to 8.97)
     - 8.82 (8.75 to 8.82)
   * - 50 % of lines valid
     - 2 cycles
     - 7.01
     - 6.50
   * - 20 % of lines valid
     - 2 cycles
     - 8.05
     - 7.44
   * - 5 % of lines valid
     - 2 cycles
     - 17.08
     - 23.70

A sparse trie is bound by the scans. In the testbench each scan takes the
walker latency, the DRAM latency and 3 cycles for each of the 32 sectors,
and two scans run at a time, however few lines the leaf holds.

Every claim is held from its acceptance until its line data is buffered, and
eight claims are open at a time, so a dense copy takes about one eighth of
the mean claim hold per line. The hold is the grant delay, the DRAM latency
and the four data beats. The walker latency does not add to it, as the
figures below show for seed 1 at 85 % of lines valid.

.. list-table:: Copy rate against claim latency
   :header-rows: 1

   * - Grant delay
     - Walker latency
     - Copier reads leaves (cycles per line)
     - Walker scans (cycles per line)
   * - 2
     - 3
     - 6.72
     - 6.38
   * - 2
     - 20
     - 6.72
     - 6.38
   * - 2
     - 50
     - 6.73
     - 6.65
   * - 20
     - 3
     - 8.84
     - 8.63
   * - 20
     - 50
     - 8.84
     - 8.64

Three more ``COPY`` jobs follow the rate run. In the out-of-order run grants
come 0 to 40 cycles after the claim, the walker answers in 1 to 12 cycles,
and every DRAM read has its own latency of 20 to 120 cycles, so line reads
of different tags overtake each other (plusargs ``LATE_GRANT_MAX`` and
``LATE_DRAM_MAX``). That run fails when fewer than 7.5 claims are open on
average in the cycles in which a line waits for a tag, or when the rate
exceeds 1.25 times one eighth of the mean claim hold plus one cycle. In the
slow-answer run the walker answers 60 to 100 cycles after each claim, so
the eight walker claims in flight set the rate. The results are given
below.

.. list-table:: Copy with late grants, out-of-order reads and slow answers
   :header-rows: 1

   * - Run
     - Mean claim hold (cycles)
     - Cycles per line
   * - Out of order, copier reads leaves
     - 98.2 to 99.0
     - 12.59 to 12.72
   * - Out of order, walker scans
     - 97.5 to 98.4
     - 12.58 to 12.63
   * - Slow answers, copier reads leaves
     - 50.5 to 50.7
     - 11.49 to 11.58
   * - Slow answers, walker scans
     - 49.2
     - 10.98 to 11.19
