.. ============================================================================
.. common.rst : common RTL library
.. ============================================================================

==============
Common Library
==============

1 Design
========

The common library holds the small blocks that every unit shares: a SECDED
encoder and decoder, two RAM wrappers with ECC and a scrubber, a flop FIFO, a
skid buffer and a round-robin arbiter. Every block uses ``i_clk`` and the
synchronous active-low reset ``i_rst_n``. Concurrent assertions are compiled
when ``FJ_ASSERT`` is defined.

The modules and their parameters are listed below.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Parameters
     - Function
   * - ``fj_secded_enc``
     - ``DATA_W``
     - Extended Hamming check bits, ``ecc_bits(DATA_W)`` wide, combinational
   * - ``fj_secded_dec``
     - ``DATA_W``
     - Syndrome, single-bit correction, double-bit detection, combinational
   * - ``fj_ram_sp``
     - ``DATA_W``, ``DEPTH``
     - Single-port RAM with ECC, init sweep and scrubber
   * - ``fj_ram_1r1w``
     - ``DATA_W``, ``DEPTH``
     - One read and one write port, same ECC, init and scrub
   * - ``fj_fifo``
     - ``WIDTH``, ``DEPTH``
     - Flop FIFO, first-word fall-through, ``o_ready`` is not full
   * - ``fj_skid``
     - ``WIDTH``
     - Two-entry skid buffer, both directions registered
   * - ``fj_rr_arb``
     - ``N``
     - Round-robin arbiter, combinational grant, registered priority

2 SECDED Code
=============

Data bit *i* is placed at the *i*-th codeword position (counting from 1) that
is not a power of two. Check bit *j* is the parity of every data bit whose
position has bit *j* set, and the top ECC bit is the parity of all data and
check bits. The decoder recomputes the check bits, so the syndrome is the
position of a single flipped bit. A single error is an odd overall parity
with a syndrome inside the codeword. It is corrected in ``o_data``. An even
parity with a non-zero syndrome, or an odd parity that points past the
codeword, is reported on ``o_double``.

3 RAM Wrappers
==============

3.1 Normal Operation
--------------------

Each word is stored as data plus check bits. Read data appears the cycle
after the read request and is held until the next user read, including across
scrubber reads. ``o_rdata`` is corrected, while ``o_rdata_raw``,
``o_rd_single`` and ``o_rd_double`` come from the same stored word, so a
reader can compare raw bits while the syndrome is checked in parallel. A
user write is encoded on the way in.

The two-port SRAM macros of the PDK return undefined data when one word is
read and written in the same cycle. A user of ``fj_ram_1r1w`` must therefore
never read the word it writes in that cycle. It either drops the read and
takes the written word instead, or holds the read off. The behavioural array
makes such a read visible. It returns X in Icarus, and in Verilator, which
has no X, it returns the old word with bits 0 and 1 inverted, which the
decoder reports as a double error. An assertion flags every collision at the
user ports and at the array.

3.2 Initialisation
------------------

After reset the wrapper writes zero data with valid check bits to one word
per cycle. ``o_init_done`` rises after exactly ``DEPTH`` cycles. A user access
before that is a protocol error and is flagged by an assertion.

3.3 Scrubber
------------

Each ``i_scrub_tick`` requests one scrub step. A tick that arrives while the
user holds the read port is remembered until the port is idle. The step reads
the next word, checks it in the following cycle, and pulses ``o_scrub_corr``
or ``o_scrub_uncorr`` one cycle after that. A single error is written back
corrected on the next cycle in which the write port is idle. The write-back
is cancelled if the user writes the same word at any point between the scrub
read and the write-back, because the user data is newer. A double error is
reported and left in place.

The scrubber never collides with the user either. A step whose word is
written by the user in the scrub read cycle does not read the array. The
step still counts, reports nothing and arms no write-back, because the word
has just been rewritten. A write-back waits while the user reads the word it
is due to write.

The scrub timing is summarised in the table below, with the scrub read in
cycle *t*.

.. list-table:: Scrub step timing
   :header-rows: 1

   * - Cycle
     - Action
   * - *t*
     - Scrub read (user read port idle)
   * - *t* + 1
     - Decode, write-back armed on a single error
   * - *t* + 2
     - ``o_scrub_corr`` or ``o_scrub_uncorr`` pulse, earliest write-back

3.4 Test Access
---------------

The array is the unpacked variable ``mem`` with words laid out as
``{ecc, data}``. Outside synthesis each wrapper also has the task
``flip_bit(addr, bit_index)``, which inverts one stored bit (data bits first,
then check bits). Testbenches use it to inject errors. It adds no ports.

4 FIFO, Skid Buffer and Arbiter
===============================

``fj_fifo`` takes a word when ``i_valid`` and ``o_ready`` are both high and
presents the oldest word on ``o_data`` while ``o_valid`` is high. A push and a
pop in the same cycle are allowed when the FIFO is neither full nor empty.
``DEPTH`` need not be a power of two.

``fj_skid`` has a registered ``o_valid``, ``o_data`` and ``o_ready``. It
passes one word per cycle when the output is never stalled and holds up to
two words.

``fj_rr_arb`` grants the lowest requester at or above the one after the last
winner, wrapping round. The grant is combinational from ``i_req``. The
priority moves only when ``i_take`` is high, so a grant that is not used keeps
its priority. The caller must hold ``i_req`` stable while it waits for the
grant to be used if it needs a stable grant.

5 Assertions
============

The concurrent assertions are listed below.

.. list-table:: Assertions
   :header-rows: 1

   * - Module
     - Property
   * - ``fj_ram_sp``, ``fj_ram_1r1w``
     - No access before ``o_init_done``
   * - ``fj_ram_1r1w``
     - No read of the word written in the same cycle, at the user ports and
       at the array
   * - ``fj_ram_sp``
     - At most one array access a cycle
   * - ``fj_fifo``
     - No push when full, no pop when empty
   * - ``fj_skid``
     - Output held while stalled, no skid entry without an output entry
   * - ``fj_rr_arb``
     - Grant one-hot and requested, no take without a request

6 Verification
==============

The testbench ``dv/unit/common/tb_common.sv`` runs on Verilator and Icarus
(``dv/unit/common/run.sh``). It checks every single-bit flip of random
64-bit words and random double flips against the expected flags, runs random
traffic on both RAM wrappers against an array model, injects single errors
in data and check bits and a double error, and checks scrub correction,
write-back cancellation and held read data. The random traffic on
``fj_ram_1r1w`` often writes the word the scrubber reads next, and directed
cases check a skipped scrub step and a write-back held off by user reads.
A second Verilator build without assertions, and the Icarus run, read a word
in the cycle it is written and expect a double error and X respectively.
The FIFO (depth 3), skid buffer and arbiter are run with random traffic
against queue and pointer models.
