===================================
Dungun-LDPC interface specification
===================================

Dungun-LDPC encodes and decodes 4 KiB-class sectors with a family of QC-LDPC codes.
Software places jobs on a submission ring in memory and reads their results from a
completion ring. The block fetches the entries, moves all job data through one AXI4
manager port, and reports through a 32-bit APB4 register port and one interrupt line.
Everything runs on one clock (``clk_i``, 400 MHz target) with one active-low reset
(``rst_ni``), and APB is synchronous to ``clk_i``.

Ports
=====

All ports belong to ``dgn_top``. Widths come from ``dgn_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - Port
     - Dir
     - Width
     - Use
   * - ``clk_i``
     - in
     - 1
     - Clock, all ports are synchronous to it
   * - ``rst_ni``
     - in
     - 1
     - Reset, asserted asynchronously, released synchronously to ``clk_i``
   * - ``paddr_i``
     - in
     - 16
     - APB4 byte address
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes, must be ``4'hF`` on writes
   * - ``pprot_i``
     - in
     - 3
     - Ignored
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1
     - APB4 response
   * - ``m_axi_aw{id,addr,len,size,burst,lock,cache,prot,qos,valid}_o``
     - out
     - 4, 40, 8, 3, 2, 1, 4, 3, 4, 1
     - AXI4 write address
   * - ``m_axi_awready_i``
     - in
     - 1
     - AXI4 write address ready
   * - ``m_axi_w{data,strb,last,valid}_o``
     - out
     - 256, 32, 1, 1
     - AXI4 write data
   * - ``m_axi_wready_i``
     - in
     - 1
     - AXI4 write data ready
   * - ``m_axi_b{id,resp,valid}_i``
     - in
     - 4, 2, 1
     - AXI4 write response
   * - ``m_axi_bready_o``
     - out
     - 1
     - AXI4 write response ready
   * - ``m_axi_ar{id,addr,len,size,burst,lock,cache,prot,qos,valid}_o``
     - out
     - 4, 40, 8, 3, 2, 1, 4, 3, 4, 1
     - AXI4 read address
   * - ``m_axi_arready_i``
     - in
     - 1
     - AXI4 read address ready
   * - ``m_axi_r{id,data,resp,last,valid}_i``
     - in
     - 4, 256, 2, 1, 1
     - AXI4 read data
   * - ``m_axi_rready_o``
     - out
     - 1
     - AXI4 read data ready
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, see `Interrupts`_

Clock and reset
===============

While ``rst_ni`` is low the block drives ``pready_o``, ``pslverr_o``, ``m_axi_awvalid_o``,
``m_axi_wvalid_o``, ``m_axi_arvalid_o``, ``m_axi_rready_o``, ``m_axi_bready_o`` and
``irq_o`` low, so no port accepts or offers a transfer. All control state returns to
the reset values given in `Registers`_ and `Code table`_.

In the first cycle after ``rst_ni`` rises the block accepts an APB setup phase
(``psel_i`` high, ``penable_i`` low). The access then completes as it would at any
other time, without extra wait states except where `Access rules`_ allows them.

A reset of the block alone loses the AXI transactions still outstanding, and a
response that arrives afterwards would be taken for a new one. The AXI fabric must
therefore be reset together with ``rst_ni``. Where that is not possible, software
stops and drains the block first:

#. write ``CTRL.EN`` = 0,
#. wait until ``STATUS.IDLE`` = 1 (no job in flight, no completion pending, no AXI
   transaction outstanding),
#. assert ``rst_ni``.

Code family
===========

The circulant size is Z = 256. A codeword has KB = 130 information block columns and
MB = 12, 16 or 20 parity block rows, so NB = 130 + MB block columns (at most 150).

.. list-table::
   :header-rows: 1

   * - MB
     - Rate
     - Codeword bits
     - Default slot
   * - 12
     - 0.915
     - 36,352
     - 0
   * - 16
     - 0.890
     - 37,376
     - 1
   * - 20
     - 0.867
     - 38,400
     - 2

Block row r belongs to group r mod 4, so each group has MB/4 rows. A circulant of
shift s at block row r and block column c connects check bit i of row r to bit
(i + s) mod 256 of column c. The contribution of a column vector x to row r is
therefore ``rotr(x, s)``, with ``rotr(x, s)[i] = x[(i + s) mod 256]`` and bit 0 the
least significant bit. Seen from the column, bit j of column c meets check bit
(j - s) mod 256 of row r.

Each information column c (0 to 129) has one circulant in each group g, given
by the code table as a row index within the group (row = 4 * index + g) and a shift.
The parity part is fixed by the hardware from MB and the slot values m and x:

* p0 (block column 130) has circulants at row 0 (shift x), row m (shift 0) and row
  MB-1 (shift x), where 1 <= m <= MB-2 and m mod 4 is 1 or 2,
* pj (block column 130 + j, j = 1 to MB-1) has circulants of shift 0 at rows j-1 and j.

For any information bits there is one parity that makes all MB x 256 checks zero.
The encoder computes it by accumulation, see *Dungun-LDPC microarchitecture*, section
*Encoder*.

Codeword layout
===============

A job names its geometry with three fields of the submission entry:

* data S = 512 * (SIZE + 1) bytes, SIZE 0 to 7,
* metadata M = 8 * MQ bytes, MQ 0 to 8,
* punctured bits P = 8 * PQ, PQ 0 to 32.

The information part is 4,160 bytes. Its byte b is ``data[b]`` for b < S,
``meta[b - S]`` for S <= b < S + M, and a shortened zero beyond. Bit k of byte b is
information bit 8b + k. Block column c holds information bits 256c to 256c + 255,
which are bytes 32c to 32c + 31, and byte k of a 256-bit AXI beat holds bits 8k to
8k + 7 of the column. A 32-byte aligned beat of the information part is therefore
exactly one block column.

The first n_info = ceil((S + M) / 32) columns carry stored bits. Columns n_info to 129
are wholly shortened and skipped by all engines. When r = (S + M) mod 32 is not zero
(r is then 8, 16 or 24), column n_info - 1 is partial and its bytes r to 31 are
shortened zeros.

The parity part is MB columns of 32 bytes, p0 first. The punctured bits are the last P
bits of the last parity column, that is bits 256 - P to 255 of block column NB - 1 and
its last P/8 bytes.

The stored image is the data, the metadata and the parity bytes less the last P/8,
with no gaps:

* length L = S + M + 32 * MB - P/8 bytes,
* parity byte q (counted from the first byte of p0) at image offset S + M + q,
* a 32-byte aligned start address, read as ceil(L/32) beats.

The CRC of a job is zlib's CRC-32 (reflected polynomial ``0xEDB88320``, initial value
and final XOR ``0xFFFFFFFF``) over the S + M bytes of data and then metadata.

What a job writes:

* a decode writes S + M bytes (data then metadata) at its destination,
* an encode writes the stored image (L bytes) at its destination,
* the last beat of a write that ends inside a beat has only its valid low bytes set in
  ``WSTRB``, and no byte outside these ranges is ever written.

Reads always fetch whole beats, so up to 31 bytes after the end of an image or of the
encode source are read and ignored.

Jobs and rings
==============

Submission ring
---------------

The submission ring holds ``SQ_SIZE`` + 1 entries of 64 bytes at ``SQ_BASE``, with entry
i at ``SQ_BASE + 64 * i``. Software writes entries and then the index of the next free
entry to the ``SQ_TAIL`` doorbell. While ``CTRL.EN`` = 1, the engine is not halted and
head differs from tail, the engine fetches the entry at the head once one of its 64 tags
is free, and ``SQ_HEAD`` then advances. A ring with n entries holds at most n - 1
submitted entries, as usual for this kind of ring.

Each fetched entry holds one tag until ``CQ_TAIL`` advances past its completion entry. A
job that is not rejected at fetch also holds a use count on its code slot for the same
time. When an entry waits for a tag, its ring read is requested within one cycle of the
tag's release, or of the AXI manager taking the previous request of the ring fetch client
(an earlier ring read or an estimate's image-list read) when that comes later. Its AR then
follows the read arbitration of `AXI usage`_.

Submission entry
----------------

The entry is 16 little-endian dwords. Reserved bits are ignored, and so are fields the
opcode does not use (an encode ignores FIRST, LAST, NIMG, SCHED, PP, CRC, IMGLIST, LLR, NSRC
and CHECK, an estimate ignores FIRST, LAST, SCHED, PP, CRC, LLR, NSRC and CHECK, a decode
ignores NSRC and CHECK, and an XOR job ignores SLOT, FIRST, LAST, NIMG, SCHED, PP, PQ and
LLR).

.. list-table::
   :header-rows: 1
   :widths: 8 10 14 68

   * - DW
     - Bits
     - Field
     - Meaning
   * - 0
     - 7:0
     - OPCODE
     - ``0x01`` encode, ``0x02`` decode, ``0x03`` estimate, ``0x04`` XOR
   * - 0
     - 31:16
     - CID
     - Command identifier, returned in the completion
   * - 1
     - 1:0
     - SLOT
     - Code slot
   * - 1
     - 5:4
     - FIRST
     - First stage: 0 bit flipping, 1 hard min-sum, 2 soft min-sum
   * - 1
     - 9:8
     - LAST
     - Last stage, same encoding
   * - 1
     - 14:12
     - NIMG
     - Number of read images, 1 to 5
   * - 1
     - 17:16
     - SCHED
     - Flip threshold schedule, selects ``BF_SCHED0`` to ``BF_SCHED3``
   * - 1
     - 20
     - PP
     - A decode whose LAST stage is a min-sum stage may run the post-processor
       (`Post-processor`_)
   * - 1
     - 30:24
     - NSRC
     - Sources of an XOR job, 1 to 64
   * - 1
     - 31
     - CHECK
     - An XOR job compares its CRC with CRC
   * - 2
     - 2:0
     - SIZE
     - S = 512 * (SIZE + 1)
   * - 2
     - 7:4
     - MQ
     - M = 8 * MQ
   * - 2
     - 13:8
     - PQ
     - P = 8 * PQ
   * - 3
     - 31:0
     - CRC
     - Expected CRC-32 of a decode or of an XOR job with CHECK set
   * - 4, 5
     - 63:0
     - IMG0
     - Image 0 of a decode or an estimate, source of an encode, or source 0 of an XOR job
       (40-bit address in a 64-bit field)
   * - 6, 7
     - 63:0
     - IMGLIST
     - Address of a list of 64-bit addresses: images 1 to 4 (32 bytes), or sources 1 to
       NSRC - 1 of an XOR job
   * - 8, 9
     - 63:0
     - DST
     - Destination address (the 32-byte record of an estimate)
   * - 10
     - 31:0
     - LLR
     - Eight 4-bit soft-bit codes, entry e in bits 4e+3:4e
   * - 11 to 15
     - 
     - 
     - Reserved

Descriptor checks
-----------------

A fetched entry is checked before any data access. An entry that fails completes
at once as ``BAD_DESC``, with no data access and no use count. The checks are:

* OPCODE is not 1, 2, 3 or 4,
* MQ > 8 or PQ > 32,
* IMG0 or DST is not 32-byte aligned, or has a bit set in 63:40,
* the destination range overlaps the source range (for a decode
  ``[DST, DST + S + M)`` against ``[IMG0, IMG0 + L)``, for an encode
  ``[DST, DST + L)`` against ``[IMG0, IMG0 + S + M)``). L is computed with the MB in
  the named slot's ``SLOT_CFG`` at fetch, whether or not the slot is enabled.

An estimate is also a bad descriptor when:

* NIMG is 0 or above 5,
* NIMG > 1 and IMGLIST is not 32-byte aligned or has a bit set in 63:40,
* NIMG > 1 and the record ``[DST, DST + 32)`` overlaps the list ``[IMGLIST, IMGLIST + 32)``.

For an estimate the overlap check above compares the record ``[DST, DST + 32)`` with
image 0.

A decode is also a bad descriptor when:

* FIRST or LAST is 3, or FIRST > LAST,
* NIMG is 0 or above 5,
* LAST is 2 (soft) and NIMG is 1,
* NIMG > 1 and IMGLIST is not 32-byte aligned or has a bit set in 63:40.

An XOR job is checked by its own rules in place of every check above but the OPCODE check
(see `XOR jobs`_), so its PQ is never checked. It names no slot, so it never completes as ``BAD_SLOT`` and takes no use
count.

An entry that passes these checks but names a slot whose ``SLOT_STATUS.ENABLED`` is 0 at
fetch completes at once as ``BAD_SLOT``, with no data access and no use count.
``BAD_DESC`` is reported in preference to ``BAD_SLOT``.

Otherwise the engine takes a use count on the slot and captures with the job the slot
values MB, m and x, ``BF_ITER_CAP`` and the schedule selected by SCHED. Later register
writes never change a job already fetched. ``MS_ITER_CAP`` and ``MS_OFFSET`` are
captured the same way.

Completion ring
---------------

Completion entries are 16 bytes, entry i at ``CQ_BASE + 16 * i`` in a ring of
``CQ_SIZE`` + 1 entries. The engine writes each completion at its internal tail
(``CQ_TAIL``) and advances the tail when the write's response returns, so ``CQ_TAIL``
can lag an entry that software already sees in memory. The phase bit written in the entries starts at 1
and inverts each time the tail wraps to 0. Software consumes entries and writes the
index of the next entry it will read to the ``CQ_HEAD`` doorbell.

The ring is full when (tail + 1) mod (``CQ_SIZE`` + 1) equals the head. Finished jobs
then wait, holding their tags, and nothing is lost or overwritten. Completions are
written in the order jobs finish, which is not the submission order.

Completion entry
----------------

.. list-table::
   :header-rows: 1
   :widths: 8 10 16 66

   * - DW
     - Bits
     - Field
     - Meaning
   * - 0
     - 15:0
     - CID
     - CID of the submission entry
   * - 0
     - 19:16
     - STATUS
     - See `Job statuses`_
   * - 0
     - 21:20
     - STAGE
     - Last stage run (0 bit flipping, 1 hard min-sum, 2 soft min-sum)
   * - 0
     - 22
     - PP
     - The post-processor ran on the last stage
   * - 0
     - 31
     - PHASE
     - Phase bit
   * - 1
     - 15:0
     - CORRECTED
     - Stored bits flipped by the decoder
   * - 1
     - 28:16
     - SYNDROME
     - Final syndrome weight
   * - 2
     - 31:0
     - CRC
     - Decode and XOR job: CRC-32 of the data written. Encode: CRC-32 of the input data and
       metadata
   * - 3
     - 11:0
     - SQ_HEAD
     - Submission head when the entry was written (index of the next entry to fetch)
   * - 3
     - 23:16
     - ITERATIONS
     - Iterations of the last stage run, with those of its post-processor
   * - 3
     - 28:24
     - PP_WEIGHT
     - Syndrome weight that started the post-processor, 0 when PP is 0
   * - 0 to 3
     - others
     - 
     - Written as 0

STAGE is 0 for encodes, estimates, XOR jobs and jobs that complete at fetch.
PP and PP_WEIGHT are 0 unless a min-sum stage of a decode ends the job as ``OK``,
``CRC_MISMATCH`` or ``UNCORRECTABLE``, so an ``ABORTED`` completion never shows them, even
when the post-processor had run.

Job statuses
------------

A decode completes as ``OK`` only when its syndrome is zero and its CRC matches. An
estimate never completes as ``OK``, and a decode never as ``ESTIMATED``. An XOR job with
CHECK set completes as ``OK`` only when the CRC of the bytes it wrote matches CRC. Counts
and CRC not named in the table are 0.

.. list-table::
   :header-rows: 1
   :widths: 6 18 40 36

   * - Code
     - Status
     - Destination
     - Completion fields
   * - 0
     - ``OK`` (decode)
     - Holds the S + M corrected bytes
     - ITERATIONS, CORRECTED, SYNDROME = 0, CRC of the written data
   * - 0
     - ``OK`` (encode)
     - Holds the stored image
     - CRC of the input, ITERATIONS = 0
   * - 1
     - ``UNCORRECTABLE``
     - Untouched
     - ITERATIONS = the job's cap (plus the post-processor's iterations), SYNDROME = final
       weight
   * - 2
     - ``CRC_MISMATCH``
     - Holds the decoded S + M bytes
     - ITERATIONS, CORRECTED, SYNDROME = 0, CRC as computed
   * - 3
     - ``ABORTED``
     - Undefined within its range
     - None
   * - 4
     - ``READ_ERROR``
     - Decode: untouched, except after a converged min-sum stage whose re-read of image 0
       for CORRECTED failed, which leaves the decoded bytes. Encode: undefined within its
       range. Estimate: untouched
     - None
   * - 5
     - ``WRITE_ERROR``
     - Undefined within its range
     - None
   * - 6
     - ``BAD_DESC``
     - Untouched. Nothing read, except by the stages before a soft stage whose image
       list failed its checks, or the list of an estimate whose entries failed
     - STAGE of that soft stage
   * - 7
     - ``BAD_SLOT``
     - Untouched, nothing read
     - None
   * - 8
     - ``ESTIMATED``
     - Holds the estimate record
     - SYNDROME = LEAST of the record

An XOR job uses ``OK``, ``CRC_MISMATCH``, ``ABORTED``, ``READ_ERROR``, ``WRITE_ERROR`` and
``BAD_DESC`` with the meanings given in `XOR outcomes`_.

When a stage meets several of these outcomes, the first in this order is reported:
``BAD_DESC``, ``ABORTED``, ``READ_ERROR``, ``UNCORRECTABLE``, ``WRITE_ERROR``, then
``OK`` or ``CRC_MISMATCH``. An estimate follows the same order with ``ESTIMATED`` last.

Decoding stages
===============

A decode names a first and a last stage, and the decoder escalates from one to the next
until a stage succeeds or the last stage fails:

* stage 0, bit flipping on image 0 (the fast path),
* stage 1, hard min-sum on image 0,
* stage 2, soft min-sum on images 0 to NIMG - 1.

A job runs its stages from FIRST to LAST in order, with one tag and one slot use count
throughout, and is fetched once. Each min-sum stage reads its images again from memory.

* A stage that fails (``UNCORRECTABLE`` at its cap) below LAST hands the job to the next
  stage. A failing stage writes nothing, so the destination stays untouched until a
  stage converges.
* Every other outcome ends the job at that stage. A stage that converges with a CRC
  mismatch ends the job as ``CRC_MISMATCH``, with the decoded bytes of that stage in the
  destination, because a further stage would start from the same reads.
* The completion gives in STAGE the last stage run, and ITERATIONS, CORRECTED and
  SYNDROME of that stage, with its post-processor where it ran. An ``ABORTED`` completion gives the stage the job had reached,
  running or queued.
* Bit flipping uses ``BF_ITER_CAP`` and the schedule selected by SCHED, and min-sum
  uses ``MS_ITER_CAP`` and ``MS_OFFSET``, all as captured at fetch.
* The min-sum engine builds its view of the code from the code table at the start of
  every min-sum stage, never at slot enable. The slot cannot change while the job holds
  its use count, so every stage sees the same matrix.
* An abort that reaches a job between two stages completes it as ``ABORTED``.

Bit-flipping decoder
--------------------

The decoder is bit-exact with the following rules, which the reference model follows.

State:

* the syndrome S, MB rows of 256 bits (``S_r``),
* one flip bit F per codeword bit,
* the loaded hard bits y, with shortened and punctured bits 0.

Steps:

#. Load. S = H * y over all rows.
#. Punctured start. For each punctured bit i of p(MB-1) (bits 256 - P to 255 of block
   column NB - 1), set ``F[i] = S_(MB-1)[i]``, then ``S_(MB-1)[i] ^= F[i]`` and
   ``S_(MB-2)[i] ^= F[i]``. All punctured bits are set in one step from S after load.
#. If S = 0 the job is done with ITERATIONS = 0.
#. Word list. Word w covers block columns 8w to 8w + 7 (words 0 to 18). Column c is
   active when c < n_info or 130 <= c < 130 + MB. The word list of an iteration is
   each word with at least one active column, in increasing order (word 16 appears once).
#. Iteration t = 1, 2, ... up to the cap. The threshold T is entry min(t, 8) of the
   job's schedule, and an entry of 0 is read as 1. The words are taken in list order.
   All bits of word k decide against the same S, which holds the flips of all
   earlier iterations and of the words before k - 1 in this iteration, but not the flips
   of word k - 1 (one-word lag). For bit j of an active column c that is not shortened:

   * u = number of circulants (r, s) of c with ``S_r[(j - s) mod 256]`` = 1,
   * d = ``F[c][j]`` for a stored bit and 0 for a punctured bit,
   * Tw = T for an information column and max(T - 1, 1) for a parity column (p0 and
     p1 to p(MB-1) alike),
   * the bit flips when u + d >= Tw.

   A flip toggles ``F[c][j]`` and, for each circulant (r, s) of c, ``S_r[(j - s) mod 256]``.
   The flips of one word are applied together, so two toggles of one check bit cancel.
   Shortened bits (bytes r to 31 of a partial last information column) never flip.
#. When the flips of the last word of iteration t have been applied, a zero S ends the
   decode as converged with ITERATIONS = t. Otherwise, when t equals the cap, the decode
   fails with ITERATIONS = cap. Otherwise the next iteration starts.
#. Results. The decoded bits are y XOR F. CORRECTED is the number of set F bits over
   stored bits (neither shortened nor punctured). SYNDROME is the number of set bits of S
   at the end.

In model form the lag reads::

    pending = none
    for each word k in the list:
        f = decide(S, F)
        apply(pending)
        pending = f
    apply(pending)

The threshold schedules are ``BF_SCHED0`` to ``BF_SCHED3`` and the cap is
``BF_ITER_CAP``, both as captured at fetch.

Min-sum path
------------

The min-sum engine decodes one job stage at a time. The rules below are bit-exact and
the reference model follows them.

Images and channel values:

* Image 0 is at IMG0, and images 1 to NIMG - 1 are the first entries of the list at
  IMGLIST (64-bit little-endian addresses, unused entries ignored). All images have the
  stored image layout of `Codeword layout`_.
* The hard stage (1) reads image 0 alone. A stored bit read as b takes LLR table entry
  6 + b.
* The soft stage (2) reads images 0 to NIMG - 1. The region of a stored bit is the
  number of images that read it as 1 (0 to NIMG), and the bit takes LLR table entry
  equal to its region.
* An LLR table entry is a 4-bit channel code. Bit 3 is the sign (1 toward a stored 1)
  and bits 2:0 a magnitude index j. Its value is ``LLR_MAG[j]``, negated when the sign is
  1, in APP units.
* Shortened bits of the partial column n_info - 1 start at +63 and are then updated like
  every other bit. Punctured bits start at 0. Wholly shortened columns take no part in the
  decode.
* Destination overlap. The destination must not overlap any image of the job. Image 0
  is checked at fetch (`Descriptor checks`_). Images 1 to NIMG - 1 are checked when the
  soft stage reads the list, together with the same alignment and 40-bit rules as
  IMG0. A failure completes the job as ``BAD_DESC`` without any write to the
  destination.

Tables in APP units, 8 units per unit of LLR (index 0 first):

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Table
     - Values
   * - ``LLR_MAG[j]``
     - 1, 3, 5, 8, 10, 13, 18, 27
   * - ``DEQUANT[i]``
     - 1, 2, 3, 4, 5, 6, 7, 8, 9, 11, 13, 14, 15, 15, 15, 15
   * - ``QUANT_EDGE[i]``
     - 0, 1, 2, 3, 4, 5, 6, 8, 9, 10, 12, 13, 16, 18, 22, 27

``LLR_MAG[j]`` is 2 atanh((2j + 1) / 16), ``DEQUANT[i]`` is 2 atanh((2i + 1) / 32) and
``QUANT_EDGE[i]`` is 2 atanh(i / 16), each times 8 and rounded half up. These are the
bin values and bin edges of the soft-bit quantizer of S. L. Howard, V. C. Gaudet and
C. Schlegel, "Soft-Bit Decoding of Regular Low-Density Parity-Check Codes", section IV,
with 4-bit sign-magnitude channel codes and 4-bit magnitude codes for the minima. The
code of a magnitude a (0 to 63) is the largest i with ``QUANT_EDGE[i]`` <= a.

``DEQUANT`` is limited to 15 (``MS_MSG_LIMIT``), so codes 12 to 15 all stand for 15 in
place of 17, 20, 24 and 33, and a message is at most 15 - ``MS_OFFSET``. A posterior holds
the column's channel value and at most four messages. When ``sat`` clips it at +-63, the
part left for the channel value is therefore at least 63 - 4 x (15 - ``MS_OFFSET``), which
is 11 at the reset offset 2 and 3 at offset 0. A bit can then change sign only through a
message of the other sign. Without the limit that part could fall below zero, and a bit
could turn on shrinking messages of its own sign alone. At offset 2 a weight-4 column whose
channel value is at most 11 is never clipped at all. Larger channel values, smaller
offsets and the shortened bits of the partial column, which start at +63, still clip by the
same rules. At ``MS_OFFSET`` 13, 14 and 15 every message is at most 2, 1 and 0, so these
values leave the decoder with almost no correction.

The scale of 8 units per LLR belongs to these formulas only. Software programs the LLR
table, and the decoder does best with each entry at the code whose ``LLR_MAG`` value is
nearest to the region's LLR taken at one APP unit per unit of LLR, with ``MS_OFFSET`` = 2.
The README gives the table used at the soft-path target.

Code view. Row r of the job's matrix has an edge for every circulant (c, s) at row r
whose column c is active (c < n_info or c >= 130). The static position p of an edge is
its rank in increasing column order among the edges of its row, from 0.

State. ``sat(v)`` clamps v to -63..63.

* Q[c], one 7-bit value per bit of each active column, held in the rotation of the
  column's last writer w(c). After the input passes Q[c] is the channel value and c has
  no last writer.
* Per row r and check bit i: ``MIN1``, ``MIN2`` (message codes), ``POS`` (a position)
  and ``SIGN`` (the sign product), and per edge and check bit the edge sign ``ES``.
* A fresh mark per row, set at the start of every stage.

Message of row r to its edge k at check bit i, from the row's committed state: the
magnitude is ``DEQUANT[POS == p_k ? MIN2 : MIN1] - MS_OFFSET``, or 0 when that is
negative, and the sign is ``SIGN XOR ES[k]``. A negative sign negates the magnitude.

Decode. Iterations t = 1 to the cap. Each iteration takes the rows group by group
(group 0 first), and each row processes all its edges. For the edge k of row r at
column c with shift s, and each check bit i:

#. L = ``sat(Q[c] + R_w)``, where R_w is the message of the last writer w(c) to its
   edge at c, with ``ES`` taken as the sign of Q[c] itself. A column without a last
   writer has R_w = 0 and shift 0.
#. L is rotated from the writer's rotation into row r's: ``rotr(L, s - s_w)``.
#. The read-time check of row r XORs the hard decisions (1 when L < 0) of all its
   edges.
#. R_old is row r's message to edge k from its state before this row started, or 0 when
   the row is fresh. Q' = ``sat(L - R_old)`` goes to the row's new state with code
   ``code(|Q'|)`` and sign (Q' < 0), and ``ES[k]`` becomes that sign.
#. Q[c] becomes Q' in row r's rotation, and w(c) becomes r.

When all edges of the row are in, the new state replaces the old, and the fresh mark
clears. ``MIN1`` is the smallest code, ``POS`` the lowest position that has it, ``MIN2``
the smallest code of the other edges and ``SIGN`` the XOR of all the signs. The result
does not depend on the order of the edges within the row, nor on the order of the rows
within a group, because rows of a group share no column.

Termination. When every read-time check of iteration t was zero, or t is the cap, a
check pass follows. It computes the syndrome of the hard decisions of
``sat(Q[c] + R_w)`` over all rows and changes nothing. A zero syndrome ends the stage
as converged with ITERATIONS = t. Otherwise, at the cap the stage fails with
ITERATIONS = cap and SYNDROME = the weight found, and below the cap the next iteration
starts.

Results. The hard decision of a bit is 1 when ``sat(Q[c] + R_w)`` of its column,
rotated back to the column's own order, is negative. A converged stage writes the S + M
decoded bytes and completes as ``OK`` or ``CRC_MISMATCH`` with SYNDROME = 0. CORRECTED
is the number of stored bits (neither shortened nor punctured) whose hard decision
differs from image 0. A failed stage writes nothing.

Release bound. Let E be the number of edges of the job's code view. A stage that fails
at the cap takes at most cap x 2 x (E + 16 x MB) + 256 cycles from the end of its
input passes to its response. Input passes and the output and count passes are paced by
memory. The code view is built while image 0 is read, and any part of that build that
is not hidden there adds at most 2 x (n_info + MB) + 16 cycles.

Post-processor
--------------

A min-sum decoder that fails on a trapping set stops with a few unsatisfied checks, and
more iterations rarely help. The post-processor weakens the channel values of the bits
that take part in those checks to a small magnitude and decodes again from the channel,
so the other bits carry their full reads and pull the weakened ones back. We call this
the erase, although the bits keep their sign: erasure to 0 rescued fewer failed soft
stages in the model (README, *Post-processor*). It runs in the min-sum engine on the
job's last stage and holds no state between jobs.

Trigger. The post-processor runs when all of these hold:

* the job is a decode with PP set, and the stage is its LAST stage and a min-sum stage,
* the stage fails at its cap, with final weight w from the cap's check pass,
* 0 < w <= ``PP_CTRL.WMAX``.

A stage below LAST, a converged stage, a bit-flipping stage, an estimate and an XOR job
never post-process. ``PP_CTRL.WMAX`` = 0 turns the post-processor off. ``PP_CTRL`` is
written only while the engine is disabled and idle (`PP_CTRL`_), so every job sees one
value, and PP is the only post-processor field held with a job.

Steps. The engine runs these after the cap's check pass, bit-exact with the model:

#. List pass. A check pass with no writes records every unsatisfied check (r, i), row r
   and check bit i in row r's order, in a list of 16 entries. The list then holds
   exactly the w checks found at the cap. More than 16 cannot occur, because w <= 16.
#. Re-read. The stage's images are read again and its input passes run as at the
   start of the stage, so Q[c] holds the channel values and no column has a last writer.
   The code view is built again and is the same, because the slot cannot change while
   the job holds its use count.
#. Erase pass. For each listed (r, i) and each edge (c, s) of row r, bit
   j = (i + s) mod 256 of column c takes Q[c][j] = +3 when its channel value is positive
   and -3 when it is negative, unless it is a shortened bit of the partial column
   n_info - 1, which keeps +63. A punctured bit stays 0. Bits on several listed checks
   take the same value. The data stays in the column's own order and no last writer is
   set.
#. Re-decode. Every row is fresh and no column has a last writer. Iterations t = 1 to
   ``PP_CTRL.CAP`` run with the update, check pass and termination of `Min-sum path`_.

Outcome. A re-decode that converges completes like a converged stage, as ``OK`` or
``CRC_MISMATCH``, with its decisions written and CORRECTED counted against image 0. A
re-decode that fails at ``PP_CTRL.CAP`` completes as ``UNCORRECTABLE`` with the
destination untouched. The completion has PP = 1 and PP_WEIGHT = w. ITERATIONS is the
stage's cap plus the re-decode's iterations, so it never exceeds
``MS_ITER_CAP`` + ``PP_CTRL.CAP``, and SYNDROME is 0 after convergence and the last
weight found otherwise.

Errors and abort. A read error in the re-read ends the job as ``READ_ERROR`` with the
destination untouched, and a write error as ``WRITE_ERROR``, as in a stage. An abort is
taken as in a stage: during the re-read as during input passes, and at the next row
boundary of the list, erase and decode passes. The job then completes as ``ABORTED``
with the destination untouched. The wait bound of `Min-sum wait bound`_ applies to the
re-read as to every min-sum read.

Release bound. A stage that runs the post-processor takes at most
(cap + ``PP_CTRL.CAP`` + 1) x 2 x (E + 16 x MB) + 512 cycles from the end of its input
passes to its response, not counting the re-read's input passes, which memory paces.
This covers the cap's iterations and check passes, the list pass, the erase pass and the
re-decode's iterations and check passes. The jobs queued behind it in the min-sum queue
wait that long.

Estimate jobs
=============

An estimate weighs up to five reads of one sector, taken at read thresholds one step
apart in increasing order, without decoding them. Software uses the record to move its
read threshold towards the valley between the two levels of the cells. The job runs on
the fast path, holds one tag and one slot use count until its completion, and never
escalates.

Images and weights
------------------

Image 0 is at IMG0, and image j + 1 is at the list entry j (the 64-bit little-endian
address at IMGLIST + 8 j), as for the soft stage. Entries j >= NIMG - 1 are ignored.
Every image has the stored image layout of
`Codeword layout`_. For each image k the block computes:

* ``ONES_k``, the number of 1 bits among the stored bits of the image (data, metadata
  and stored parity, never shortened or punctured positions),
* ``WEIGHT_k``, the syndrome weight after the punctured start, which is the weight a
  bit-flipping stage starts from (steps 1 and 2 of `Bit-flipping decoder`_). No
  iteration runs.

The stored bits of one image number B = 8 (S + M) + 256 MB - P. A read far from the
valley is nearly all zeros or all ones, and its syndrome weight can be small because an
all-zero word is a codeword. An image therefore takes part in the search only when
both hold:

* 3 B <= 8 ``ONES_k`` <= 5 B (ones between 3/8 and 5/8 of the stored bits, as for
  scrambled data),
* ``WEIGHT_k`` < 112 MB (7/16 of the checks, below the half that random data gives).

The limits are fixed. The record carries every image's weight and ones count, so
software can apply limits of its own.

Search
------

Let COUNT be the number of images that take part. When COUNT is 0, FIRST, LAST,
EDGE_LO, EDGE_HI and OFFSET are 0 and LEAST is ``0x1FFF``. Otherwise:

* LEAST is the least weight among the images that take part,
* FIRST is the lowest index of an image that takes part with weight LEAST,
* LAST is the highest index j >= FIRST such that every image from FIRST to j takes part
  with weight LEAST (the run of least weights),
* EDGE_LO is set when FIRST is 0 or image FIRST - 1 does not take part, and EDGE_HI
  when LAST is NIMG - 1 or image LAST + 1 does not take part,
* FEW is set when COUNT < 3.

A run of one image with neither edge flag set is refined by the parabola through its
weight b and the weights a and c of images FIRST - 1 and FIRST + 1. With D = a - 2b + c
and N = 4 (a - c), OFFSET = sign(N) floor((2 abs(N) + D) / (2 D)), which is N / D rounded
half away from zero. It lies in -4 to +4 eighths of a step, and a positive value puts
the valley above image FIRST. In every other case OFFSET is 0. The estimated threshold
is FIRST + OFFSET / 8 steps from image 0 for a refined run, and the run's centre
(FIRST + LAST) / 2 otherwise.

Two cases show the tie rule. Weights 0, 0, 0, 0, 0 give FIRST 0, LAST 4 and both edge
flags. Weights 9, 3, 0, 0, 0 give FIRST 2, LAST 4 and EDGE_HI. Neither is refined.

Record
------

The record is one 32-byte beat at DST, written with every strobe set, as eight
little-endian dwords. Bits not named are 0, and images k >= NIMG have weight and ones
count 0 and never take part.

.. list-table::
   :header-rows: 1
   :widths: 10 10 14 66

   * - DW
     - Bits
     - Field
     - Meaning
   * - k (0 to 4)
     - 12:0
     - WEIGHT
     - ``WEIGHT_k`` of image k
   * - k (0 to 4)
     - 31:16
     - ONES
     - ``ONES_k`` of image k
   * - 5
     - 2:0
     - FIRST
     - First image of the run of least weights
   * - 5
     - 6:4
     - LAST
     - Last image of the run
   * - 5
     - 8
     - EDGE_LO
     - The run touches the low end of the images that take part
   * - 5
     - 9
     - EDGE_HI
     - The run touches the high end of the images that take part
   * - 5
     - 10
     - FEW
     - Fewer than three images took part
   * - 5
     - 14:12
     - COUNT
     - Images that took part
   * - 5
     - 20:16
     - PART
     - Bit k set when image k took part
   * - 5
     - 31:24
     - OFFSET
     - Refined offset in eighths of a step, two's complement
   * - 6
     - 15:0
     - STORED
     - B, the stored bits of one image
   * - 6
     - 28:16
     - LEAST
     - Least weight among the images that took part

Outcomes
--------

An estimate that completes as ``ESTIMATED`` has written its record and received the
write response, and its completion carries LEAST in SYNDROME. The other outcomes are
those of a decode, with these rules:

* A read error on any image or on the list ends the job as ``READ_ERROR`` and no record
  is written.
* When the list is read, entries 1 to NIMG - 1 are checked like IMG0 (32-byte aligned,
  bits 63:40 clear) and each image range ``[IMGk, IMGk + L)`` must not overlap the
  record. A failure completes the job as ``BAD_DESC``. Only the list has been read, and
  no record is written.
* An abort follows `Abort`_: an estimate whose response the engine has not yet accepted
  completes as ``ABORTED``, whatever its list, images or record write gave, and its
  record is undefined. Once the list has passed its checks, all NIMG images are handed
  to the fast path even after an abort, so the fast path answers the job once.
* The slot use count taken at fetch is returned with the completion, whatever the
  outcome.
* An error response on the record write gives ``WRITE_ERROR``.
* Estimates are not counted in the ``STAT_*`` registers.

Cost on the fast path
---------------------

The job engine reads the list when the estimate reaches the head of the fast-path queue
and hands the images to the fast path one after another, with no other job between
them. The list read takes one ring-fetch read, and the fast path finishes the sectors it
already holds meanwhile. Each image then takes one sector load, ceil(L / 32) read beats,
and is weighed in about MB + 12 cycles while the next image loads. The record is a
single write beat. An estimate of NIMG images therefore costs the fast path at most
NIMG sector loads plus the list read latency, and writes 32 bytes where a decode writes
S + M.

XOR jobs
========

An XOR job (opcode 4) builds the byte-wise XOR of 1 to 64 buffers of user data. The
controller uses it across the sectors of a stripe: on the write path it builds the user
data of a parity sector, which an ordinary encode job then encodes, and on the read path
it rebuilds a lost member from the corrected data of the others and of the parity sector.
The job runs on the min-sum engine, waits in the min-sum queue in order with min-sum
stages, and holds one tag until its completion. It names no code slot and takes no use
count.

Sources and destination
-----------------------

Each source is a buffer of S + M bytes, data then metadata, the layout a decode writes to
its destination. Source 0 is at IMG0, and source j (1 to NSRC - 1) is at list entry j - 1,
the 64-bit little-endian address at IMGLIST + 8 (j - 1). The list holds NSRC - 1 entries.
It is read in 32-byte beats of four entries as the job goes, and the entries of its last
beat beyond entry NSRC - 2 are ignored. PQ is ignored, and so is the code slot.

Byte i of the destination (0 <= i < S + M) is the XOR of byte i of every source. The job
writes exactly those S + M bytes at DST. Every source and list read completes before the
first destination write, so the destination may overlap a source or the list.

Checks
------

At fetch an XOR job completes at once as ``BAD_DESC``, with no data access, when:

* NSRC is 0 or above 64,
* MQ > 8,
* IMG0 or DST is not 32-byte aligned, has a bit set in 63:40, or its buffer
  ``[A, A + S + M)`` ends above 2^40,
* NSRC > 1 and IMGLIST is not 32-byte aligned, has a bit set in 63:40, or the list
  ``[IMGLIST, IMGLIST + 8 (NSRC - 1))`` ends above 2^40.

An XOR job has no overlap check. Each list entry in use is checked when its beat arrives,
by the rule for IMG0 above (32-byte aligned, bits 63:40 clear, the buffer ending at or
below 2^40). A failing entry ends the job as ``BAD_DESC``: the engine requests no further
read, the reads in flight drain and their beats are dropped, and nothing is written.
Sources before the failing entry may have been read.

Processing
----------

The engine reads the sources in order, each as one transfer of B = ceil((S + M) / 32)
beats, with the list beats among them. All its reads use one read ID, with at most two
bursts of at most 16 beats outstanding, so their data returns in the order requested.
Source 0 is written into the accumulator, one bit of every APP memory word of the
information columns, and every later source is XORed into it in place at one column a
cycle. Bytes of the last beat beyond S + M are cleared, and columns beyond the last
information column are never read or written.

After the last column of the last source, an output pass streams the accumulator through
the min-sum output path, which computes CRC-32 over the S + M bytes and writes them to DST
in bursts through the min-sum write client. There are no iterations, messages or count
pass.

XOR outcomes
------------

When a job meets several outcomes, the first in this order is reported: ``BAD_DESC``,
``ABORTED``, ``READ_ERROR``, ``WRITE_ERROR``, then ``OK`` or ``CRC_MISMATCH``.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Status
     - Destination
     - Completion fields
   * - ``OK``
     - Holds the S + M bytes of the XOR
     - CRC of the written bytes. With CHECK set it equals CRC
   * - ``CRC_MISMATCH``
     - Holds the S + M bytes of the XOR
     - CRC of the written bytes, which differs from CRC. Only with CHECK set
   * - ``ABORTED``
     - Untouched, except when the abort met the start of the output pass
       (`Concurrent requests`_)
     - None
   * - ``READ_ERROR``
     - Untouched
     - None
   * - ``WRITE_ERROR``
     - Undefined within its range
     - None
   * - ``BAD_DESC``
     - Untouched
     - None

STAGE, ITERATIONS, CORRECTED and SYNDROME are 0. A read error on a source or on a list beat
ends the job as ``READ_ERROR``: no further read is requested, the reads in flight drain
and nothing is written. Entries of a list beat with an error response are not checked.

An abort that finds the job before its output pass begins stops its read requests at once.
The beats still due are dropped, and the job completes as ``ABORTED`` once they have
drained. The job's result is committed when its output pass begins, so an abort after that
is ``LATE`` and the job completes normally (`Abort`_).

The engine takes its next job only when no read of the previous one is in flight, so no
beat of one job reaches another. XOR jobs are not counted in the ``STAT_*`` registers.

Engine time
-----------

An XOR job holds the min-sum engine for its reads, paced by memory, and one output pass.
Let R be the cycles from a read burst's AR handshake to its first R beat, and K the job's
read bursts, K <= NSRC (ceil(B / 16) + 1) + ceil((NSRC - 1) / 4). With a memory that then
delivers each burst's beats back to back, accepts writes without wait and answers each
write within R cycles, and with no other client on the channels, the engine accepts the
job and answers it within

  T = (K + 2) (R + 24) + 2 B + 64 cycles.

Min-sum stages queued behind it wait that long. Under a busy fast path the engine's reads
and writes go after the fast path's, within the bound of `Min-sum wait bound`_.

AXI usage
=========

AXI transactions of the block have these attributes:

.. list-table::
   :header-rows: 1

   * - Signal
     - Value
   * - ``AxSIZE``
     - 5 (32 bytes)
   * - ``AxBURST``
     - INCR
   * - ``AxLEN``
     - 0 to 15 (1 to 16 beats)
   * - ``AxLOCK``, ``AxPROT``, ``AxQOS``
     - 0
   * - ``AxCACHE``
     - ``4'b0011``
   * - ``AxID[3:2]``
     - Client, see below
   * - ``AxID[1:0]``
     - 0

A burst starts on a 32-byte boundary and does not cross a 512-byte boundary (so
never a 4 KiB one). An encoder output burst does not cross a 256-byte boundary either, so
it has at most 8 beats. A completion write is one beat at the 32-byte aligned address that
contains the entry, with ``WSTRB`` set for the entry's 16 bytes only.

.. list-table::
   :header-rows: 1

   * - ID[3:2]
     - Read client
     - Write client
   * - 0
     - Ring fetch
     - Fast-path result writer
   * - 1
     - Fast-path loader
     - Min-sum output
   * - 2
     - Min-sum reader
     - Encoder output
   * - 3
     - Encoder input
     - Completion writer

Ordering and limits:

* at most 16 read bursts (AR issued, last R beat not yet received) and at most 16
  write bursts (AW issued, B not yet received) are outstanding,
* a write burst's AW is issued only when all of its data is buffered in the block, except
  an encoder output burst, which may be issued once the encoder has taken its last
  information column and three of the burst's beats are buffered. The encoder then offers
  the rest at one beat a cycle, with at most three cycles in which it offers none, and it
  completes every transfer it has begun whatever an abort or an error does to its job, so
  W has no gap inside such a burst while ``m_axi_wready_i`` is high and the burst always
  reaches its last beat. W beats may go out before, with or
  after their AW handshake, and never wait for ``m_axi_awready_i``. W bursts keep the
  order of their AW addresses, with no beats of another burst in between,
* read arbitration is loader, ring fetch, encoder, min-sum in that priority, with at most
  two min-sum bursts outstanding, except for the grant of `Min-sum wait bound`_,
* a min-sum read burst is also held back while the loader or the ring fetch has a
  transfer waiting or bursts not yet issued, while a ring fetch burst is outstanding, and
  while a bit-flipping sector waits to load and one of the fast path's two input buffers
  is free or holds a sector that is being reported or written out,
* write arbitration is per burst, fast path, completion, encoder, min-sum in that
  priority, and a min-sum write burst is also held back while the fast path has a write
  transfer waiting, bursts not yet issued or beats buffered, except for the grant of
  `Min-sum wait bound`_ and during an encoder tail,
* an encoder tail starts in the cycle after the encoder has six source beats left to take,
  unless a burst has waited ``MS_WAIT`` cycles (`Min-sum wait bound`_). From then until
  the encoder's last write burst is granted, no write burst of another client is granted,
  and that includes the grant of the wait bound. The encoder takes the third-last source
  beat only if, two cycles before, the beats that W still had to carry ahead of it were at
  most ten: the encoder's beats in its write buffer and the beats of other clients' write
  bursts already granted, not counting the beat in the W output register. With a memory
  that takes every AW and W beat at once and fewer than 16 write bursts outstanding, the
  last parity beat of an encode goes out within 40 cycles of its last source beat on R,
  whatever the other clients write. With no other job in the block and a memory that is
  always ready, the encoder takes its source at one beat a cycle, and with only encodes
  back to back it takes the last six source beats of each encode one a cycle,
* responses are matched by ID, and responses with different IDs may arrive in any order
  AXI4 allows, including R beats of different IDs interleaved,
* ``m_axi_rready_o`` may be held low while the client that owns the next beat is busy. The
  block takes up to two R beats ahead of their client, so during an encoder tail the last
  source beat of the encode waits on R until the third-last has been taken. The memory must
  take AW and W and return B without waiting for ``m_axi_rready_o``.

Error responses:

* ``EXOKAY`` is treated as ``OKAY``,
* ``SLVERR`` or ``DECERR`` on a read beat or a write response of a job's data fails
  that job (``READ_ERROR`` or ``WRITE_ERROR``),
* ``SLVERR`` or ``DECERR`` on an estimate's list read, which goes through the ring
  fetch client (ID 0), fails that estimate as ``READ_ERROR`` and does not halt the engine,
* ``SLVERR`` or ``DECERR`` on a soft stage's list read, which goes through the min-sum
  reader (ID[3:2] = 2), fails the job as ``READ_ERROR`` and does not halt the engine,
* ``SLVERR`` or ``DECERR`` on a submission fetch or a completion write halts the engine, see
  `Concurrent requests`_,
* each failing burst is logged once in the ``ERR_*`` registers and counted once in
  ``ERR_COUNT``. A read burst counts once however many of its beats fail, and it carries
  the response of its first failing beat. A write burst counts once, with its B response.

A job that failed still drains the reads and writes it issued before it completes.

Min-sum wait bound
------------------

The min-sum engine (decode stages and XOR jobs) has the lowest priority on both channels,
and the completion writer comes after the fast path on the write channel, so a fast path
that keeps a request on a channel in every cycle would hold them back for ever. Each
channel therefore counts the cycles in which a min-sum burst is ready and not granted, and
the write channel keeps a second count for completion writes. A min-sum read burst is
ready when its transfer has a burst left to issue and fewer than two min-sum read bursts
are outstanding, and a write burst is ready when all its data is buffered. A count
restarts at 0 when its client is granted a burst and when the client has no burst ready.

When a count reaches ``MS_WAIT`` = 8,192 cycles, the next burst granted on that channel is
the waiting burst, ahead of every other client and whatever the hold-back rules above say.
Only that one burst goes first, and its count then starts again. When both counts of the
write channel are full, the completion write goes first and the min-sum burst takes the
next grant. The limit of 16 outstanding bursts per direction still applies.

A min-sum burst therefore waits at most ``MS_WAIT`` cycles plus the time until the
channel can take a burst (a free slot of the 16 outstanding, and for writes the end of
the W burst in progress, a completion write that went first and the end of an encoder
tail). An encoder tail holds the write channel for at most ``ENC_TAIL_HOLD`` = 128 cycles,
not counting cycles in which the memory holds AW or W, all 16 write bursts are
outstanding, or the encoder waits for a source beat that has not reached it. A tail
does not start while a count is full, so a burst whose count fills during a tail goes
first after it and meets at most that one tail. Under a saturated
channel the fast path gives up at most one burst of at most 16 beats in every ``MS_WAIT``
cycles, and on the write channel one completion beat as well, 0.2% of the channel.

The completion writer writes its entries one at a time, in the order the jobs finished,
and holds at most 64 of them, one for each tag. Each entry is a one-beat burst, ready at
most four cycles after the later of the job's answer and the grant of the entry ahead of
it. A job's completion write is therefore granted within

  64 (MS_WAIT + 4 + ENC_TAIL_HOLD) = 532,736 cycles

of the job's answer. Not counted are the cycles in which the memory or software holds the
writer: a completion write whose count is full waits for the channel to take a burst, or
the writer, with no write of its own waiting for a grant, cannot read its next entry
because four completion writes await their response, the completion ring is full or the
engine is halted. Also not counted are the cycles that the encoder tail's bound leaves
out. The bound holds for every job, and it matters for a min-sum or XOR job,
whose completion follows those of the fast-path jobs that finished before it.

Under the conditions of the fast-path target (80-cycle read latency, random backpressure,
sectors back to back) the fast path leaves gaps far more often than that. The longest
min-sum wait we measured there was about 2,100 cycles, a quarter of ``MS_WAIT``, and no
completion write reached ``MS_WAIT`` either, so the bound does not act and the fast path
yields no cycle to it.

Registers
=========

Access rules
------------

Registers are 32 bits wide at byte offsets of ``paddr_i``. An access fails with
``pslverr_o`` = 1 and changes nothing when:

* the address is not in the map, or its low two bits are not 0 (a read then returns 0),
* it writes a read-only register,
* it writes with ``pstrb_i`` other than ``4'hF``,
* it breaks a rule given with the register below.

Reads of a mapped address never fail, and write-only registers read as 0. Bits not
listed read as 0 and ignore writes. ``pprot_i`` is ignored. Accesses complete with
no wait state, except accesses to ``SLOT_CTRL`` and ``SLOT_CFG``, which hold ``pready_o``
low for two cycles, and accesses to the code-table window, which also wait for the
table's read port within the bound given under *Read port* in *Code table*. A write to
any other register takes effect at the end of its setup phase, so ``irq_o`` follows a
write of ``IRQ_ENABLE`` or ``IRQ_CLEAR`` at the edge that completes the access.

Register map
------------

Registers not given a reset value reset to 0.

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 58

   * - Offset
     - Name
     - Access
     - Contents
   * - ``0x000``
     - ``VERSION``
     - RO
     - Release, ``0x0001_0003`` (1.3)
   * - ``0x004``
     - ``CTRL``
     - RW
     - Enable, resume, statistics clear
   * - ``0x008``
     - ``STATUS``
     - RO
     - Engine state
   * - ``0x010``
     - ``IRQ_STATUS``
     - RO
     - Interrupt causes
   * - ``0x014``
     - ``IRQ_ENABLE``
     - RW
     - Interrupt enables, same bits
   * - ``0x018``
     - ``IRQ_CLEAR``
     - WO
     - Write 1 to clear ``IRQ_STATUS`` bits
   * - ``0x020``
     - ``SQ_BASE_LO``
     - RW
     - [31:6] submission ring base, bits 5:0 read 0
   * - ``0x024``
     - ``SQ_BASE_HI``
     - RW
     - [7:0] base bits 39:32
   * - ``0x028``
     - ``SQ_SIZE``
     - RW
     - [11:0] entries - 1
   * - ``0x02C``
     - ``SQ_TAIL``
     - RW
     - [11:0] submission doorbell
   * - ``0x030``
     - ``SQ_HEAD``
     - RO
     - [11:0] next entry to fetch
   * - ``0x040``
     - ``CQ_BASE_LO``
     - RW
     - [31:4] completion ring base, bits 3:0 read 0
   * - ``0x044``
     - ``CQ_BASE_HI``
     - RW
     - [7:0] base bits 39:32
   * - ``0x048``
     - ``CQ_SIZE``
     - RW
     - [11:0] entries - 1
   * - ``0x04C``
     - ``CQ_HEAD``
     - RW
     - [11:0] completion doorbell
   * - ``0x050``
     - ``CQ_TAIL``
     - RO
     - [11:0] tail, [16] phase (1 after reset)
   * - ``0x060``
     - ``ABORT_CID``
     - WO
     - [15:0] CID, a write starts an abort
   * - ``0x064``
     - ``ABORT_STATUS``
     - RO
     - Abort result
   * - ``0x070``
     - ``BF_ITER_CAP``
     - RW
     - [5:0] bit-flipping cap 1 to 63, reset 20
   * - ``0x074``
     - ``MS_ITER_CAP``
     - RW
     - [5:0] min-sum cap 1 to 63, reset 30
   * - ``0x078``
     - ``MS_OFFSET``
     - RW
     - [3:0] min-sum offset, reset 2
   * - ``0x07C``
     - ``PP_CTRL``
     - RW
     - [4:0] WMAX, reset 0; [13:8] CAP, reset 30
   * - ``0x080 + 4n``
     - ``BF_SCHEDn``, n = 0 to 3
     - RW
     - Flip thresholds
   * - ``0x0A0 + 4s``
     - ``SLOT_CTRLs``, s = 0 to 3
     - RW
     - Slot enable
   * - ``0x0B0 + 4s``
     - ``SLOT_STATUSs``
     - RO
     - Slot state
   * - ``0x0C0 + 4s``
     - ``SLOT_CFGs``
     - RW, protected
     - Parity parameters of the slot
   * - ``0x100``
     - ``STAT_DECODES``
     - RO
     - Decode stage results
   * - ``0x104``
     - ``STAT_CORRECTED``
     - RO
     - Decodes completed ``OK``
   * - ``0x108``
     - ``STAT_UNCORR``
     - RO
     - Decodes completed ``UNCORRECTABLE``
   * - ``0x10C``
     - ``STAT_CRC_FAIL``
     - RO
     - Decodes completed ``CRC_MISMATCH``
   * - ``0x110``
     - ``STAT_BITS``
     - RO
     - Sum of CORRECTED
   * - ``0x114``
     - ``STAT_ITERS``
     - RO
     - Sum of ITERATIONS
   * - ``0x118``
     - ``STAT_PP_RUNS``
     - RO
     - Min-sum results with PP = 1
   * - ``0x11C``
     - ``STAT_PP_RESCUES``
     - RO
     - Min-sum results with PP = 1 and status ``OK``
   * - ``0x120``
     - ``ERR_ADDR_LO``
     - RO
     - Address bits 31:0 of the burst of the latest error response
   * - ``0x124``
     - ``ERR_ADDR_HI``
     - RO
     - [7:0] address bits 39:32
   * - ``0x128``
     - ``ERR_INFO``
     - RO
     - Latest error response
   * - ``0x12C``
     - ``ERR_COUNT``
     - RO
     - Error responses, saturating
   * - ``0x4000 + 0x1000s + 4(4c + g)``
     - Code-table window
     - RW, protected
     - Slot s, column c (0 to 129), group g

VERSION
-------

``VERSION`` names the release that the RTL was built for. A change within a release's
feature set raises ``MINOR``, and a change that breaks software written for an earlier
release raises ``MAJOR``. A tree between two releases reads as the last release.

.. list-table::
   :header-rows: 1
   :widths: 10 14 10 66

   * - Bits
     - Field
     - Access
     - Meaning
   * - 15:0
     - MINOR
     - RO
     - Minor release, 3
   * - 31:16
     - MAJOR
     - RO
     - Major release, 1

CTRL
----

.. list-table::
   :header-rows: 1
   :widths: 10 14 10 66

   * - Bits
     - Field
     - Access
     - Meaning
   * - 0
     - EN
     - RW
     - 1 fetches submission entries. A write of 0 stops fetching, and jobs in flight
       still complete. A write that sets EN from 0 to 1 restarts the ring pointers
       (SQ head and tail, CQ head and tail to 0, phase to 1) and fails with PSLVERR
       unless ``STATUS.IDLE`` = 1.
   * - 1
     - RESUME
     - W1, reads 0
     - Writing 1 while halted retries the failed ring access and leaves the halt. No
       effect otherwise. With EN = 0, RESUME leaves the halt and retries a failed
       completion write, but no submission read.
   * - 2
     - STAT_CLR
     - W1, reads 0
     - Writing 1 clears the ``STAT_*`` and ``ERR_*`` registers

STATUS
------

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Bits
     - Field
     - Meaning
   * - 0
     - IDLE
     - No job in flight, no completion pending and no AXI transaction outstanding
   * - 1
     - HALTED
     - The engine halted on a ring access error
   * - 2
     - ENABLED
     - Copy of ``CTRL.EN``
   * - 14:8
     - BUSY_TAGS
     - Tags held, 0 to 64

IRQ_STATUS, IRQ_ENABLE and IRQ_CLEAR
------------------------------------

The bits are listed under `Interrupts`_. ``IRQ_STATUS`` bits are set by their events
and cleared by writing 1 to the same bit of ``IRQ_CLEAR``.

Ring registers
--------------

* ``SQ_SIZE`` and ``CQ_SIZE`` hold the number of entries minus 1. Values 1 to 4095 give
  rings of 2 to 4096 entries. The reset value 0 gives a ring of one entry, which can
  never hold a submission or accept a completion.
* ``SQ_BASE_*``, ``SQ_SIZE``, ``CQ_BASE_*`` and ``CQ_SIZE`` writes fail with PSLVERR while
  ``CTRL.EN`` = 1.
* A doorbell write (``SQ_TAIL`` or ``CQ_HEAD``) of a value above the register's
  ``*_SIZE`` fails with PSLVERR and changes nothing. The check and the stored value use
  the index field (bits 11:0) only, so a write of 0x1000 stores 0. A doorbell read
  returns the last value written.
* The engine does not check a doorbell against its own pointers. A new ``SQ_TAIL``
  submits the entries from ``SQ_HEAD`` up to it, counted around the ring, so a tail
  moved backwards submits the entries it wraps over. A new ``CQ_HEAD`` lets the engine
  write completions until its tail is one below that head, so a head moved past the
  tail lets the engine overwrite entries that software has not read. Both are software
  errors that the block does not report.
* Doorbells written while ``CTRL.EN`` = 0 are lost when EN is next set, because the
  pointers restart then.

ABORT_STATUS
------------

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Bits
     - Field
     - Meaning
   * - 0
     - PENDING
     - The abort matched no tag and waits for the entry to be fetched
   * - 1
     - FOUND
     - A job was aborted
   * - 2
     - NOT_FOUND
     - The submission head reached the latched tail without a match
   * - 3
     - LATE
     - Only jobs whose result was already committed matched
   * - 31:16
     - CID
     - CID of the latest accepted abort

A write to ``ABORT_CID`` fails with PSLVERR and changes nothing while PENDING = 1, and
also when its setup phase directly follows the access of an accepted ``ABORT_CID`` write.
Software retries such a write. ``ABORT_STATUS`` shows PENDING or the result from the
first access after an accepted write.
Otherwise it clears FOUND, NOT_FOUND and LATE, stores the CID and starts the abort
described in `Concurrent requests`_.

BF_SCHEDn
---------

Eight thresholds of 3 bits. Iteration t (1 to 8) uses bits 3(t-1)+2:3(t-1), and later
iterations use entry 8. Values 0 to 7 are all stored, and a threshold of 0 is used as 1.

.. list-table::
   :header-rows: 1

   * - Register
     - Reset value
     - Thresholds of iterations 1 to 8
   * - ``BF_SCHED0``
     - ``0x006D_B6E4``
     - 4, 4, 3, 3, 3, 3, 3, 3
   * - ``BF_SCHED1``
     - ``0x006D_B6DC``
     - 4, 3, 3, 3, 3, 3, 3, 3
   * - ``BF_SCHED2``
     - ``0x006D_B6DB``
     - 3, 3, 3, 3, 3, 3, 3, 3
   * - ``BF_SCHED3``
     - ``0x006D_B924``
     - 4, 4, 4, 4, 3, 3, 3, 3

Iteration caps and offset
-------------------------

A write to ``BF_ITER_CAP`` or ``MS_ITER_CAP`` whose cap field (bits 5:0) is 0 fails
with PSLVERR, whatever the higher bits hold, so 0x40 fails too. ``MS_OFFSET``
takes any value 0 to 15.

PP_CTRL
-------

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Bits
     - Field
     - Meaning
   * - 4:0
     - WMAX
     - Largest final weight that starts the post-processor, 0 to 16. 0 turns it off.
   * - 13:8
     - CAP
     - Iteration cap of the re-decode, 1 to 63

A write fails with PSLVERR and changes nothing when ``CTRL.EN`` = 1 or ``STATUS.IDLE`` =
0, when WMAX is above 16, or when CAP is 0.

Statistics
----------

The ``STAT_*`` counters are 32 bits, saturate at ``0xFFFF_FFFF`` and clear on
``CTRL.STAT_CLR``. They count stage results, as the fast path and the min-sum engine hand
them to the job engine, so a job that escalates counts once per stage it ran. A result
that a decoder itself returns as ``ABORTED`` (the abort reached it before it decoded) is
not counted. A job whose completion the engine turns into ``ABORTED`` because the abort
came before the commit is still counted. ``STAT_CORRECTED``, ``STAT_UNCORR`` and
``STAT_CRC_FAIL`` count the results with status ``OK``, ``UNCORRECTABLE`` and
``CRC_MISMATCH``. ``STAT_BITS`` and ``STAT_ITERS`` add up the CORRECTED and ITERATIONS of
those three kinds of result, and other results add 0. ``STAT_PP_RUNS`` counts the min-sum
results that ran the post-processor, whatever their status, and ``STAT_PP_RESCUES`` those
of them with status ``OK``. The post-processor has run once its list pass starts, so a
result that then ends as ``READ_ERROR`` (in the re-read or in the count pass) or as
``WRITE_ERROR`` is counted in ``STAT_PP_RUNS``. When both decoders hand over a result in
the same cycle, both are counted. A ``BAD_DESC`` from the image-list check counts in
``STAT_DECODES`` only. Jobs that complete at fetch and XOR jobs are not counted.

ERR_INFO
--------

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - RESP
     - ``RRESP`` or ``BRESP`` of the error
   * - 2
     - WRITE
     - 1 for a write response
   * - 4:3
     - CLIENT
     - ID[3:2] of the burst
   * - 8
     - VALID
     - An error has been logged since reset or ``CTRL.STAT_CLR``
   * - 31:16
     - CID
     - CID of the completion whose failed write halted the engine, for an error on a
       completion write, otherwise 0

``ERR_ADDR_*`` and ``ERR_INFO`` describe the latest failing burst. They and
``ERR_COUNT`` clear on ``CTRL.STAT_CLR``.

SLOT_CTRL, SLOT_STATUS and SLOT_CFG
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 20 10 14 56

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``SLOT_CTRLs``
     - 0
     - EN
     - Reads as ``SLOT_STATUS.ENABLED``. Writing 1 starts the enable check and fails with
       PSLVERR if the slot is enabled or checking. Writing 0 disables the slot at once
       and always succeeds.
   * - ``SLOT_STATUSs``
     - 0
     - ENABLED
     - The slot serves new jobs
   * - 
     - 1
     - CHECKING
     - The enable check is running
   * - 
     - 2
     - REJECTED
     - The latest check failed
   * - 
     - 6:4
     - ERR
     - Reason of the latest failed check, and 0 while a check runs and after a check
       that passed or was cancelled
   * - 
     - 14:8
     - USE
     - Jobs holding the slot, 0 to 64
   * - ``SLOT_CFGs``
     - 4:0
     - MB
     - Parity block rows
   * - 
     - 12:8
     - m
     - Middle row of p0
   * - 
     - 23:16
     - x
     - Shift of p0 at rows 0 and MB-1

Code table
==========

Slot format
-----------

Each of the four slots holds the information part of one base matrix, one word per
information column and group, plus the ``SLOT_CFG`` values. The window word of slot s,
column c and group g is at ``0x4000 + 0x1000 * s + 4 * (4c + g)``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - Shift of the circulant
   * - 10:8
     - Row index within group g (row = 4 * index + g)

Window addresses of a slot with c >= 130 fail with PSLVERR, for reads too.

The four words of a column are stored together, so a window write reads the column,
replaces its word and writes the column back. The first write to a column after reset
sets its other three words to 0. Reads of a column that has not been written since reset
return undefined data.

Enable check
------------

Writing 1 to ``SLOT_CTRL.EN`` starts a check that walks the slot one column at a time with
``SLOT_STATUS.CHECKING`` = 1. The walk reads through the table's shared read port, so it
ends within 140 cycles of the write on an idle port and later while the data path reads
the table, each read waiting no longer than the bound given under *Read port*. A slot with
a column not written since reset is rejected without a walk. At the end of the check the
slot is either enabled, or left disabled with REJECTED = 1 and one of these codes in ERR:

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - ERR
     - Rejected when
   * - 1
     - MB is not 12, 16 or 20
   * - 2
     - m < 1, m > MB - 2, or m mod 4 is neither 1 nor 2
   * - 3
     - An information circulant has a row index >= MB/4 (a row at or above MB)
   * - 4
     - A block row has more than 64 circulants, counting its information circulants and
       the parity circulants of the row
   * - 5
     - A column of the slot has not been written through the window since reset

Code 5 is reported ahead of all others. Otherwise, when several reasons apply, the
lowest code is reported. Weight 4 with one circulant per group holds by construction of
the format. Either way the check raises the ``SLOT`` interrupt cause. A write of 0 to ``SLOT_CTRL.EN`` during the check cancels it. The slot
stays disabled, ``CHECKING`` and ``REJECTED`` read 0, and no ``SLOT`` interrupt is raised.

Write protection
----------------

A write to a slot's window or ``SLOT_CFG`` fails with PSLVERR and changes nothing while
the slot is enabled, checking, or has USE above 0. Reads always succeed. A slot
disabled while jobs use it therefore stays protected until the last of those jobs has
written its completion.

Reset contents
--------------

After reset all slots are disabled with USE = 0 and ``SLOT_CFG`` = 0. The table itself
is not reset, so its contents are undefined, and no column counts as written. Enabling a
slot before every column has been written is rejected with ERR = 5. A reset while the
block runs (a warm reset) leaves the old contents in place but clears the written
columns too, so software must write the matrix again before it enables the slot.

Software writes a slot's ``SLOT_CFG`` and all 520 window words, then enables the slot.
The default matrices for MB = 12, 16 and 20 are in ``sw/dgn_default_codes.h`` as
``SLOT_CFG`` values and window words in address order.

Read port
---------

The table has one read port. It serves the fast-path loader and the encoder first (they
share the AXI read data, so together they need at most one read a cycle), then the
min-sum view build, and then the enable walk and the register window. Parity columns are
built from ``SLOT_CFG`` and take no read. The flipping core reads its own copy of the
circulants, filled by the loader, and never uses the port.

The walk and the window take every port cycle that the loader, encoder and min-sum view
leave free. When the walk or the window has waited 16 cycles with neither granted, the
next port cycle goes to one of them ahead of the other clients. When both wait, they take
turns, and the one that did not have the last grant of the two goes first. A window access
therefore waits for at most one walk read, never for the rest of a walk. These bounds hold
whatever the other clients request:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Quantity
     - Bound
   * - Cycles from the first cycle of a window access with ``psel_i`` and ``penable_i``
       high to the cycle with ``pready_o`` high (wait states)
     - at most 37, and 4 when the port is idle
   * - Cycles a walk read waits for the port
     - at most 33
   * - Port cycles taken ahead of the loader, encoder and min-sum view
     - at most one in any 17 consecutive cycles

Window writes are only allowed to slots that are disabled and unused, so the wait never
changes what a job sees.

Interrupts
==========

``irq_o`` is a flop that follows the OR of ``IRQ_STATUS & IRQ_ENABLE`` one cycle later.

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Bit
     - Cause
     - Set when
   * - 0
     - CPL
     - ``CQ_TAIL`` advanced past a completion entry
   * - 1
     - HALT
     - The engine halted on a ring access error
   * - 2
     - DATA_ERR
     - A job completed as ``READ_ERROR`` or ``WRITE_ERROR``
   * - 3
     - ABORT
     - An abort was decided (FOUND, NOT_FOUND or LATE)
   * - 4
     - SLOT
     - A slot enable check finished, passed or failed

Concurrent requests
===================

Where requests meet on one resource, the outcome is given here. Where it says the order
is free, tests must accept either outcome.

Abort
-----

A write to ``ABORT_CID`` (with PENDING = 0) compares the CID with the CIDs of all busy
tags at once.

* Each matching tag whose result is not yet committed is marked aborted, and the status
  becomes FOUND. A result is committed in the cycle the engine accepts the unit's
  response handshake for the tag. Jobs that complete at fetch (``BAD_DESC``,
  ``BAD_SLOT``, pending abort) are committed at fetch. An XOR job is committed in the
  cycle its output pass begins.
* If tags matched but all were committed, the status becomes LATE and the jobs complete
  normally.
* If no tag matched, PENDING is set and the current ``SQ_TAIL`` is latched. The first
  entry fetched with that CID completes at once as ``ABORTED`` with no data access and no
  use count, and the status becomes FOUND. If the submission head reaches the latched
  tail first, the status becomes NOT_FOUND. An entry whose fetch is in flight is still
  ahead of the head, because the head advances only when a fetched entry has been
  checked. A pending abort also wins over the descriptor checks of the entry it matches.

An aborted job keeps its tag and use count until all reads and writes it issued have
drained. It then completes as ``ABORTED`` whatever its unit returned, so a fetched
entry always gets one completion.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Abort meets
     - Outcome
   * - A job queued, loading, decoding or writing
     - FOUND, ``ABORTED``
   * - The cycle the decoder converges
     - FOUND, ``ABORTED``, because commit comes only after the result is written
   * - The engine accepting the job's response
     - Order free. Either FOUND with ``ABORTED``, or LATE with the normal completion.
       ABORT_STATUS always agrees with the completion.
   * - The start of an XOR job's output pass
     - Order free. Either FOUND with ``ABORTED``, the destination untouched or holding the
       result, or LATE with the normal completion
   * - The engine committing an estimate that ends at its list (read error or bad entry)
     - Order free. Either FOUND with ``ABORTED``, or LATE with the list's outcome. Once the
       completion is written and the tag is free, the abort finds no tag, as below.
   * - A committed job whose completion is not yet written (ring full or halted)
     - LATE, normal completion
   * - A job whose completion has been written
     - No tag matches, so the abort is pending and ends NOT_FOUND unless a later entry
       with the same CID is fetched before the latched tail
   * - A job not yet fetched (including all 64 tags busy)
     - PENDING, then FOUND when it is fetched, ``ABORTED``
   * - A job whose fetch read is in flight
     - PENDING, then FOUND when its entry arrives, ``ABORTED``
   * - A second ``ABORT_CID`` write while PENDING = 1
     - PSLVERR, nothing changes
   * - ``CTRL.EN`` set from 0 to 1 while PENDING = 1
     - NOT_FOUND, because the ring pointers restart

Code slots
----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Request meets
     - Outcome
   * - Slot disabled after a job's fetch
     - The job runs to its end on that slot. New jobs get ``BAD_SLOT``.
   * - Slot disabled or enabled in the cycle a job naming it is checked
     - Order free (``BAD_SLOT`` or a normal job)
   * - Window or ``SLOT_CFG`` write to a slot that is enabled, checking or in use
     - PSLVERR, nothing changes
   * - Slot rewritten and enabled while another slot's jobs run
     - Independent. Running jobs see no change.
   * - Enable check finishing while jobs naming the slot are fetched
     - Jobs checked before ENABLED = 1 get ``BAD_SLOT``
   * - Use count taken and returned in the same cycle
     - Both apply

Rings and engine
----------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Request meets
     - Outcome
   * - ``SQ_TAIL`` write during a fetch
     - The fetch in flight completes. Entries up to the new tail are fetched in order.
   * - Completion ring full
     - Finished jobs wait in finish order, holding their tags. Fetch goes on while tags
       are free. Nothing is lost or overwritten.
   * - All 64 tags busy
     - Fetch waits. Entries stay in the ring, and a pending abort still reaches them.
   * - Register writes while jobs run
     - Caps, offset, schedule and slot values are captured per job in the cycle the engine
       takes the checked entry, in which ``SQ_HEAD`` moves past it. Jobs already fetched
       keep their values. A write in the cycle of a fetch applies to that job or not, order
       free.
   * - Ring base or size write while ``CTRL.EN`` = 1
     - PSLVERR, nothing changes
   * - ``CTRL.EN`` set from 0 to 1 while not idle
     - PSLVERR, nothing changes
   * - Event and ``IRQ_CLEAR`` of the same bit in one cycle
     - The bit stays set
   * - ``CTRL.STAT_CLR`` in the cycle a response is counted
     - Order free for that one response

Ring access errors
------------------

An error response on a submission fetch or a completion write halts the engine:

* ``STATUS.HALTED`` is set, the error is logged in ``ERR_*`` (with the CID for a
  completion write) and the ``HALT`` cause is raised,
* while halted no submission read is requested and no completion is written, and jobs
  already running continue and then wait with their tags,
* software fixes the cause and writes ``CTRL.RESUME`` = 1. The engine retries the same
  access (the same submission entry, or the same completion at the same ring index with
  the same phase) and goes on.

A submission read that was requested before the halt is still issued on AR, even if its
grant comes after ``STATUS.HALTED`` is set. The engine checks the halt only when it
requests a read, because a request once made cannot be withdrawn from the AXI manager.
Up to three submission reads can appear on AR after ``STATUS.HALTED`` is set: the one
held by the ring fetch client, the one the AXI manager is splitting into bursts, and one
whose last burst waits for ``m_axi_arready_i``. One ring read carries up to four entries,
in at most two bursts.

After a completion-write error, the entries that these reads return are taken as jobs
and run like the jobs already running. After a submission-read error, the entries before
the failing beat are taken. The failing entry and every later one, including entries of
reads already requested, are dropped and fetched again after ``CTRL.RESUME``.

No completion is lost this way. When later completions had already landed behind the
failed one, the engine writes them again after the retried one, with the same content
except SQ_HEAD, which is the submission head at the time of the new write. A halt lasts until ``CTRL.RESUME`` or reset, and
``STATUS.IDLE`` stays 0 while a completion waits.
