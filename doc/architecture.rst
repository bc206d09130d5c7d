=============================
Dungun-LDPC microarchitecture
=============================

The block is one clock domain at 400 MHz. Each datapath moves one 256-bit block column
a cycle, and a 32-byte aligned AXI beat of the information part is one column,
so we call this the column stream. The interface seen at the ports and registers is
specified in *Dungun-LDPC interface specification*. This note describes how the RTL
implements it.

Units and data flow
===================

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Job
   * - ``dgn_regs``
     - APB4 registers, interrupts, statistics and error log views
   * - ``dgn_code_table``
     - Four code slots, enable check, use counts, write protection, read ports for the
       loader, the flipping core and the encoder
   * - ``dgn_job_engine``
     - Ring fetch, descriptor checks, 64-entry job table, dispatch, abort, completion
       writes, halt and resume
   * - ``dgn_axi_mgr``
     - AXI4 read and write paths, client arbitration, burst splitting, IDs, error
       responses
   * - ``dgn_rate_match_in``, ``dgn_rate_match_out``
     - Image bytes to columns and back, shortening and puncturing
   * - ``dgn_crc32``
     - zlib CRC-32 over 256 bits a cycle
   * - ``dgn_encoder``
     - Parity accumulation for encode jobs
   * - ``dgn_bf_decoder``
     - Fast-path loader, syndrome builder, channel planes, flip plane, flipping core
   * - ``dgn_result_writer``
     - Fast-path output, CRC check, corrected-bit count, statistics
   * - ``dgn_ms_decoder``
     - Min-sum engine with soft combiner, check-node unit, APP memory and layer
       sequencer (not built)

Data flow of a decode on the fast path:

#. The job engine fetches the entry, checks it, takes a tag and a slot use count, and
   queues the job for the fast path.
#. The loader reads image 0 through the AXI manager. The input rate matcher turns the
   beats into information columns and realigned parity columns, and the syndrome builder
   folds each column into the syndrome set of the plane being loaded.
#. The flipping core decodes on the other plane while the next sector loads.
#. The result writer streams the corrected columns through the output rate matcher and
   the CRC to the destination and answers the engine after the last B response.
#. The engine commits the result, writes the completion entry, and frees the tag and
   the use count when its write is answered.

An encode follows the same path through the encoder instead of the decoder.

Fast path
=========

Loader and syndrome builder
---------------------------

The loader requests ceil(L/32) beats of image 0 in one transfer. ``dgn_rate_match_in``
emits columns 0 to n_info - 1 with the shortened bytes of a partial column zeroed, then
the MB parity columns realigned by a four-way byte shift (S + M mod 32 is 0, 8, 16 or
24), with the punctured bytes of the last one zeroed.

Each column is written to the loading channel plane. Its circulants (one per group for an
information column, two or three for a parity column) were read from the code table
ahead of the data by ``dgn_ct_prefetch``, which keeps up to three columns queued, and the
syndrome builder XORs ``rotr(column, s)`` into row r of the loading syndrome set. The
same table reads fill the flipping core's copy for the loading plane. A column's circulants lie in distinct groups,
so the four group banks of the syndrome each take at most one update a cycle. A beat
with a read error marks the job, which then hands ``BF_READ_ERR`` to the writer.

Channel planes and syndrome sets
--------------------------------

Two channel planes of 150 x 256 bits double-buffer the input, and each has a
syndrome set of up to 20 x 256 bits. The loader fills one plane while the core works on
the other. The channel plane keeps the read data unchanged for the whole job.

Flip plane
----------

The working memory is a single flip plane with one bit per codeword bit, organised as
19 words of 2,048 bits (eight columns). Each word has a valid bit, and all valid bits
clear at job start, so a word reads as zero until it is first written. This avoids a
clearing pass over 38.9 kbit.

Flipping core
-------------

The core takes one word (eight block columns) a cycle. For each of the 32 circulants of
the word it selects the row within the group, rotates the syndrome row left by the
shift, counts the unsatisfied checks per bit over the groups, adds the current flip bit,
compares with the weight-adjusted threshold and flips. The flips are rotated back and
XORed into the rows, where up to eight lanes can land on one row in the same cycle.
The circulants come from the copy of the job's channel plane, so the core never waits for
the table's read port. Parity columns go through the same lanes as information columns.
The code table gives
p1 to p(MB-1) shift 0 and p0 the shift x at rows 0 and MB-1, so the lanes need no
separate parity path. A shift-free path for the parity words would save little, because
every lane also serves information columns.

The exact decision rule, including the one-word lag, the weight-adjusted threshold and
the treatment of shortened and punctured bits, is given once in *Dungun-LDPC interface
specification*, section *Bit-flipping decoder*. The model follows that text.

One-word lag and iteration drain
--------------------------------

The path from syndrome read to syndrome write takes two cycles, so word k + 1 decides
before the flips of word k are in the syndrome. We keep that lag as part of the
algorithm rather than stall, because a stall would halve the issue rate.

At the end of each iteration the core stops issuing until the last word's flips have
landed and the zero test on the syndrome has been taken. Without this drain, heavy
shortening (a few issue cycles per iteration) would let a column read its checks before
its own flips landed, and the decoder could oscillate. An iteration therefore takes the
number of words in the list plus the drain, about 20 cycles at full size.

Punctured start values
----------------------

Punctured bits are the only unknown bits of their checks in the last parity row. After
the load, one step sets their flip bits from row MB-1 of the syndrome and removes them
from rows MB-1 and MB-2, so the iterations start from values that satisfy the last row.

Stop rule
---------

The core stops after the drain that finds a zero syndrome, or after the iteration that
reaches the cap. A job that fails releases both planes at once. The syndrome weight is
counted from the syndrome set, and the outcome goes to the result writer as
``BF_CONVERGED``, ``BF_FAILED``, ``BF_READ_ERR`` or ``BF_ABORTED``.

Result writer
-------------

For a converged job the writer reads columns 0 to n_info - 1 from the decoder (channel
XOR flip, shortened bits zero, two cycles of read latency, one request a cycle) and
streams them through ``dgn_rate_match_out`` and ``dgn_crc32`` to the destination. It
also reads the flip bits of the parity columns, with the punctured positions masked, so
that CORRECTED covers all stored bits. The decoder keeps the plane until the writer
signals done. For other outcomes the writer writes nothing.

The writer answers the job engine after the last B response of the job, with the status
``OK``, ``CRC_MISMATCH``, ``UNCORRECTABLE``, ``READ_ERROR``, ``WRITE_ERROR`` or
``ABORTED``, and counts the statistics.

Decode and write-out share the flip plane and run one after the other, about 100 + 130
cycles for a 4 KiB sector at four iterations. With the load overlapped and 50%
backpressure on both AXI paths a sector takes about 370 cycles, inside the 546 cycles
a 4 KiB sector may take at 3.0 GB/s and 400 MHz.

Encoder
=======

The encoder takes one information column a cycle from ``dgn_rate_match_in`` and keeps
one 256-bit accumulator per block row. Its circulants are read ahead through its own
``dgn_ct_prefetch`` queue. For each information circulant (r, s) of the
column it folds the column into row r, so after the last column

* lambda_r = XOR over the information circulants (r, s) of ``rotr(x_c, s)``.

The parity then follows from the dual-diagonal structure:

* p0 = XOR of lambda_r over all rows r,
* p1 = lambda_0 XOR ``rotr(p0, x)``,
* p(j+1) = lambda_j XOR pj, XOR p0 as well when j = m, for j = 1 to MB - 2.

Row MB - 1 then holds by construction. The p0 reduction XORs the row accumulators in one
cycle of its own state, and the chain is one column a cycle, so the parity is out well within 40 cycles of the last
input beat. The information columns go to the output rate matcher as they arrive, the
parity columns follow, and the CRC is taken over the input data and metadata.

The encoder keeps separate accumulators instead of sharing the loader's syndrome builder,
so an encode job never stalls a decode load.

Jobs overlap. The encoder holds one more command beside the job it encodes and requests
that command's source once the current job has read all of its columns. Earlier would
park the next job's beats at the head of the shared read data path for up to a whole
sector and hold back the fast path. A job starts when the previous one has handed its
last beat to the write client, so the beats of two jobs never interleave. A finished job
waits in a two-entry queue (tag, CRC, read error) for its write response, and responses
leave in job order. Back-to-back 4 KiB encodes at 80-cycle read latency take about 215
cycles each for 130 input beats.

Job engine
==========

* Fetch. The ring client reads up to four 64-byte entries in one transfer, never past
  the tail, the end of the ring or the number of free tags, while the engine is neither
  halted nor disabled. The head advances when an entry has been checked.
* Job table. 64 tags, each holding the CID, the slot and the busy, aborted, committed
  and use-count marks in flops. The captured parameters sit in a descriptor store and
  the results in the completion store, both in ``dgn_ram_1r1w``.
* Dispatch. Encode and fast-path decode jobs go to their units through FIFOs in fetch
  order. Jobs rejected at fetch, jobs caught by a pending abort and min-sum-first jobs are
  committed at fetch.
* Abort. A write compares the CID with all 64 tags in one cycle. A miss is latched with
  the submission tail and compared with each entry as it is fetched. The engine
  broadcasts an aborted tag to the units, which may stop early but still drain their
  AXI traffic and answer once.
* Completion. Committed tags enter a 64-deep finish FIFO. The completion writer builds
  the 16-byte entry and writes it as one beat with a 16-byte strobe. On its response the
  tag and the slot use count are released.
* Halt. An error on a ring access stops fetch and completion writes until resume, and
  the failed access is retried.

AXI manager
===========

The read path arbitrates among the four read clients (loader, ring, encoder, min-sum
in that priority), splits each transfer into bursts of at most 16 beats that never cross
512 bytes, and keeps at most 16 bursts outstanding (two for the min-sum reader). R beats
route by ``RID[3:2]`` to a shared beat bus with one valid per client, and each client
gets its beats in request order. ``RREADY`` follows the ready of the client that owns the
beat.

The write path stages each client's data until a whole burst is buffered and then
arbitrates per burst (fast path, completion, encoder, min-sum). The granted burst is
loaded into the AW register and queued for W in the same cycle, so its W beats can go out
before, with or after its AW handshake. W bursts keep the AW order and are never
interleaved. B responses are counted per transfer, and each transfer gets one response
with an error flag. At most 16 write bursts are outstanding. Each error response also
produces a one-cycle event for the error log.

Registers and code table
========================

``dgn_regs`` decodes APB, keeps the configuration registers and forwards slot accesses
to ``dgn_code_table`` as requests, which is why those accesses may have wait states.
The register values a job needs are captured by the engine at fetch.

The code table holds, per slot, 130 columns of four 11-bit entries (row index and shift)
plus MB, m and x in flops. The columns sit in one RAM with no reset image. Columns 0 to
127 of every slot go to 16 register files of 32 x 46 (``SMALL_RF``), and columns 128 and
129 to an 8-row flop tail. A written bit per column and slot, reset to 0, is set by the
first window write to the column. That write merges into zeros, and later writes read the
column, replace one entry and write it back in the next cycle. The written bit is looked
up when the request arrives, which keeps it off the write data path.

The RAM has one read port, with the read data valid the cycle after a granted request.
The priority is fixed:

#. the fast-path loader, which is always granted,
#. the encoder,
#. the min-sum view build (``ms_req_valid_i``, ``ms_slot_i``, ``ms_col_i``, with
   ``ms_circs_o`` the cycle after ``ms_req_ready_o``),
#. the enable walk,
#. window reads and writes.

The loader and encoder share the AXI read data, so together they need at most one read a
cycle. Each reads ahead through a three-entry prefetch queue, which absorbs the cycles
where both want the port. Requests for parity columns are always ready, because their
circulants come from MB, m and x without a read. Every column port answers with the full
view of the column, parity circulants included.

The flipping core reads eight columns a cycle from ``dgn_code_copy``, one copy of the
information entries per channel plane in 16 flop arrays of 16 or 17 rows. The loader's
table reads fill the copy of the plane it loads, so a job on the other plane (for
example one that fails and runs to its cap) never forces a refill, and the min-sum view
build never delays the fast path. Parity lanes are built from MB, m and x a cycle early,
so the core sees a register or a copy read behind one select.

The enable walk reads the slot one column at a time at its priority, stages each column
in a register and counts circulants per row in the next cycle. A slot with any column
unwritten is rejected with ERR 5 without a walk. Window writes to a checking slot fail
with PSLVERR, so nothing changes behind the walk.

Storage wrappers
================

Addressed arrays sit behind three wrappers, which map them to the ASAP7 macros. Stores
that every cycle reads in parallel are plain flops in their units: the flip plane, the
syndrome sets, the code table's slot registers and written bits, the job table's per-tag
fields and the encoder's row accumulators. ``dgn_ram_1rw`` is ready for the min-sum edge signs and is not used yet.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Wrapper
     - Behaviour
   * - ``dgn_ram_1r1w``
     - One read and one write port. Read data is valid the cycle after the read enable
       and held until the next read. A read and a write of one address in the same
       cycle return the old value. Contents are not reset.
   * - ``dgn_ram_1rw``
     - One port, read when enabled and not writing, one cycle of latency
   * - ``dgn_fifo``
     - Flop storage, first-word fall-through, flush, ready while not full

``dgn_ram_1r1w`` maps by size:

* arrays of at most 4,096 bits, or fewer than 64 rows, stay in flops,
* otherwise floor(DEPTH/128) blocks of 128 rows go to ``fakeregfile_128x64`` macros,
  with the width split into 64-bit slices,
* the remaining rows go to ``fakeregfile_32x46`` macros when ``TAIL_RF`` = 1, or to flops
  otherwise. The descriptor and completion stores of the job engine use ``TAIL_RF`` = 1,
  and so will the APP memory,
* with ``SMALL_RF`` = 1 no 128 x 64 macro is used, and all rows go to 32 x 46 macros. The
  code table uses this, because 128 rows of 44 bits fill four 32 x 46 macros (5,888 bits)
  but waste most of a 128 x 64 one (8,192 bits).

Simulation uses behavioural models of the macros written for this project.

Storage budget
==============

The requirement is at most 20 bits of SRAM and flops per bit of the 38,400-bit
rate-0.867 codeword, that is 768,000 bits, with macros counted at full capacity.

.. list-table::
   :header-rows: 1
   :widths: 38 44 18

   * - Store
     - Shape
     - kbit
   * - APP memory (not built)
     - 128 x 1,792 in 128 x 64 register files, 22 x 1,792 in 32 x 46 register files
     - 286.8
   * - Edge signs (not built)
     - 561 x 256
     - 143.6
   * - Row state, fresh bits, last writers, scoreboard (not built)
     - 20 x 256 x 15 and per-column bits
     - 77.7
   * - Channel planes
     - 2 x 150 x 256
     - 76.8
   * - Flip plane
     - 19 x 2,048
     - 38.9
   * - Syndromes
     - 2 x 20 x 256
     - 10.2
   * - Encoder parity
     - 20 x 256
     - 5.1
   * - Code tables
     - RAM of 4 slots x 130 x 44 in 16 register files of 32 x 46 and an 8-row flop tail
       (23.9), two flipping-core copies (11.4), min-sum view of one job (9.1, not built)
     - 44.4
   * - Job table
     - 64 tags
     - 16
   * - Pipelines, FIFOs, registers
     - 
     - 60
   * - Total
     - 
     - 759.4

These are planning figures for the whole block. The synthesis target (``make synth``)
counts the bits of the synthesized netlist, flops plus macro capacity. Without the
min-sum engine it counts 218,121 bits. Macro waste and pipeline growth must fit in the
remaining 8.6 kbit of the plan, and the table is recounted when the min-sum engine lands.

Moving the code table from 22,880 reset flops with four read ports into register files
changed the synthesized block as follows:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - ``make synth``
     - Flop table
     - Table in register files
   * - Flops
     - 118,139
     - 108,425
   * - 128 x 64 register files
     - 8
     - 8
   * - 32 x 46 register files
     - 14
     - 30
   * - Counted bits
     - 204,283
     - 218,121
   * - Cell area, macros included
     - 121,406 um2
     - 110,239 um2
   * - Slack at 2.5 ns, layout estimate
     - 9 ps
     - 7 ps
   * - Worst slack at 2.5 ns, before placement
     - 264 ps
     - -54 ps

The count grows by 13.8 kbit because the 16 new macros count at full capacity and the
flipping core keeps two copies in flops. The area falls by 11,167 um2 (9%), mostly in the
read multiplexers of the old four-port table. Synthesis spends spare time on area until
its layout estimate is just met, so the slack before placement moves between runs. It
now fails by 54 ps on the APB read data path from ``paddr_i`` to ``prdata_q`` in
``dgn_regs``, which this change did not touch, and no code-table path is among the ten
worst.

Timing paths to watch
=====================

At 2.5 ns the slow corner fits about two 32-bit adds. These paths take two or more
stages:

* the flipping core (select, rotate, count, compare, rotate back, XOR), which is where
  the one-word lag comes from,
* the syndrome zero test over up to 5,120 bits at the iteration drain,
* the 256-bit CRC (two cycles of latency),
* the encoder's p0 reduction over up to 20 rows, which fits in one cycle,
* the 64-way CID compare of an abort,
* the min-sum pass (add, rotate, subtract, compare), once it is built.

Min-sum engine
==============

Not built in this version. What follows is the part of the design that is fixed.

Soft-bit codes
--------------

Channel values and stored check-node minima use a 4-bit soft-bit code. The code
quantizes tanh(LLR/2) with linear bins whose edges lie at +-i/2^(m-1) for an m-bit
sign-magnitude code, with the bin value at the bin centre, as in S. L. Howard,
V. C. Gaudet and C. Schlegel, "Soft-Bit Decoding of Regular Low-Density Parity-Check
Codes", section IV (Results). In the LLR domain this is fine near zero and coarse at
large magnitudes. Posteriors (APP) are 7 bits, and a constant table turns a soft-bit code
into its 7-bit value. The scale of the APP units is set by the precision sweep reported
in the README.

Schedule and update
-------------------

* Layers go group by group (all rows of group 0, then groups 1, 2 and 3). Rows of a
  group share no column.
* Updates are deferred. The APP memory holds, for each column, its posterior less the
  check message of the last row that wrote it, in that row's rotation. One pass per
  circulant reads Q, adds the new message of the column's last writer, rotates by the
  difference of the two shifts, subtracts this row's old message, feeds the check-node
  unit and writes back.
* The last writer of each column is kept per column and read by every pass. After the
  input passes a column has none, and it takes message 0 and shift 0.
* Each row has a fresh bit, set at job start and cleared at its first commit, so a row's
  first use takes old message 0 and never reads stale row state or edge signs.
* Messages are offset min-sum. The offset (``MS_OFFSET`` as captured) is subtracted from
  the dequantized minima, saturating at zero.
* On equal magnitudes the lower static position in the row becomes the first minimum,
  so stalls and reordering never change a decision.
* Row state per row and lane holds the two minima as soft-bit magnitude codes, the
  static position of the first minimum (6 bits, which is why rows of more than 64
  circulants are rejected) and the sign product.

Hazards
-------

A scoreboard marks a column pending from its read to its write-back, and a row from its
start to its commit. A circulant issues only when its column and its column's last
writer are both clear. Otherwise the sequencer takes a later circulant of the layer, and
it stalls only when none is ready. Check and output passes obey the same scoreboard.

Termination and release bound
-----------------------------

An iteration whose read-time checks all pass is followed by a check pass with writes
disabled, which computes the exact syndrome from each column's last writer. A zero
syndrome ends the decode and anything else resumes it. At the cap the same pass gives
the final syndrome weight. An abort takes effect at the next layer boundary.

The release bound of a failing job is cap x (iteration + check pass) + input passes +
output pass. One iteration of the rate-0.867 code is about 561 cycles plus stalls, so 30
iterations with input and output passes take about 20,000 cycles, and up to about
37,000 when every iteration is followed by a check pass.

Views and images
----------------

The engine builds its views of the code from the code table at the start of every
min-sum job, never at slot enable. It reads through the table's min-sum port, below the
loader and encoder, during the input pass of the first image. It fetches the images itself at low priority with at
most two read bursts outstanding, has a separate output context, and holds no
fast-path resource. Soft combining happens in place in the APP memory, and the output
pass is followed by a count pass that reads image 0 again for the corrected-bit count.
