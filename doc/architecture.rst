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
     - Fast-path decoder: wires ``dgn_bf_control``, ``dgn_bf_core`` and ``dgn_bf_flip_plane``
   * - ``dgn_bf_control``
     - Loader, channel planes, plane states, dispatch to the core, reports and column reads
   * - ``dgn_bf_core``, ``dgn_bf_lane``, ``dgn_bf_syndrome``
     - Flipping core with its eight lanes and the two syndrome sets
   * - ``dgn_bf_flip_plane``
     - Flip plane of one bit per codeword bit
   * - ``dgn_result_writer``
     - Fast-path output, CRC check, corrected-bit count, statistics
   * - ``dgn_ms_decoder``
     - Min-sum engine: wires ``dgn_ms_shell``, ``dgn_layer_seq`` and ``dgn_ms_datapath``
   * - ``dgn_ms_shell``
     - Stage control, decode command, intake, output and soft combining
   * - ``dgn_ms_intake``
     - Min-sum job intake, abort, image list check, image reads and input passes
   * - ``dgn_ms_output``
     - Min-sum decision FIFO, output and count passes, response
   * - ``dgn_soft_combine``
     - Region counts of up to five images, LLR table, channel values of a column
   * - ``dgn_layer_seq``, ``dgn_ms_view``
     - Code view of a stage, layer order, scoreboard, issue window, termination
   * - ``dgn_ms_datapath``
     - Wires ``dgn_ms_pass`` and ``dgn_ms_cnu``
   * - ``dgn_ms_pass``
     - Pass pipeline with ``dgn_app_mem`` and ``dgn_circ_shift``
   * - ``dgn_ms_cnu``
     - Check-node unit with ``dgn_ms_msg``, row state and edge signs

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

The syndrome sets (``dgn_bf_syndrome``) are instantiated in the flipping core, so that
the core's read of a set and its update of it both stay within the core's layout unit.
The loader's columns, circulants, set and valid reach them from its registers, and its
clear is registered in ``dgn_bf_control`` before it crosses.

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

Estimate images
---------------

An estimate image loads like a sector and takes its plane in turn, so the core weighs one
image while the next loads. The loader also counts the ones of the column stream, which
already holds zeros at the shortened and punctured positions, in four registered 64-bit
quarters and then one 16-bit count per plane. Each plane keeps its own count because the
next image starts to load before the previous one is reported. For an estimate the core
takes a cap of 0, so it runs the punctured start and the syndrome weight and no
iteration. The image is reported with its weight, its ones and its index, and its plane
is freed when the writer takes the report, as for a failed decode. These add 92 flops.

Stop rule
---------

The core stops after the drain that finds a zero syndrome, or after the iteration that
reaches the cap. A job that fails releases both planes at once. The syndrome weight is
counted from the syndrome set one row a cycle, through the row select of lane 0, which is
idle during the count. The core gives the lane the four rows of the block that holds the
counted row, with zero shifts, and takes the counted row from the lane's views. No select
of the count's own spans the 5,120 bits of the set. The outcome goes to the result writer as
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
``ABORTED``. The statistics sit in a child module, ``dgn_result_stats``, which counts
the writer's own answers and the min-sum answers that the job engine takes. A min-sum
answer marked as an XOR job's (``ms_stat_xor_i``) is never counted.

Decode and write-out share the flip plane and run one after the other, about 100 + 130
cycles for a 4 KiB sector at four iterations. With the load overlapped and 50%
backpressure on both AXI paths a sector takes about 370 cycles, inside the 546 cycles
a 4 KiB sector may take at 3.0 GB/s and 400 MHz.

Estimates
~~~~~~~~~

An estimate reaches the writer as one report per image, back to back from image 0. The
writer takes each report at once and reads no columns, and sends no done, because the
decoder frees an estimate image's plane when the report is taken. Two
flags gather over the images of the job (an image aborted, an image with a read error).
On the last image the writer queues the response, and when neither flag is set it also
queues a record write in the output queue.

The weight and ones of each image go to ``dgn_estimator``, which works in stages:

* intake: the image is written into five weight and five ones registers. Image 0 clears
  the others, so images past NIMG read as 0, and captures B and MB,
* check, one cycle later: the ones band (3B <= 8 ONES <= 5B) and the weight limit
  (112 MB) by shifts and adds, which sets the image's PART bit,
* scan, one cycle later: the image's weight against the least so far, which keeps FIRST
  and the end of the run of equal least weights,
* after the last image: EDGE_LO, EDGE_HI, COUNT and FEW from the PART bits, and, when
  the offset applies, a restoring division of 8|a - c| + D by 8D, 4D and 2D, one
  quotient bit a cycle.

The record is offered four cycles after the last image is taken, or eight when the
divider runs. No stage has more than about two 19-bit adds in a row. From the last image
of an estimate until its record has gone out the writer takes no report at all, so its
ready depends on registers only.

A record entry waits at the head of the output queue for the record and then holds the
output context for its request and its one beat only, so a decode queued behind it
starts streaming as soon as the beat is taken. The record's least weight goes into a
two-entry queue that the response takes from when the B response arrives, which frees the
estimator for the next estimate before that. An estimate answers ``ESTIMATED`` with
SYNDROME = LEAST, ``WRITE_ERROR``, ``READ_ERROR`` or ``ABORTED``, and never enters the
statistics. An abort that reaches the job after its last image is settled by the job
engine at the response handshake, as for a decode, so the record may already have been
written then.

The record beat is selected into the write data by one copy of the select register per
dword, because a single select drove all 289 data and strobe bits through a buffer tree
that took most of the output's share of the period. Synthesis of the writer alone
(``make pnr-syn-result_writer``) counts 2,573 flop bits, 298 more than without estimates
(242 in the estimator, 56 in the writer), and meets 2.5 ns with 263 ps to spare, the
estimator's latest path being the divider set-up.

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
cycle of its own state, and the chain is one column a cycle, so the encoder hands its last
parity beat to the write side at most 30 cycles after its last input beat (``make
test-encoder``, both seeds). The information columns go to the output rate matcher as they
arrive, the parity columns follow, and the CRC is taken over the input data and metadata.

Once the last information column has entered the output stage, the beats left come one a
cycle apart from at most ``ENC_STREAM_GAPS`` = 3 cycles: the SUM and HEAD bubbles and a
partial last column held for p0. The encoder raises ``wr_stream_o`` (a flop) from then
until its last beat is taken, and the assertion ``StreamGaps_A`` checks the gap count.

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
  halted nor disabled. The head advances when an entry has been checked. An entry
  passes three check stages, and its second beat is taken only while one of them is
  empty, so the ready of the ring beats comes from flops and not from this cycle's
  allocation.
* Job table. 64 tags, each holding the CID, the slot and the busy, aborted, committed
  and use-count marks in flops. The captured parameters sit in a descriptor store and
  the results in the completion store, both in ``dgn_ram_1r1w``.
* Dispatch. Encode, fast-path and min-sum jobs go to their units through FIFOs of tags
  in fetch order. The min-sum engine takes one stage command at a time, and the next
  command waits in its register until the stage in flight has answered, so the engine
  knows the stage of every answer. Jobs rejected at fetch and jobs caught by a pending
  abort are committed at fetch.
* Escalation. A fast-path ``UNCORRECTABLE`` of a job whose LAST is above 0 is not
  committed, and the job joins the min-sum queue for the hard stage. A hard-stage
  ``UNCORRECTABLE`` with LAST = 2 queues it again for the soft stage. An aborted job
  never escalates. It commits as ``ABORTED`` at its next answer, and a job aborted in the
  min-sum queue still goes to the engine, which is told of the abort at hand-over.
* Responses. One unit response is committed a cycle, fast path first, then min-sum, then
  the encoder. A min-sum-first entry joins its queue only in a cycle in which no response
  can escalate.
* Descriptor store. 230 bits a tag hold the parameters captured at fetch for both
  decoders (including ``MS_ITER_CAP``, ``MS_OFFSET``, NIMG, IMGLIST and the LLR table),
  LAST and the estimate mark. They fill the five 46-bit slices of the store exactly. The slot values are read at dispatch, because a slot cannot change while a
  job holds its use count. The completion store keeps the stage with each entry.
* Abort. A write compares the CID with all 64 tags in one cycle. A miss is latched with
  the submission tail and compared with each entry as it is fetched. The engine
  broadcasts an aborted tag to the units, which may stop early but still drain their
  AXI traffic and answer once.
* Completion. Committed tags enter a 64-deep finish FIFO. The completion writer builds
  the 16-byte entry and writes it as one beat with a 16-byte strobe. On its response the
  tag and the slot use count are released.
* Halt. An error on a ring access stops fetch and completion writes until resume, and
  the failed access is retried.

Estimates
---------

An estimate job is checked at fetch like a decode, with the record of 32 bytes in place of
the destination range and the record compared with the list line. FIRST, LAST, SCHED, CRC
and LLR are ignored, so an estimate never joins the min-sum queue and never escalates. It
takes a use count and queues on the fast-path queue in fetch order with the decodes.

At the head of that queue the dispatch loads the fast-path command register with image 0
and keeps it until the last image has been handed over, so no other command reaches the
fast path in between. The steps are:

#. The abort mark of the tag is looked up. An estimate aborted while it was queued ends
   here as ``ABORTED``, with no list read and no image.
#. With NIMG > 1 the list is read as one 32-byte beat through the ring read client. The
   request waits for a fetch request that is already out and holds new ones back until it
   is taken. Beats return in request order, so a counter loaded with the fetch beats
   still due when the list read is taken tells which beat is the list. The fetch derives
   that number from its entry count and pipeline, with no counter of its own.
#. The entries for images 1 to NIMG - 1 are captured with their format checks, and then
   each image range is compared with the record, one entry a cycle. Entries from NIMG on
   are ignored.
#. A read error ends the job as ``READ_ERROR`` and a bad entry as ``BAD_DESC``. An abort
   that arrived during the read ends it as ``ABORTED``. None of them hands over an image.
   The dispatch offers these completions to the engine, which takes them in a cycle with
   no unit response, ahead of entries that complete at fetch.
#. Otherwise the NIMG commands follow in consecutive offers. Each is a decode command
   with ``estimate`` = 1, ``img_idx`` = k, ``img_last`` on the last and ``img0`` the
   address of image k. The next command is loaded in the cycle the previous one is
   taken.

The encoder and min-sum queues keep dispatching through the list step, because only the
fast-path command register is held.

Aborts follow the rule of the other jobs. The table marks the tag and announces it, and
announces it again after each image hand-over. Once image 0 has been handed over all
images follow, because the result writer answers an estimate on its last image only. The
fast path then answers ``ABORTED`` or its own result, and the engine completes the job as
``ABORTED`` either way. So an aborted estimate still loads images when the abort arrives
after the dispatch has decided to hand over image 0 (in that cycle, between images or
after the last). An abort that meets the commit of the list outcome, or of the fast-path
answer, is late as for any job.

The fast-path answer of an estimate is committed like a decode's. For ``ESTIMATED`` the
engine keeps only the syndrome weight and writes ITERATIONS, CORRECTED and CRC as 0 and
STAGE as 0. The engine counts no statistics, so estimates reach the counters only through
the result writer.

The list step adds 162 flops to the engine: the four list addresses (4 x 35), its state
(3), NIMG (3), the entry index (2), the bad-entry flag (1), the beat counter (8) and the
estimate fields of the command register (5). The descriptor store keeps the same macros.
Synthesis of ``dgn_job_engine`` alone at the slow corner counted 28,443 bits before and
28,605 after, with every path inside 2.5 ns (the list entry check has 294 ps to spare).

XOR jobs
--------

An XOR job is checked at fetch by its own rules: NSRC, MQ, and IMG0, DST and the list,
each aligned, within 40 bits and ending at or below 2^40. The end checks add a short
length to the low address bits in the second fetch stage, from registered lengths. The
job names no slot, so it takes no use count and skips the slot check, and it has no
overlap check.

The job needs no new per-tag storage. LAST = 3 in its descriptor marks it as an XOR job,
and NSRC and CHECK ride in the LLR word, which an XOR job does not use. It joins the
min-sum queue in fetch order with the min-sum stages and goes to the engine as a
``STAGE_XOR`` command. It never escalates.

The engine raises ``ms_xor_commit_i`` for one cycle when the running XOR job begins its
output pass. The table then marks that tag committed, so an abort in that cycle or later
is late and the job completes as the engine answers. The completion carries STAGE 0. The
XOR path added 15 flops to the engine: NSRC and CHECK in the first fetch register, the
tag of the running min-sum command and a second bit of its stage.

AXI manager
===========

The read path arbitrates among the four read clients (loader, ring, encoder, min-sum
in that priority), splits each transfer into bursts of at most 16 beats that never cross
512 bytes, and keeps at most 16 bursts outstanding (two for the min-sum reader). R beats
route by ``RID[3:2]`` to a shared beat bus with one valid per client, and each client
gets its beats in request order. ``RREADY`` follows the ready of the client that owns the
beat.

The write path stages each client's data until a whole burst is buffered and then
arbitrates per burst (fast path, completion, encoder, min-sum). An encoder burst also
competes while ``wr_stream_o`` is high and three of its beats are buffered. A granted
burst reaches the W register a cycle after its grant, through the W order queue, so those
three cover every cycle in which the encoder can lag behind W, so W never waits for an encoder
beat, and the encoder's stream depends only on buffer room, so nothing behind W holds it.
The W register still loads a beat only when the client's buffer has one. The count of
buffered beats not yet granted (``free_beats_q``) goes below zero while such a burst waits
for its data. The granted burst is loaded into the AW register and queued for W in the same
cycle, so its W beats can go out before, with or after its AW handshake. W bursts keep the
AW order and are never interleaved.

Encoder bursts are cut at 256-byte boundaries (``ENC_WR_WINDOW`` = 8 beats), half the
window of the other clients. The data beats of the destination arrive at the read rate, so
when the last source beat comes, the burst it completes can still hold up to seven data
beats that W must carry ahead of the parity. A 16-beat window would leave up to 15, too
many for the 40-cycle parity bound at MB = 20.

Other clients' bursts would still go ahead of the parity on W. W carries one beat a cycle
and the encoder takes its source at the same rate, so every beat that another client puts
on W while the encoder streams stays ahead of the encoder until its source stops. At
MB = 20 the parity beats and the pipeline leave room for about a dozen such beats, and one
fast-path burst has 16. The encoder's tail therefore closes the write channel to the
others and drains it before the last source beat comes in:

* The encoder counts the source beats it takes. In the cycle after its count shows
  ``ENC_TAIL_SRC`` + ``ENC_TAIL_LEAD`` = 6 left it raises ``wr_tail_o`` (a flop), and it
  keeps the flag up until its last beat is taken by the write side.
* The write side locks in the same cycle, while the encoder's transfer has a burst left
  to grant and no wait count is full, and holds the lock in ``enc_lock_q`` until it grants
  the last burst of that transfer. The tail flag can drop first, because the last burst
  of one to three beats only becomes ready once its beats are buffered. While locked it
  grants only encoder bursts, and the grant of the wait bound waits too.
* The write side counts in ``other_q`` the beats of other clients' bursts that are granted
  and not yet loaded into the W register, including a grant of the same cycle. It
  registers ``enc_clear_o`` when it is locked and that count and the encoder's buffer
  count (its register at the start of the cycle) add up to at most ``ENC_TAIL_BEATS`` = 10.
* The encoder takes the third-last source beat (``ENC_TAIL_SRC`` = 3 left) only when it
  registered ``enc_clear_o`` a cycle before. The gate sits on the encoder's
  ``rd_beat_ready_o``, ahead of the input rate matcher, and the last two beats pass freely.

The lead of three beats covers the tail flag, the clear register and the encoder's
register of the clear. A source that comes in at one beat a cycle therefore reaches the
third-last beat in the first cycle in which the encoder can see a clear, and on a write
channel that holds nothing else the source never waits. Nine beats are the most that the
encoder keeps buffered while it streams at one beat a cycle: until the stream flag rises
a burst of eight is granted in the cycle after its last beat is buffered, and its first
beat leaves for the W register a cycle after that, while the next beats keep coming in.
The tenth beat is for one beat of another client, such as the completion entry of the
encode before. W carries it in place of one of the encoder's, and since both sides run at
one beat a cycle, the encoder's buffer keeps one beat more for the rest of the stream.
Each further beat of another client makes the third-last source beat wait about eight
cycles, until the gap has come through the pipeline to the buffer and through the two
registers of the clear. Shortened columns are zeros that never pass the encoder, so the
source beats are the only columns between the gate and the parity.

The lock and the clear follow the encoder transfer that is open on the write side, which
is the previous encode's until its last burst is granted. The tail cannot start before
the write side has accepted the encoder's own transfer, because until then the encoder
holds its output beats, so it takes at most three source beats, and the shortest source
has 16 (``TailInTransfer_A``). A clear left from the previous lock cannot open the gate
either, because the encoder takes it only under its own tail flag.

The R slice holds two beats, so the port cannot take the last source beat before the
encoder has taken the third-last under a clear channel. From then on W carries ahead of
the last parity beat at most the backlog of ten, the beat in the W register, the five
beats the encoder's pipeline can hold, the last three source beats and the parity, and
nothing else is granted until the encoder's last burst. The last source beat comes at
least two cycles after the clear, so at MB = 20 the last parity beat leaves at most 36
cycles after it by this count, with the memory taking every AW and W beat at once and
fewer than 16 write bursts outstanding.

A partial burst holds at most seven beats while its next beat is held back, and every
buffered beat beyond them belongs to a whole burst that the lock lets through, so the
clear cannot wait for ever on the encoder's own buffer. The clear waits on W and on the
grants of the encoder's bursts, which need the AW register and a free slot of the 16
outstanding, and never on R. The held beat at the head of R therefore cannot close a loop
through the read channel, provided the memory takes AW and W and returns B without
waiting for ``RREADY``, as the interface specification requires. The encoder finishes
every transfer it has begun, whatever a read error does to its job, so every tail ends.
The lock itself waits on R for the last six source beats, behind any R beat of another
client, so no other read client holds a beat for a write. The ring fetch and the loader
reserve their room before AR, and the min-sum reader and the estimate's list read take
their beats without waiting on the write channel.

A tail holds the channel for at most 128 cycles (``ENC_TAIL_HOLD`` in the testbench),
not counting cycles in which the memory holds AW or W, all 16 write bursts are
outstanding, or the encoder waits for a source beat that has not reached it. The sum is
114 cycles:

* 64 for the other clients' granted bursts, the four entries of the W order queue, of
  which the burst being loaded into the W register is one,
* 14 to bring the backlog down to ten from the encoder's 16 buffered beats, with the
  three source beats before the gate and the five in the pipeline,
* 2 for the registers of the clear,
* 34 from the gate to the grant of the encoder's last burst: two cycles to the last
  source beat, at most 30 until the encoder has handed over its last parity beat at
  MB = 20 (``make test-encoder`` measures 27), and two to buffer and grant that burst.

A lock does not start while a wait count is full, so the waiting burst goes first, and a
count that fills during a lock is served right after it. The count saturates at
``MS_WAIT``. The next encode's transfer is accepted only after the previous lock's last
grant, and its tail can start only after that, so a waiting burst meets at most one lock.
While the third-last beat waits, R waits behind it for the drain of W.

An encode alone takes its source at one beat a cycle, and back-to-back encodes take the
last six source beats of each encode one a cycle (``make test-top_enc_latency``). The
last parity beat leaves at most 26, 30 and 34 cycles after the last source beat at
MB = 12, 16 and 20 alone, 26, 31 and 35 back to back, and 28, 31 and 35 beside one to four
fast-path decodes placed so that their writes fall into the tail (``make
test-top_enc_contend``).

B responses are counted per transfer, and each transfer gets one response with an error
flag. At most 16 write bursts are outstanding. Each error response also produces a
one-cycle event for the error log.

Min-sum bursts take only what the fast path leaves. Fixed priority alone is not enough,
because most memories answer in order: a min-sum read burst issued a few cycles before the
loader's next sector puts 16 beats ahead of it on R, and the fast path pays them, since its
loads, decodes and writes form one loop through the two input planes. So a min-sum read
burst waits while the loader or the ring fetch has anything left to issue, while a ring
fetch burst is outstanding (its descriptors start loads), and while ``dgn_bf_decoder``
raises ``rd_soon_o``. It does so while a sector is waiting and a plane is free or in report
or write-out, which ends by freeing it, and while a sector is waiting and the flipping core
runs the last pass of a decode (the iteration at the cap and the weight count) or an
estimate image. A decode that fails at its cap and every estimate image free their plane at
the report with no write, so the loader reads a few cycles after that pass ends. The flag
of that pass is registered, so the lookahead starts one cycle into it. A min-sum write
burst waits while the fast path has a write transfer waiting or open or any beat buffered,
so it never sits between two fast-path bursts on W.

What remains is a min-sum burst issued just before the fast path needs the channel again
and not foreseen by these signals: a sector that is aborted or has a read error frees its
plane at dispatch without a write, a last pass shorter than the outstanding min-sum read
bursts take on R gives too little warning, a fast-path write can start while a min-sum
write burst is on W, and a memory that reorders may return min-sum beats first. Each costs
the fast path at most the two outstanding min-sum read bursts or the one buffered min-sum
write burst. A min-sum read burst holds R for more cycles than it has beats when the
min-sum reader stalls its beats, because the R slice is only two deep. While the fast path
runs at full rate the min-sum engine gets the gaps between its loads and writes.

If the gaps close, the wait bound takes over. ``dgn_axi_issue`` serves both directions and
counts, in ``wait_q`` (14 bits per direction), the cycles in which a min-sum burst is
ready (split off, with a free outstanding record, and for writes all its data buffered)
and not granted. The count restarts on a min-sum grant and whenever no min-sum burst is
ready. At ``MS_WAIT`` = 8,192 the min-sum burst wins the next grant alone, past the
priority and the hold-back rules, which now enter the issue module on a port of their own
(``hold_i``). The limit of 16 outstanding bursts, the address register and the W order
queue still gate that grant. Below the bound the winner logic is as before, so the fast
path loses nothing while it leaves gaps. The assertions ``WaitGrantAlone_A`` and
``WaitGrantNext_A`` check that a full count grants the min-sum burst and nothing else in
the first cycle the channel can take a burst.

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
The data path comes first:

#. the fast-path loader,
#. the encoder,
#. the min-sum view build (``ms_req_valid_i``, ``ms_slot_i``, ``ms_col_i``, with
   ``ms_circs_o`` the cycle after ``ms_req_ready_o``),
#. the enable walk and window reads and writes, which take turns.

The walk and the window would starve behind a data path that streams at full rate, so a
5-bit counter (``side_hold_q``) counts the cycles in which either of them waits without a
grant. When it has reached ``CT_PORT_HOLD`` (16) and the walk or the window still waits,
the next port cycle goes to the side that waits, and the loader, encoder and min-sum view
see their requests held for that cycle. The turn bit (``window_turn_q``) passes to the
other side at every grant of the walk or the window, but it decides only when both wait,
so a window access waits for at most one walk read and a lone walk or window is never held
for a side that is absent. We clear the counter at every grant to either side and in every
cycle in which neither waits, so forced cycles lie at least 17 cycles apart. A walk
cancelled by a write of 0 to ``SLOT_CTRL.EN`` therefore leaves no count behind. If only a
grant cleared it, a cancel as the count reached 16 would hold the data path with no side
to grant, and an earlier cancel would let a later window access go first before it had
waited 16 cycles. Both registers reset to 0. A window access or walk read then waits at
most 33 cycles for the port, which gives the APB bound of the interface specification.
Both the counter and the turn are registers, so the loader's ready comes from a flop
compare and stays off the request path. With 16 the data path loses at most one port cycle
in 17 (under 6%), and the APB wait stays within a few tens of cycles.

The loader and encoder share the AXI read data, so together they need at most one read a
cycle. Each reads ahead through a three-entry prefetch queue, which absorbs the cycles
where both want the port and the forced cycles of the walk and the window. Requests for
parity columns are always ready, because their circulants come from MB, m and x without a
read. Every column port answers with the full view of the column, parity circulants
included.

The flipping core reads eight columns a cycle from ``dgn_code_copy``, one copy of the
information entries per channel plane in 16 flop arrays of 16 or 17 rows. The loader's
table reads fill the copy of the plane it loads, so a job on the other plane (for
example one that fails and runs to its cap) never forces a refill, and the min-sum view
build never delays the fast path. Parity lanes are built from MB, m and x a cycle early,
so the core sees a register or a copy read behind one select.

The enable walk reads the slot one column at a time, stages each column in a register and
counts circulants per row in the next cycle. With the data path asking for the port every
cycle, a walk of 130 columns took 2,217 cycles, and two queued walks took about 8,850
cycles beside a stream of window reads (``make test-regs_ct``). A slot with any column
unwritten is rejected with ERR 5 without a walk. Window writes to a checking slot fail
with PSLVERR, so nothing changes behind the walk.

Storage wrappers
================

Addressed arrays sit behind three wrappers, which map them to the ASAP7 macros. Stores
that every cycle reads in parallel are plain flops in their units: the flip plane, the
syndrome sets, the code table's slot registers and written bits, the job table's per-tag
fields, the encoder's row accumulators, the min-sum row state and the code view.
The edge signs need a read and a write every cycle, so they use ``dgn_ram_1r1w``, and
``dgn_ram_1rw`` has no user in this version.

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
  otherwise. The descriptor and completion stores of the job engine and the APP memory
  use ``TAIL_RF`` = 1,
* with ``SMALL_RF`` = 1 no 128 x 64 macro is used, and all rows go to 32 x 46 macros. The
  code table uses this, because 128 rows of 44 bits fill four 32 x 46 macros (5,888 bits)
  but waste most of a 128 x 64 one (8,192 bits).

Simulation uses behavioural models of the macros written for this project.

Storage budget
==============

The requirement is at most 20 bits of SRAM and flops per bit of the 38,400-bit
rate-0.867 codeword, that is 768,000 bits, with macros counted at full capacity.
``make synth`` counts 767,077 bits (236,581 flops, 52 register files of 128 x 64 and 71 of
32 x 46), 923 under the limit. The stores as built:

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - Store
     - Shape and mapping
     - Bits
   * - APP memory
     - 150 x 1,792: 28 register files of 128 x 64 and 39 of 32 x 46
     - 286,784
   * - Edge signs
     - 561 x 256: 16 register files of 128 x 64 and a 49-row flop tail
     - 143,616
   * - Row state
     - 20 x 256 x 15 in flops, two rows read every cycle
     - 76,800
   * - Other min-sum flops
     - pipeline (12,601), code view (9,024), last writers, scoreboard, window, shell with
       its XOR source reader, and decision FIFO
     - 28,740
   * - Post-processor
     - suspect list 16 x 13 with its count and extraction state, erase shift along the pass
       pipeline (4 x 8), shell phase, WMAX, CAP and weight, sequencer pass flags, response
       fields
     - 293
   * - Channel planes
     - 2 x 150 x 256: 8 register files of 128 x 64 and two 22-row flop tails
     - 76,800
   * - Flip plane
     - 19 x 2,048 in flops
     - 38,912
   * - Syndromes
     - 2 x 20 x 256 in flops
     - 10,240
   * - Code table
     - 4 slots in 16 register files of 32 x 46 and an 8-row tail, written bits, two
       flipping-core copies
     - 37,073
   * - Job engine
     - descriptor and completion stores in 16 register files of 32 x 46, job table, list
       step of estimates, XOR fields of the fetch and the running min-sum command, the PP
       flag through the fetch and PP_CTRL in the min-sum command
     - 28,607
   * - AXI manager
     - four 16 x 288 write buffers (18,432), issue queues and slices, wait counters of
       the min-sum client on both channels and of the completion writer, the encoder
       tail's lock
     - 23,636
   * - Encoder, result writer, estimator, registers and the rest of the fast path
     - 
     - 15,576
   * - Total
     - 
     - 767,077

Stores over 4,096 bits that stay in flops, and why:

* The row state and the code view, as given under *Min-sum engine*.
* The flip plane has 19 rows of 2,048 bits. In 128 x 64 register files it would take 32
  macros (262,144 counted bits).
* The four AXI write buffers (16 x 288 each). In 32 x 46 register files each would take
  seven macros, 5,696 counted bits more than its flops, and the block has 923 left. The
  area would drop by about 760 um2 a buffer, so this is the first store to move if the
  count gains room.
* The 49-row tail of the edge signs. In twelve 32 x 46 register files it would save
  about 5,400 um2 but count 5,120 bits more, past the limit.
* The 22-row tails of the channel planes, which would take six 32 x 46 register files
  each and count 3,200 bits more each.

Area per unit from ``make synth`` (cell area at the slow corner, macros included, with the
units of the top kept as modules):

.. list-table::
   :header-rows: 1
   :widths: 28 14 14 14 14 16

   * - Unit
     - Flop bits
     - Flops um2
     - Macros
     - Macros um2
     - Logic um2
   * - ``dgn_ms_decoder``
     - 118,376
     - 34,651
     - 83
     - 15,322
     - 46,069
   * - ``dgn_bf_decoder``
     - 65,878
     - 19,274
     - 8
     - 2,202
     - 59,610
   * - ``dgn_axi_mgr``
     - 23,636
     - 6,968
     - 0
     - 0
     - 5,647
   * - ``dgn_code_table``
     - 13,521
     - 4,017
     - 16
     - 1,319
     - 3,376
   * - ``dgn_encoder``
     - 7,036
     - 2,086
     - 0
     - 0
     - 4,499
   * - ``dgn_job_engine``
     - 5,055
     - 1,528
     - 16
     - 1,319
     - 1,622
   * - ``dgn_result_writer``
     - 2,644
     - 831
     - 0
     - 0
     - 1,221
   * - ``dgn_regs``
     - 435
     - 165
     - 0
     - 0
     - 150

The block's cell area is 211,970 um2, 95 um2 of it in the port and fanout buffers that
synthesis puts at the top, outside the units. The tail's count of other clients' beats
on the AXI write side has 7 bits where its count of bursts had 3, and synthesis kept one
more flop in the min-sum engine, whose RTL did not change, so the count rose by 5 bits,
while the block's area fell by 8 um2 from 211,978 um2. The encoder's tail added 15 flops (its
source count, tail flag and open flag in the encoder, the count of other bursts, the clear
and the lock on the AXI write side) and 184 um2 to the 211,794 um2 before it. The encoder's stream flag and the signed
counts of buffered beats on the AXI write side added 5 flops, and the 8-beat window of
the encoder's bursts only changes a constant of its splitter. The minima limit (*Soft-bit codes*) took 7
flops and about 430 um2 of logic out of the min-sum engine, because the message table's
entries and the message units behind it no longer reach above 15, and the block went from
212,142 um2 to 212,053 um2. The registered column compare of the XOR output reader (*XOR
jobs*) added one flop to the min-sum engine and 19 um2 to the block's 212,123 um2 before
it. The logic of units whose RTL did not change moved by up to 74 um2
in that run, because synthesis trades spare time for area across the whole block. The
post-processor and the completion writer's wait counter added 602 flops (293 in the min-sum engine, 206 in the AXI manager,
69 in the result writer's statistics, 23 in the job engine and 11 in the registers) and
about 1,250 um2 to the 211,015 um2 before them. XOR jobs and the wait bound added 89 flops
(46 in the min-sum engine, 15 in the job engine, 28 in the AXI manager) and about 190 um2
to the 210,824 um2 before them. The weight count of the flipping core
through lane 0 (*Stop rule*) took about 480 um2 of logic out of ``dgn_bf_decoder``
against the row select it replaced (211,458 um2 before). Moving the code table from 22,880 reset flops with
four read ports into register files, before the min-sum engine was added, changed the
block from 121,406 to 110,239 um2 and from 204,283 to 218,121 counted bits: the 16 new
macros count at full capacity and the flipping core keeps two copies in flops, while the
read multiplexers of the old four-port table went away.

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
* the min-sum pass (add, rotate, subtract, compare), which takes four stages.

``make synth`` (the units of the top kept as modules) aims at nine tenths of the period,
so that a tenth stays free for what the layout adds beyond the estimate. It meets the
2.5 ns clock by the synthesis estimate of the layout with 253 ps to spare. The worst
slack before placement is +126.3 ps, from the source counter of the min-sum intake
(``img_req_q``) through the list step of an XOR job into the image 0 address. Synthesis
leaves nets of high fanout for the layout to buffer, so this figure moves with that
buffering: it was -34.7 ps into the read-region register of the APP memory before the XOR
output reader registered its column compare (*XOR jobs*), and -111 ps in the job engine
on the RTL before the change below. The estimate's latest path runs from
the code table's information-column flag of a lane (``bf_info_q``) through its circulant
select and that lane of ``dgn_bf_core`` (select, rotate, count, compare) to its flip
register, and the next from the core's set register through
the set select of the syndrome. The core's two set registers are loaded alike, and
synthesis would merge them, so the select and the ``syn_set_o`` port would share one
register. The copy behind the select is kept apart (``keep``). The lane rotates its row left by shifting the doubled row, so no
subtraction of the shift sits ahead of the rotator. Before the syndrome sets moved into
the core, the latest path ran from the core's copy of the circulants in
``dgn_code_table`` through a lane, and with the aim at the full period that RTL met the
clock with 34 to 71 ps to spare, because synthesis then trades every spare picosecond for
area. The third of the four paths that the estimate reports is a min-sum one, from the
intake's last-column register through the column compare of the output pass into the CRC.

Min-sum engine
==============

The engine decodes one stage of one job at a time. Its fixed-point rules are given once in
*Dungun-LDPC interface specification*, section *Min-sum path*, and the reference model
follows that text. Here we describe how the RTL meets them at one circulant a cycle.

Soft-bit codes
--------------

Channel values and stored check-node minima use the soft-bit quantizer of S. L. Howard,
V. C. Gaudet and C. Schlegel, "Soft-Bit Decoding of Regular Low-Density Parity-Check
Codes", section IV (Results): linear bins in tanh(LLR/2) with edges at +-i/2^(m-1) and the
bin value at the bin centre. The channel code is 4 bits, sign and a 3-bit magnitude, and a
stored minimum is a 4-bit magnitude code. Posteriors and Q are 7 bits, saturated at +-63.
The three tables (``LLR_MAG``, ``MS_DEQUANT`` and ``MS_QUANT_EDGE`` in ``dgn_pkg``) are
constants. The precision sweep in the README chose the widths.

The minima's values are limited to ``MS_MSG_LIMIT`` = 15, so a message is at most 13 at the
reset offset and a weight-4 column with the working channel values never reaches +-63.
Where a posterior still clips, at least 63 - 4 x 13 = 11 of it is left for the channel
value, so no bit turns without a message of the other sign. With the soft-bit values up to
33 the posterior clipped on most edges, and each clip dropped part of a message that the
next pass of the column still took away. On a near-codeword with one
unsatisfied check the stored Q of error-free bits eroded that way until one turned sign,
and the turn spread through the sign products to nearly every bit of the frame (README,
*Min-sum saturation*). The limit is a change of the constant table only. The pass
arithmetic, its widths and its pipeline are those of the specification, and the
assertions ``WriterMessageLimited_A`` and ``OldMessageLimited_A`` in ``dgn_ms_pass`` check
every message that reaches it.

Stage flow
----------

``dgn_ms_decoder`` takes one ``dgn_ms_cmd_t`` while idle and starts the sequencer in the
next cycle from the command held in the shell, so the code view builds while image 0 is
read. It holds the stage state
machine and the instances of the sequencer (with its view) and the datapath. The passes
sit in two modules beside them: ``dgn_ms_intake`` runs steps 1 to 3 below, and
``dgn_ms_output`` runs steps 5 to 7. Both read the stage state from the decoder.

#. Image list. A soft stage with NIMG above 1 reads the 32-byte list as one beat and checks
   images 1 to NIMG - 1, one a cycle, for alignment, bits 63:40 and overlap with
   [DST, DST + S + M), all counted in beats. A failure answers ``BAD_DESC``.
#. Input passes. Each image is one read transfer of ceil(L/32) beats through
   ``dgn_rate_match_in``, information columns first, then the parity columns. The next
   image is requested when the previous pass starts, so at most one transfer waits, and
   the AXI manager keeps at most two min-sum bursts outstanding.
#. Soft combining in place. ``dgn_soft_combine`` makes the 256 x 7-bit word of a column.
   Image 0 writes each bit as a 3-bit region count, and each later image reads the word
   in the cycle its column arrives, adds its bit and writes the word back the next cycle.
   The last image maps the count through the LLR table. The hard stage maps image 0
   through entries 6 and 7 in one pass. Shortened lanes start at +63 and punctured lanes
   at 0.
#. Decode. When the inputs have drained and the view is built, the sequencer runs
   iterations and check passes. A failure at the cap answers ``UNCORRECTABLE``.
#. Output pass. A converged stage issues one output op per information column. The hard
   decisions go through a four-entry FIFO, whose free entries are the sequencer's output
   credits, to ``dgn_rate_match_out`` and ``dgn_crc32`` on the min-sum write client.
#. Count pass. Image 0 is read again and paired column by column with a second output
   pass over all stored columns. The XOR, masked to stored bits, is counted in three
   pipeline stages. The output never waits on a read this way.
#. Response, after every requested transfer has drained, the write response has arrived
   and the CRC has settled. Only a stage whose decode converged and whose CRC matched
   answers ``OK`` (``CorrectedOnlyClean_A``, proved by ``make formal-ms_decoder``).

An abort stops new reads, stops the decode at the next row boundary, lets an output pass
that has started finish and skips the count pass. A read error stops new requests and the
decode, and the stage answers once its transfers have drained.

The engine requests no read in the first three cycles after it takes a command. A job
aborted while it waited in the queue is announced to the engine two cycles after its
hand-over, so the abort is seen before any read of the job is requested. The engine also
takes a command only with no read in flight (``AcceptReadsIdle_A``), so no beat of one job
reaches the next.

XOR jobs
--------

An XOR job runs in the shell alone. The sequencer, the datapath's passes and the code
view stay idle, and the accumulator is bit 0 of each lane's APP word, the bit that the
region count of the soft combiner already reads back.

* Reads. ``dgn_ms_sources`` orders the transfers: list beat 0 first, then source 0,
  sources 1 to 4, list beat 1 just ahead of source 4, and so on. List beat b is requested
  just before source 4b, so it returns behind source 4b - 1 and the next source never
  waits a read latency for its address. Its entries replace the previous beat's in the
  four ``list_addr_q`` registers of the image list once source 4b has taken the last of
  them. The image 0 register holds the list pointer after source 0 is requested. A
  request is raised only when the read client can take it at once, because a request
  cannot be withdrawn and an abort must stop every source not yet taken.
* Routing. All min-sum reads use one ID and return in request order. Only one list beat
  is open at a time, and it is the only one-beat transfer of an XOR job, so its place
  among the open transfers (three flops) routes every beat. ``BeatOfOldestTransfer_A``
  checks that each beat belongs to the oldest open transfer.
* Entry checks. The entries in use of an arriving list beat are checked for alignment,
  bits 63:40 and the end of the buffer, which can pass 2^40 only when the entry starts in
  the last 256 beats, so an 8-bit add suffices. A bad entry or a read error stops new
  requests, and the job answers once its transfers have drained.
* Accumulation. Each source is one transfer of ceil((S + M) / 32) beats through
  ``dgn_rate_match_in`` without parity, which clears the bytes past S + M. The soft
  combiner's ``xor_i`` mode writes the bit of source 0 and XORs each later source into the
  stored bit, reading a column in the cycle it arrives and writing it the next.
* Output pass. The shell reads columns 0 to n_info - 1 from the APP memory through its
  own port and pushes bit 0 of each lane into the decision FIFO of ``dgn_ms_output`` while
  two entries are free. Whether a column is left is decided a cycle ahead into
  ``out_left_q``, so the read enable and address leave the shell a few gates after
  registers. The read enables of the 39 tail register files and the memory's read-region
  register hang on one gate that synthesis leaves unbuffered, and with the compare in front
  of that gate the path missed the clock before placement. CRC-32 and the write to DST take the decode's output path. The
  cycle the pass begins raises ``xor_commit_o``, and from then on the shell ignores aborts.
* Response. ``OK`` when CHECK is clear or the CRC matches, ``CRC_MISMATCH`` otherwise
  (``XorCheckedOnlyMatch_A``, proved by ``make formal-ms_decoder``), with ``rsp_xor_o``
  set so that the result writer leaves the job out of the statistics.

The XOR path, the start settle and the held sequencer start added 46 flops to the engine
by ``make synth``: wider source counters, the job fields of an XOR job and the held slot,
the routing state and list marks of ``dgn_ms_sources``, the shell's output reader and
commit flag, and the settle counter. The registered column compare added one more. The
engine's reads are capped at two bursts of 16 beats, so an XOR job reads at most 32 beats
ahead of the fast path, as a soft decode does. The min-sum unit test
measured a 64-source 4 KiB + 64 B job at 11,239 cycles with a 21-cycle read latency and
29,012 cycles at 81, against the specification's bounds of 27,144 and 62,904 cycles
(``make test-ms_decoder``).

Code view and sequencer
-----------------------

``dgn_ms_view`` builds the row view of the stage with a counting sort over the active
columns (0 to n_info - 1, then 130 to 129 + MB), read from the code table's min-sum port:
one pass counts circulants per row, a prefix step gives each row's start, and a second
pass places each edge {column, shift}. Within a row the edges sit in increasing column
order, so the static position is the index less the row's start, and the index is the
edge-sign address. The build takes 2 x (n_info + MB) cycles plus a few, hidden under the
image reads.

The view is kept in flops as four group banks of 141 x 16 bits (9,024 bits). The place pass
writes one edge into every group in the same cycle at unrelated addresses, which a
register file with one write port and no write mask cannot take, and packing four edges
into a 64-bit macro word would need staging words and a write queue that cost more than
the flops.

``dgn_layer_seq`` walks the rows group by group and issues one op a cycle:

* The issue path has three stages (fetch from the view, load, window). All ops of a row
  issue before the next row starts, because the check-node unit has one accumulator.
  Within a row, a window of four unissued edges in fetch order issues the lowest ready
  position first and stalls only when none of the four is ready. The window may already
  hold the first edges of the next row, and each entry keeps its column's last writer and
  pending bit current by forwarding from issue and write-back. A window of eight gained
  under 1% in the sequencer's own testbench.
* The scoreboard marks a column pending from its ITER op's issue to its write-back, and a
  row from its first ITER op to its commit. An op issues only when its column is clear and
  the column's last writer is clear, and a row starts only when it is not pending itself.
  Write-backs and commits are registered, so they free an issue one cycle later.
* The last writer of each column {row, shift, position} is set at issue, which is safe
  because the column stays pending until its write-back. The writers (3,000 bits), the
  pending bits and the fresh bits are flops, about 13.2 kbit for the sequencer with its
  view. An earlier estimate of about 10 kbit left out each writer's shift and position.
* After the last row of an iteration the sequencer waits for every commit. A check pass
  follows when every read-time weight was 0 or the cap is reached, and its row weights
  are summed.

At full size an iteration takes E plus 10 to 14 stall cycles, and at a 512-byte sector
with 256 punctured bits about 12 stall cycles on 89 to 105 edges (``make
test-ms_decoder``, its cycle report).

Pass pipeline
-------------

``dgn_ms_datapath`` holds an op four cycles from issue to write-back:

#. Issue. Read Q of the column (``dgn_app_mem``, one read and one write a cycle) and the
   edge signs of the edge.
#. Writer message. ``dgn_ms_msg`` selects the writer row's state (MIN1, MIN2, POS, SIGN)
   from the row-state flops and forms its message, whose sign is the sign of Q itself.
   L = sat(Q + R_w) is formed for both signs ahead of the late sign.
#. Rotation, two stages of ``dgn_circ_shift`` by the difference of the two shifts. The
   second stage also subtracts the old message of the op's row.
#. Write-back of Q' and its sign, the minimum update in ``dgn_ms_cnu`` and, on the row's
   last op, the commit of the row state.

The row state lives in flops (20 x 256 x 15 bits) because every cycle reads two rows of it,
the writer's and the op's. Ties go to the lower position, so the result is the same in
any order of issue. The syndrome of a row is XORed from the hard decisions in stage 3,
and a check pass counts its weight with a popcount in 16-bit groups.

Release bound
-------------

A stage that fails at the cap reaches its response within cap x 2 x (E + 16 x MB) + 256
cycles of the end of its input passes. ``ReleaseBound_A`` in ``dgn_layer_seq`` checks it
on every stage, and the engine's testbench measures it at every rate. At cap 20 the full
size takes 11,883 to 12,207 cycles against bounds of 29,736 to 35,496.

Post-processor
--------------

The post-processor of *Dungun-LDPC interface specification*, section *Post-processor*,
reuses the sequencer, the pass pipeline and the input passes. Only the suspect list and the
erase mask are new, in ``dgn_ms_pp`` inside the pass pipeline (unit ``ms_pass``), next to
the syndrome register that the list reads and the write port that the mask clears.

The shell holds the phase in ``pass_q``, the kind of pass that its next decode command
asks of the sequencer (``seq_pass_o``):

#. Trigger. A decode that fails at the cap with 0 < w <= WMAX, where WMAX is 0 unless the
   command's PP flag is set, sets ``pp_ran_q`` and keeps w for the response.
#. List pass. The sequencer runs one ``MS_OP_CHECK`` pass and ends the decode after it. Its
   weight is w again, because nothing was written since the cap's check pass.
#. Re-read. The shell returns to its input state and restarts the sequencer as at the
   start of the stage, with the re-decode's cap. The restart rebuilds the view, marks
   every row fresh and clears the last writers, and the intake requests the images again.
#. Erase pass. One sequencer pass of ``MS_OP_ERASE`` ops in the usual order.
#. Re-decode. A normal decode with the re-decode's cap, then the output and count passes
   or the failure as in any stage.

List capture. In the list pass the sequencer starts a row only when no row is out and the
list is idle (``list_o``, ``list_busy_i``), so the row's 256 checks stay in the syndrome
register while they are taken. On the row's last op in the write stage, ``dgn_ms_pp`` takes
one check a cycle, the lowest set bit above the last one taken, found by a 16 x 16 priority
search, into 16 entries of {row, check bit}. The list pass costs about one cycle per
unsatisfied check and ten per row more than a check pass. More than 16 entries cannot
occur, because w <= WMAX <= 16 and the list pass finds exactly w (``ListOverflow_A``,
``ListComplete_A``, ``ListHoldsWeight_A``).

Erase. An erase op reads Q of its column at rotation 0 with no writer and old message 0,
so the pipeline brings Q to the write stage unchanged, and the column is pending from
issue to write-back as for a decode op. No last writer is set and no fresh mark cleared.
The op's shift rides along the pipeline, and in the write stage each entry of the op's row
decodes lane (bit + shift) mod 256. The 16 decodes are ORed into the mask, the lanes kept at
+63 in the partial column n_info - 1 are masked off, and a masked lane of the write word
takes magnitude 3 (``PP_ERASE_MAG``) with the sign of its channel value, or stays 0 when
it is punctured. The mask is built from registers of the write stage and meets the memory's
write data, which arrives from the shell at 1,900 ps, so it is not registered. Each erase
row reports its end, so the sequencer's row count closes the pass.

Costs. The stage's response comes within (cap + CAP + 1) x 2 x (E + 16 x MB) + 512 cycles
of the end of its input passes, not counting the re-read's input passes.
``PostProcessBound_A`` in ``dgn_layer_seq`` checks it up to the end of the re-decode, and
the unit test measures a re-decode at CAP 63 that fails again at 40,634 cycles against a
bound of 118,566 on the rate-0.867 code (``make test-ms_decoder``). The output and count
passes of a rescued stage are paced by memory, as in every converged stage.

Storage and area. ``make synth`` counts 293 flop bits more in ``dgn_ms_decoder``: the list
(16 x 13 bits) with its count and extraction state (21), the shift along the pipeline
(4 x 8), the shell's phase, WMAX, CAP and w (19), the sequencer's pass flags (3) and the
response's two new fields. The engine's cell area grew by about 910 um2, 820 of it logic,
most of that the 16 lane decodes of the mask. The list search ends 185 ps before the clock
edge by the synthesis estimate.
