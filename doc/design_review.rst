=============
Design review
=============

The findings below come from reviews of the architecture before the RTL was written and
of the later changes listed with each group of rows. Each is a concrete failing case.
Rows 1 to 15 come from the first review, which looked at ordinary operation, limits,
errors and mode changes, and the budgets. Rows 16 to 20 come from a second review of the
corrected architecture. Rows 21 to 25 come from a review of the later change that moved
the code table into a RAM without reset image. Row 26 comes from a review of the table's
read port. Rows 27 and 28 come from a review of the bounded read port. Rows 29 to 33 come
from a review of the layout budget and the read-threshold estimate, and rows 34 to 41
from a review of the estimate job's design, the partition of the bit-flipping decoder and
the port budget. Row 42 was found by layout runs under that budget, and rows 43 to 51
come from a review of its replacement, which counts every unit's port delays from a
reference register of the unit. Rows 52 to 55 come from a review of XOR parity recovery
and the min-sum wait bound. That reviewer also recounted the storage, the spacing of the
read-modify-write at the smallest sector and the wait bound under the fast-path target
conditions, and found no fault there. Rows 56 to 60 come from a review of the error-floor
post-processor. That reviewer also worked the policy exclusions, punctured bits, the
scoreboard between the erase pass and the re-decode, the reporting fields, abort, errors
and reset, the paths of the list extraction and the mask, the fast path and the
soft-path measurement, and found no fault there. Row 61 was found in the bit-exact model
on a near-codeword, and rows 62 to 66 come from a review of the rule that fixed it, the
minima's values limited to 15. That reviewer also recomputed the quantizer edges and the
bounds of the parity columns, and worked fresh rows, columns without a last writer, writers
two groups back, the check and output passes, escalation from the hard to the soft stage,
punctured bits and the tie rule, and found no fault there. Rows 67 to 70 come from a
review of the encoder's early write bursts and 256-byte write window, made after their RTL
had been written and measured. That reviewer also recounted the beats that W carries after
the last source beat, the signed count of buffered beats and the storage, and worked
deadlock through the write buffer, the min-sum hold rule and wait bound, error responses
on B and reset, and found no fault there. Rows 71 to 80 come from a review of the encoder's
tail, which closes the write channel to the other clients before the encoder's last source
beat, made before its RTL was committed. That reviewer also checked the AXI ordering rules,
the count of seven buffered beats, the 13 source beats before a second tail, read errors on
source beats, tiny jobs and back-to-back encodes, and found no fault there. Rows 81 to 92
come from a review of the change that starts the tail six source beats before the end and
bounds the clear by every beat W has to carry, made before its RTL was committed. That
reviewer also counted an encode alone from six beats left to the gate at every
destination offset, the partial burst against the limit, the rule that a waiting burst
meets at most one lock and the wait for the encoder's transfer, and found no fault there.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 32 26

   * - No.
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - 1
     - Min-sum at a 512-byte sector with 256 punctured bits and rate 0.867. Rows keep about
       five circulants, and row 1 reads a column of row 12 before row 12 has written it
       back
     - Serious
     - Scoreboard with a pending bit per column and per row. A circulant issues only when
       its column and the column's last writer are clear, otherwise a later circulant of
       the layer goes first.
     - dv/unit/ms_decoder (512-byte sectors with 256 punctured bits at all three rates,
       bit-exact), test_ms_short, and the assertions IssueColNotPending_A and
       IssueWriterNotPending_A in ``dgn_layer_seq``
   * - 2
     - The deferred message of a parity column, of p0, of a check pass across groups, or
       of the first rows of a job came from the wrong row or from the previous job
     - Serious
     - Last writer kept per column and read by every pass. Message 0 for a column with no
       writer, and a fresh bit per row for its first use in a job.
     - dv/unit/ms_decoder (all three rates, back-to-back stages on different slots and
       geometries, bit-exact), test_ms_hard, test_ms_layer_share
   * - 3
     - A soft job's output pass held the only result writer, and min-sum reads filled all
       16 outstanding bursts ahead of the loader
     - Serious
     - Separate output contexts, write bursts granted per burst with the fast path first
       and AW only when the data is buffered, a count pass of its own, at most two
       min-sum read bursts outstanding. Min-sum bursts also wait while the loader or the
       ring fetch has reads left or outstanding, while the loader can start a sector soon,
       and while the fast path has a write waiting, open or buffered
     - test_throughput, dv/unit/axi_mgr (phase_ms_cap, phase_fast_first) and
       test_throughput_soft: the bit-flipping sectors take the same cycles with soft jobs
       beside them
   * - 4
     - A job escalating from hard to soft min-sum read entry 1 as a reliable one in one
       stage and as region 1 in the other
     - Serious
     - Regions use entries 0 to 5, the hard stage uses entries 6 and 7
     - test_escalate (one job through all three stages, bit-exact), dv/unit/ms_decoder
   * - 5
     - With all 64 tags busy, an abort of a job still in the ring or in fetch found
       nothing, and the job later completed normally
     - Serious
     - Abort latched with the submission tail and matched against entries as they are
       fetched, result in ``ABORT_STATUS``
     - test_abort
   * - 6
     - Storage figures were low, and 22 APP rows in flops broke "APP memory in SRAM
       macros"
     - Minor
     - Table recounted, upper APP rows in 32 x 46 register files, images beyond the first
       named through a list
     - The storage count of ``make synth``, which checks the total against the limit. Its
       table per unit lists the macros, but no script checks that the APP rows are in them.
   * - 7
     - A row of more than 64 circulants overflowed the 6-bit first-minimum position, and
       the enable check was weak
     - Minor
     - Enable rejects such rows. Information columns have one circulant per group by the
       format, and the parity part is fixed by the hardware.
     - test_slot
   * - 8
     - Check passes were missing from the release bound
     - Minor
     - The bound counts a check pass with every iteration
     - dv/unit/ms_decoder (stages that fail at cap 3 in ``make test-ms_decoder`` and at
       cap 20 in ``make test-ms_decoder_cap20``, at every rate, cycles against the bound,
       and the run fails unless every timed stage fails at its cap) and ReleaseBound_A in
       ``dgn_layer_seq``
   * - 9
     - A register write during a job changed that job
     - Minor
     - Caps, offset and schedule captured per job at fetch
     - test_reg_midjob
   * - 10
     - An aborted job freed its tag while its reads were still in flight
     - Minor
     - Tag and use count held until all of the job's reads and writes have drained
     - test_abort (abort while loading at 80 cycles of read latency), and the testbench
       check in ``take_completion`` that fails a completion arriving while a read or
       destination write of its job is still outstanding
   * - 11
     - An error response on a completion write lost that completion
     - Minor
     - Engine halts and logs the CID, and ``CTRL.RESUME`` retries the same completion
     - test_axi_err
   * - 12
     - Soft escalation with one image repeated the hard decode
     - Minor
     - LAST = soft with NIMG = 1 is a bad descriptor
     - test_bad_desc
   * - 13
     - Bit flipping at heavy shortening read checks before its own flips had landed and
       oscillated
     - Minor
     - Each iteration drains the flipping pipeline before the next starts
     - dv/unit/bf_decoder (maximum shortening), test_geometry
   * - 14
     - Decode and write-out share the single flip plane and run in series
     - Minor
     - None needed. About 230 to 370 cycles a sector fits the 546-cycle budget.
     - test_throughput
   * - 15
     - The encoder repeats the loader's syndrome shifters
     - Minor
     - None. Sharing them would let encode jobs stall decode loads.
     - test_encode, make synth (storage count)
   * - 16
     - Enabling a slot overwrote the only min-sum view while a job on another slot was
       using it
     - Serious
     - Min-sum views built from the code table at the start of every min-sum job, never
       at slot enable
     - test_ms_slot (slot 3 rewritten and enabled while slot 1 decodes on min-sum)
   * - 17
     - An unchecked m (for example 0) hung the min-sum sequencer
     - Serious
     - Enable rejects MB other than 12, 16 or 20, m outside 1 to MB-2 or with m mod 4 not
       1 or 2, and information circulants at rows >= MB
     - test_slot (m = 0 at MB 12, 16 and 20 is rejected with ERR 2, and a min-sum job
       naming the rejected slot completes as BAD_SLOT)
   * - 18
     - After a reset of the block alone, read data of an old AXI transaction was taken as
       a new job's data
     - Serious
     - The fabric is reset with ``rst_ni``, or software stops and drains first
       (``CTRL.EN`` = 0, then ``STATUS.IDLE`` = 1)
     - test_reset
   * - 19
     - A min-sum job read image 0 again after its destination had overwritten it
     - Serious
     - A destination that overlaps any image of the job is a bad descriptor
     - test_bad_desc (a min-sum decode with its destination over image 0 is refused at
       fetch. Each list image 1 to 4 of a soft decode and of an estimate, one beat over the
       destination, gives BAD_DESC with the destination unchanged, and one beat clear of
       it the job completes normally)
   * - 20
     - A second abort replaced the first while the first job was still unfetched
     - Minor
     - ``ABORT_STATUS.PENDING``, and a second abort while pending fails with PSLVERR
     - test_abort
   * - 21
     - The table in 128 x 64 register files plus the flipping core's copies put the storage
       estimate at 768.8 kbit, over the limit
     - Serious
     - The table goes to 32 x 46 register files with an 8-row flop tail (23.9 kbit), and the
       copies and the min-sum view are counted, which brought the estimate to 759.4 kbit.
       The count as built is in *Dungun-LDPC microarchitecture*, section *Storage budget*.
     - Storage count of ``make synth``
   * - 22
     - An enable over unwritten columns read X in simulation and garbage or an old matrix
       in silicon, and could pass
     - Serious
     - A written bit per column and slot, reset to 0. Enable fails with ERR 5 unless every
       column was written since reset.
     - test_ct_ram (one column left out, enable after a warm reset), regs_ct
   * - 23
     - A window write during the longer enable walk changed a column the walk had already
       counted
     - Minor
     - None needed. A checking slot refuses window writes with PSLVERR.
     - test_ct_ram (write to a column the walk has passed), regs_ct, test_spec
   * - 24
     - With one flipping-core copy per job, job n+1 waited for a refill after job n failed,
       and the min-sum view build could delay the fast path
     - Serious
     - A copy per channel plane filled by the loader's own reads, and a fixed read port
       priority: loader and encoder, min-sum view, enable walk, window
     - test_ct_ram (a failing sector, then back-to-back sectors on another slot with and
       without min-sum port reads), regs_ct, test_throughput
   * - 25
     - The release bound left out the time to build the min-sum view
     - Serious
     - The view is built during the input pass of the first image, and the bound counts the
       part that the pass does not hide
     - dv/unit/ms_decoder at caps 3 and 20 (``make test-ms_decoder`` and
       ``make test-ms_decoder_cap20``), with the cycles from the last image beat to the
       response at every rate against the bound plus the view build that is not hidden
   * - 26
     - A window read while sectors stream in at full rate and a min-sum view builds never
       found a free port cycle, so PREADY stayed low for hundreds of cycles with no bound,
       and a window access behind an enable walk waited for the whole walk
     - Serious
     - The walk and the window take turns, and after 16 cycles in which either waits
       without a grant they take the next port cycle ahead of the data path, which loses
       at most one port cycle in 17. A window access has at most 37 wait states.
     - top_ct_window_wait, regs_ct (window reads and queued walks beside a data path that
       asks for the port every cycle), WindowWaitBound_A, WalkWaitBound_A and
       ForcedGrantSpaced_A in ``dgn_code_table``, ApbWaitBound_A in ``dgn_regs``, and
       ``make formal-code_table`` (response_f, walk_f, force_f)
   * - 27
     - An enable walk waited behind a streaming data path until the wait count reached 16,
       and a write of 0 to ``SLOT_CTRL.EN`` cancelled it in that cycle. With the count
       cleared only by a grant, the data path was held in every later cycle with no side to
       grant, and a cancel at a count of 10 made a later window access go first after 6
       cycles
     - Serious
     - The text of *Dungun-LDPC microarchitecture*, section *Registers and code table*, was
       corrected. The count clears in every cycle in which neither side waits and
       at every grant. The RTL already cleared it when neither side waits and forces a cycle
       only while a side waits.
     - regs_ct (test_walk_cancel, a walk under load cancelled at each of the 17 phases of
       the count), ForcedGrantTaken_A and LoaderHeldOnlyByForce_A in ``dgn_code_table``
   * - 28
     - The forced cycle went to whichever of the walk and the window had the turn, and the
       turn passed at every grant, so a lone walk or a lone window could be held forever
       while the forced cycle went to the side that was absent
     - Serious
     - The text of *Dungun-LDPC microarchitecture*, section *Registers and code table*, was
       corrected. The forced cycle goes to the side that waits, the turn decides
       only when both wait, and the count and the turn reset to 0. The RTL already granted
       the forced cycle to the waiting side.
     - regs_ct (test_walk_cancel, with a lone walk and lone window reads under load),
       ForcedGrantTaken_A and LoaderHeldOnlyByForce_A in ``dgn_code_table``
   * - 29
     - A sweep of five reads at -2 to +2 steps with levels at plus and minus 1 and sigma
       0.3. The read at -2 is nearly all zeros, which is a codeword, and weighs about 30,
       while the best read weighs about 64, so the least weight picked the worst read
     - Serious
     - The loader counts the ones of every image, and only an image with 3/8 to 5/8 of its
       stored bits set and a weight under 7/16 of the checks takes part. FEW is set when
       fewer than three take part.
     - top_est_past_level (sweeps past either level, the near all-zero read lighter than
       LEAST in the model and kept out), model self-test (``make test-model``)
   * - 30
     - Clean reads with weights 0, 0, 0, 0, 0 reported image 0 and the end flag, and
       weights 9, 3, 0, 0, 0 reported image 2 with a refinement of +4/8
     - Minor
     - The record gives the first and last image of the run of least weights, an edge flag
       for each end, and no refinement for a run longer than one image.
     - top_est_clean, estimator unit test, model self-test
   * - 31
     - An estimate with weights 140, 90, 120 completed as ``OK`` with 90 in SYNDROME, which
       broke the rule that ``OK`` means a zero syndrome and a matching CRC
     - Serious
     - Estimates complete as ``ESTIMATED`` (status 8), and the corrected-only-when-clean
       rule and its proof cover decodes.
     - ``make formal-job_engine`` and ``make formal-result_writer`` (an estimate never
       answers or completes ``OK``, and only an estimate ``ESTIMATED``), EstimateNeverOk_A,
       top_est_mix
   * - 32
     - A registered output of a layout unit with a small clock tree into a flop of a unit
       with a large one passed both unit runs and failed hold once assembled, because the
       skew between the units' clock ports was in neither sum
     - Serious
     - Every crossing has a minimum-delay budget. The driver holds its outputs 25 ps after
       the clock edge at its reference register, under the fastest clock-to-output at BC,
       and the receiver takes its inputs at 25 ps less the 50 ps skew allowance after its
       own reference and pads them against the hold time and clock arrival of each register
       behind them. The assembly brings the clock to the reference registers of all units
       within 50 ps (row 42).
     - The sums in ``syn/pnr/unit.sdc`` and the README's *Port budget*, ``make pnr-budget``
       (the hold shares of every crossing add up), and the hold criterion at both corners
       of every routed unit in ``make pnr``. Hold across assembled units is checked by no
       run (README, *Port budget*).
   * - 33
     - A register stage added at layout on the flips into the syndrome sets lengthened the
       flipping loop, so heavy shortening padded one more cycle and decisions no longer
       matched the model
     - Serious
     - No stage was added. The syndrome sets moved into the flipping core's layout unit,
       so both loops of the core lie inside one unit and the cycle behaviour is unchanged.
     - bf_decoder unit test (iterations, syndrome weight, decoded bytes and corrected
       count bit for bit with the C model at maximum shortening), test_geometry and
       test_decode (every completion against the model). The logs before and after the
       move were compared once, outside any make target.
   * - 34
     - An abort of an estimate whose image commands were still queued, or that arrived in
       the cycle of its last image report, or after only some images were handed over,
       could leave the estimate to complete normally or leave an image report unanswered
     - Serious
     - The engine's abort rule decides: a tag aborted before the engine accepts its answer
       completes as ``ABORTED``. Once the list passes its checks, every image is handed to
       the fast path, which answers once, on the last image.
     - top_est_errors (aborts while images load and right after the list read), job engine
       unit test (aborts at each step of an estimate)
   * - 35
     - A bad list entry, a list read error or an abort during the list read left the slot
       use count taken at fetch
     - Serious
     - The use count is returned with every completion of the tag.
     - Every top-level test ends by reading USE of every slot, top_est_errors, job engine
       unit test
   * - 36
     - An abort followed by a bad list entry, or an abort after the record's B response,
       could be reported by either outcome
     - Minor
     - The specification states that the abort rule decides over the order of outcomes.
     - top_est_errors, job engine unit test (an abort swept across the commit of a failed
       list read, both outcomes seen and each matched with the abort status). The cover
       point EstDoneWithAbort_C only shows that the case is reached (``make coverage``).
   * - 37
     - The list is read through the ring client, and an error on a ring access halted the
       engine, so one bad list would stall every tag
     - Serious
     - A read error on an estimate's list fails only that estimate as ``READ_ERROR``. Only
       submission fetches and completion writes halt the engine.
     - top_est_errors (read error on the list), top_est_err_after_halt (a list read error
       while the engine is halted on a completion write), job engine unit test. The cover
       point EstListReadError_C only shows that the case is reached (``make coverage``).
   * - 38
     - With NIMG = 4 and a bad address in the fourth list entry, one reading checked the
       entry and the other ignored it
     - Minor
     - List entry j holds image j + 1, and entries at or past NIMG - 1 are ignored.
     - top_est_one and top_est_errors (entries past NIMG). In top_est_errors an estimate
       of NIMG = 4 whose fourth entry lies over the record, is unaligned, has bit 40 set or
       names a failing read completes as ESTIMATED with the model's record, image 4 empty
       and four images loaded
   * - 39
     - At 512 B with 256 punctured bits each image takes 35 beats and the core 32 cycles,
       so a single ones counter was cleared by the next load before the previous image was
       reported
     - Serious
     - The loader keeps the ones count of each plane and reports from that copy.
     - bf_decoder unit test (sequences of one to five images at maximum shortening),
       top_est_geometry
   * - 40
     - A record driven from the estimator's registers while its W beat waited could take
       the first image of the next estimate, and holding the output context until B would
       stall the next decode's write-out
     - Minor
     - The estimator takes no report while its record has not gone out, and the output
       context is busy only for the record's request and beat. The answer still follows B.
     - result writer unit test (estimates among decodes with write backpressure),
       top_est_mix
   * - 41
     - With every unit's clock port aligned, a receiving unit with a larger clock tree must
       pad every input bit of a crossing by about the difference of the two insertions
     - Minor
     - Accepted at first, because registered outputs need no padding. The layout runs then
       showed the cost (row 42), and the delays now count from each unit's reference
       register, so a receiver pads only against its registers' offset from that reference.
     - The hold criterion at both corners of every routed unit in ``make pnr``. The routed
       layout of ``bf_core`` is listed in the README's *Known issues*.
   * - 42
     - With delays counted from each unit's clock port, a unit whose clock tree reaches its
       registers 200 to 670 ps after the port lost that insertion from its output share
       and had to pad every input for hold by it. ``ms_datapath`` missed its 650 ps memory
       word output by 434 ps after the clock tree, and its hold repair stopped at the buffer
       cap after 62,469 buffers
     - Serious
     - Port delays count from the clock's arrival at one reference register of the unit,
       the register clock pin of median arrival at WC, chosen after the unit's clock tree
       (``syn/pnr/clock_reference.tcl``). Before the tree and in synthesis the clock is
       ideal with no latency, which is the same reference. The assembly balances the
       references of the units, and each unit reports its reference's arrival at WC and BC.
     - ``make pnr`` (setup and hold at both corners, reference arrivals in the table). The
       routed layout of ``bf_core`` is listed in the README's *Known issues*.
   * - 43
     - A child unit's clock, taken from its parent's clock tree, would reach the child's
       reference register up to the child's own insertion after the parent's, 400 ps at WC
       for ``ms_cnu`` under ``ms_datapath``
     - Not a fault
     - Every unit of the layout is a leaf of the hierarchy, and the parents only wire their
       children, so no parent has a clock tree and no child sits in one. All thirteen units
       are clocked at their own ports by the block's tree, and the assembly rule covers each
       of them.
     - ``make pnr-wiring``, which fails when a parent's netlist, synthesized with its
       children as black boxes, holds any cell but the children and tie cells.
   * - 44
     - A special budget lost or renamed at one end of a crossing fell back to the default.
       The flip plane's read words, valid by 1,300 ps, would meet a receiver that takes
       them at 1,000 ps and uses 1,500 ps after that, and miss by 550 ps, while both units
       pass
     - Serious
     - ``make pnr-budget`` evaluates ``unit.sdc`` for every unit on the ports of its
       synthesized netlist, follows every crossing through the wiring netlists of the
       parents (``make pnr-wiring``), and fails
       on a crossing whose setup or hold shares do not add up and on a port bit without a
       single driver. Unit outputs that no unit reads are listed but not judged.
       It checks itself on a copy of the constraints with one entry removed.
     - ``make pnr-budget``
   * - 45
     - The block's own ports counted from a point inside the block. With the references
       balanced at 670 ps after the block's clock pin, an AXI output valid 750 ps after its
       reference comes 1,420 ps after that pin, and an input that changes 25 ps after the
       pin edge comes 345 ps before the unit's reference
     - Serious
     - The block's port times count from the edge at the units' reference registers. The
       system around the block delivers its clock pin the insertion that the block's tree
       gives the references, at each corner, as for a macro's clock pin. The README's
       *Port budget* states this rule.
     - The assembly rules in the README (not checked by a layout)
   * - 46
     - References 450 ps apart at WC become 295 ps apart at BC, while a chain of clock
       buffers that offsets 450 ps at WC gives 248 ps at BC, so the 50 ps held at WC broke
       at BC by 47 ps
     - Serious
     - The rule holds at WC and at BC separately, and each unit reports its reference's
       arrival at both corners for the assembly to balance. No layout of the whole block
       checks it, which the README says.
     - The reference columns of the ``make pnr`` table, the README's assembly rules
   * - 47
     - Keeping only the internal set register could still let synthesis move the port onto
       the kept copy and its fan-out tree
     - Minor
     - The synthesized ``bf_core`` keeps both registers. ``set_q`` drives the port through
       one inverter and one other cell, and ``syn_set_q`` drives the select of the sets.
       The two are asserted equal (SetCopy_A).
     - The ``make pnr-syn-bf_core`` netlist, inspected by hand (no script checks its
       structure), and SetCopy_A in ``dgn_bf_core``. The routed layout of ``bf_core`` is
       listed in the README's *Known issues*.
   * - 48
     - The median over all register clock pins can lie far from the registers at the
       ports. With interior flops at 200 to 300 ps and memory macros at 620 to 670 ps, a
       macro read port valid by 650 ps would launch 380 ps late
     - Minor
     - Accepted. The unit's own timing covers it, because every port path is timed from
       its real register clock against the reference, and a miss shows as negative slack.
       The table gives each unit's clock range beside its reference.
     - The setup and hold criteria of ``make pnr``
   * - 49
     - A clock gate near the root of a tree would check a port-driven enable against an
       early clock and leave the input far less than its 1,500 ps
     - Not a fault
     - Synthesis uses no clock-gate cells, so every enable is a data input of a flop.
     - ``tools/synth.tcl`` (clock-gate cells not used), the synthesized unit netlists
   * - 50
     - Setup was checked at WC only and hold at BC only, while a release needs both at both
       corners
     - Serious
     - The unit report and the table check setup and hold at WC and at BC.
     - ``make pnr`` (``scripts/pnr_table.py``)
   * - 51
     - A hold repair after the last legalization could leave overlaps, and reference
       arrivals taken at the clock tree step shift after routing
     - Minor
     - The hook legalizes and checks placement after each repair, and the table takes the
       reference arrivals from the timing of the routed unit.
     - ``syn/pnr/clock_reference.tcl``, ``syn/pnr/unit_report.tcl``
   * - 52
     - A 64-source 4 KiB XOR (8,320 read beats) beside back-to-back 4 KiB sectors at
       80-cycle latency. With long min-sum bursts every sector load queues behind up to 256
       min-sum beats on R, about 884 cycles a sector (1.85 GB/s) against the 546-cycle
       budget. A cap in bursts is no cap in beats
     - Serious
     - The min-sum reader keeps at most two bursts of at most 16 beats in flight (32 beats),
       as its reads already were, and the fast-path throughput is measured with an XOR job
       in flight.
     - ``make test-top_throughput``, which runs a 64-source 4 KiB + 64 B XOR job beside the
       sectors
   * - 53
     - Min-sum reads on several IDs return out of order or interleaved and corrupt the
       in-place accumulator. Source 0 at S = 512 crosses a 4 KiB page and splits into bursts
       A and B, source 1's burst C returns before B, and B's plain first write erases
       source 1's share. Image 0 of a soft decode at small sizes is hit the same way
     - Serious
     - Every min-sum read uses one read ID, so the memory returns its bursts in order and
       never interleaves them, and an assertion checks that its beats arrive in issue order.
     - test_xor_reorder (a memory that reorders and interleaves across IDs, with that XOR
       job and a soft decode whose image 0 crosses 4 KiB), the beat-order assertion of the
       min-sum reader
   * - 54
     - An 8-source XOR at S = 512 is aborted after source 3 with source 4's burst in flight,
       and a soft decode is next in the queue. Its first beats are source 4's
     - Serious
     - An abort stops new requests at once, late beats are dropped, and the engine takes a
       job only with no read in flight.
     - test_xor_abort (an abort with reads in flight followed by a queued soft decode and a
       queued XOR job), the min-sum unit test, and the start assertion of the min-sum engine
   * - 55
     - An XOR of three sources without check whose list entry 2 lies 16 bytes off alignment
       builds a wrong parity sector and completes ``OK``, because list entries read during
       the job were never checked
     - Serious
     - Each list entry is checked as its beat arrives (alignment, bits 63:40, the buffer
       ending at or below 2^40). A bad entry ends the job as ``BAD_DESC`` once its reads
       drain, with nothing written.
     - test_xor_bad (each kind of bad entry, in the first and a later list beat, each with
       one ``BAD_DESC`` completion and an untouched destination), the min-sum unit test
   * - 56
     - An erase pass that rotates the data through the shifter leaves it rotated. A listed
       check at row 5 bit 10, column 40 on row 5 (shift 17) and row 0 (shift 200): clearing
       lane 10 in row 5's order writes the column back 17 lanes over, so the re-decode's
       row 0 puts every bit of the column on the wrong check. At S = 512 and M = 8 a listed
       check through column 16 also reaches 192 shortened lanes, whose known zeros would
       become erasures
     - Serious
     - The erase works like an input pass, with the data at rotation 0 and no last writer
       set. The row's check mask is turned into the column's order by the edge's shift and
       cleared on the shortened lanes of the partial column, and it changes only between
       rows.
     - test_pp_limits (a column on two listed rows, and the S = 512, M = 8 frame with a
       listed check through the partial column), the min-sum unit test
   * - 57
     - Capturing the post-processor's limits with each of 64 tags costs 704 bits, and with
       the list, mask and counters the post-processor took about 1,330 of the 1,545 bits
       left under the storage limit
     - Serious
     - Only the PP flag is held per tag. ``PP_CTRL`` is written only while the engine is
       disabled and idle, the stage's iteration counter is reused, and the list is about
       220 bits.
     - ``make synth`` (storage count with the new rows in the storage table of the
       architecture), test_pp_errors (a ``PP_CTRL`` write while a job is in flight fails
       with PSLVERR and changes nothing)
   * - 58
     - Fresh marks set only at job start would let an escalated soft stage subtract the
       hard stage's messages, which it never added
     - Not a fault
     - The sequencer already sets every fresh mark at the start of every stage, and it does
       so again at the start of the re-decode.
     - test_pp_escalate (an escalated soft stage gives the decisions and iterations of a
       soft-first job on the same images)
   * - 59
     - At rate 0.867 with ``PP_CTRL.CAP`` = 63 the re-decode adds about 70,700 cycles, so a
       release bound that allowed one more stage was low
     - Serious
     - The bound counts the list pass, the erase pass and ``PP_CTRL.CAP`` iterations with
       their check passes, and a job's iterations never exceed its cap plus
       ``PP_CTRL.CAP``.
     - test_pp_bound (``PP_CTRL.CAP`` = 63 on the rate-0.867 code), the release-bound
       assertion of the min-sum engine
   * - 60
     - The list's overflow flag had no defined effect, and ``PP_CTRL.WMAX`` above the list
       size would start runs with an incomplete list
     - Minor
     - The list holds 16 entries, a weight above 16 never starts the post-processor, and a
       WMAX above 16 fails with PSLVERR.
     - test_pp_limits (w = 16 runs, w = 17 does not), test_pp_errors (the PSLVERR write)
   * - 61
     - The 16-bit parity chain, one unsatisfied check on clean hard input, turns into
       hundreds of unsatisfied checks with nearly every information bit wrong after four
       iterations. The posterior clipped at +-63 on most edges, and each clip dropped part
       of a message that the next pass still subtracted, until error-free bits turned sign
       on messages of their own sign alone
     - Serious
     - The minima's values are limited to 15 (``MS_MSG_LIMIT``), so a clipped posterior
       keeps at least 63 - 4 x (15 - ``MS_OFFSET``) for the channel value, and a weight-4
       column with the working channel values never clips. The chain now stays at its one
       check, as floating-point BP does.
     - test_ms_chain (the chain at caps 30 and 5, and after a bit-flipping stage,
       bit-exact), the min-sum unit test's case chain, the cover point
       MsLimitKeptPosterior_C, the assertions WriterMessageLimited_A and
       OldMessageLimited_A in ``dgn_ms_pass``, ``make ms-trace``
   * - 62
     - A shortened bit of the partial column starts at +63 and still clips once its rows
       send +13 each, which leaves 11 for its known value. Four later messages of -13
       would then decide it as 1
     - Minor
     - Not fixed. The syndrome and CRC rules keep such a decision from completing as
       ``OK``, and it needs every row of the bit to turn against it. Pinning shortened
       lanes at +63 in the write-back is listed in the README's known issues.
     - None (README, *Known issues*)
   * - 63
     - The rule was stated as "channel values up to 11 at offset 2 never clip", which a
       table whose hard entries follow the soft-bit bins (an LLR of 6.9 at code 7, 27)
       breaks, and which says nothing at offsets 0 and 1
     - Minor
     - The specification states the invariant that holds at every offset and channel
       value: a clipped posterior keeps at least 63 - 4 x (15 - ``MS_OFFSET``) for the
       channel value, so a bit turns only through a message of the other sign.
     - *Dungun-LDPC interface specification*, section *Min-sum path*; test_ms_chain and
       the min-sum unit test, bit-exact with the model that follows it
   * - 64
     - At ``MS_OFFSET`` 13 to 15 every message is at most 2, 1 or 0, where the old table
       still gave up to 20, so a job with errors runs to its cap
     - Minor
     - Not changed. The working offset is 2, offset 3 already misses the soft-path target
       at gain 1, and the specification states what offsets 13 to 15 do.
     - The min-sum unit test's stage at offset 15 and test_pp_bound, which relies on
       offset 15 giving message 0, both bit-exact
   * - 65
     - The post-processor's re-decode would start from stored posteriors above the bound
       and from last writers of rows that are fresh again
     - Not a fault
     - The re-decode reads every image of the stage again and runs the input passes, which
       write the channel values and leave no column with a last writer, before the erase
       pass.
     - test_pp_rescue, test_pp_fail and the post-processor cases of the min-sum unit
       test, bit-exact
   * - 66
     - The rejected wider posterior was described as clipping only the stored Q, but at
       +-127 it also clips past 8 + 4 x 31 = 132
     - Minor
     - The README's *Min-sum saturation* says so. The choice stands.
     - ``make ms-trace`` (the wider posterior still diverges on the chain)
   * - 67
     - An encode at MB = 20 with S + M = 4,104 B and its destination at 224 mod 256 leaves
       7 data and 21 parity beats for W after the last source beat. A fast-path result
       burst of 16 beats that becomes whole in that cycle is granted first, so the last
       parity beat leaves at cycle 44 or later, and more fast-path or completion bursts
       push it further
     - Major
     - Fixed by the encoder's tail (rows 71 to 80), which grants only encoder bursts from
       three source beats before the end until the encoder's last burst and lets the
       third-last beat in only once W holds no other client's burst.
     - test_enc_contend (encodes beside fast-path decodes) and test_enc_latency
   * - 68
     - The three buffered beats cover the encoder's three gaps only because a granted burst
       reaches the W register a cycle after its grant, through the W order queue. A W
       register that loaded at the grant edge would leave WVALID low inside the burst
     - Minor
     - The architecture states the one-cycle latency that the threshold relies on.
     - axi_mgr unit test, phase enc-stream (no W wait on a streaming encoder)
   * - 69
     - With WREADY held low, the encoder's buffer fills and the encoder stops offering
       beats while its stream flag is high, which the rule "one beat a cycle" did not allow
     - Minor
     - The encoder keeps its beat valid while the buffer is full, so the gap count of
       ``StreamGaps_A`` counts only cycles without a beat offered. The specification now
       says the encoder offers its beats at that rate.
     - top-level tests with random W backpressure and encode jobs, with assertions on
   * - 70
     - An abort or a write error on an earlier burst of the job after an encoder burst has
       been issued early would leave that burst short of WLAST if the encoder stopped,
       and W would block every client
     - Not a fault
     - The encoder has no abort input and completes every transfer it has begun. After a
       read error it sends the rest with no byte enabled. The specification now says so.
     - test_abort and test_axi_err (encode jobs under abort and error responses)
   * - 71
     - The tail flag drops when the encoder's last beat is buffered. A last burst of one to
       three beats becomes ready only then, so a fast-path burst granted in that cycle goes
       first: at MB = 16 with the destination 256-byte aligned the last burst has 2 beats
       and the parity ends 49 cycles after the last source beat
     - Critical
     - Fixed. The write side holds the lock in ``enc_lock_q`` until it grants the last
       burst of the encoder's transfer.
     - test_enc_contend; axi_mgr unit test, phase enc-tail, with a tail that drops before
       the last grant; the planted lock without its flop is caught there
   * - 72
     - Starting the tail only once every source burst was issued holds the third-last beat
       at the head of R while the last source burst waits for AR. With a memory that takes
       at most 8 open reads and loader bursts behind that beat, nothing on R completes and
       every read stops
     - Critical
     - Fixed. The tail starts at three source beats left, and the clear waits only on W, so
       the held beat never waits on R or AR. The lock may now also cover the wait for the
       last source burst, which the hold bound leaves out as a cycle in which the encoder
       waits for a source beat.
     - test_enc_contend, test_random and test_axi_err under random backpressure with the
       tail-hold check of every top-level test
   * - 73
     - The clear is registered from a count that leaves out a grant of the same cycle, and
       the count stops once a burst's first beat is in the W register, so a 16-beat burst
       can still be ahead of the parity
     - Major
     - Not a fault as built, and the plan now says so. The count takes the grant of the same
       cycle (``other_d``) and drops a burst when its last beat is loaded into the W
       register. The clear also requires the lock, so no other burst is granted in the
       cycle it is taken.
     - axi_mgr unit test, phase enc-tail (no other burst left on W when the clear is
       seen); the planted count of beats instead of bursts is caught there
   * - 74
     - A register between the R slice and the gate would let the last source beat reach the
       port before the clear
     - Major
     - Not a fault as built. The gate is on the encoder's ``rd_beat_ready_o``, ahead of the
       input rate matcher, and the plan now says where it sits.
     - encoder unit test (the third-last beat waits for the clear); test_enc_contend
   * - 75
     - ``WaitGrantAlone_A`` and ``WaitGrantNext_A`` fail during a lock. A memory that holds
       AWREADY at a tail's end lets back-to-back encodes lock the channel again before the
       waiting burst is granted. The completion writer's bound leaves out the tail
     - Major
     - Fixed. Both assertions take only the clients the lock allows, a lock does not start
       while a wait count is full, and the specification's wait bounds add
       ``ENC_TAIL_HOLD`` = 128 cycles. The count saturates at ``MS_WAIT`` and cannot wrap.
     - the tail-hold check of every top-level test; axi_mgr unit test, phase enc-tail;
       test_ms_wait
   * - 76
     - Gating the last two source beats as well adds cycles after the last source beat
     - Minor
     - Fixed. Only the third-last beat waits.
     - encoder unit test (the last two beats are never held); test_enc_latency
   * - 77
     - "About 125 cycles" leaves out the wait for the last source burst, which can be a
       whole read latency
     - Minor
     - The bound now leaves out the cycles in which the encoder waits for a source beat,
       and the testbench checks it in every top-level test.
     - the tail-hold check of every top-level test
   * - 78
     - The beat held at the head of R makes every client's reads wait for W to drain
     - Minor
     - Accepted and stated in the architecture. The wait is the drain of at most four
       granted bursts, and the fast-path target runs no encode.
     - test_enc_contend (fast-path completions printed); test_throughput
   * - 79
     - No rule covers abort or a read error during a tail
     - Not a fault
     - The encoder has no abort input and finishes every transfer it has begun, and a
       source beat with an error response is taken like any other, so every tail ends.
     - test_abort and test_axi_err with encode jobs, under the tail-hold check
   * - 80
     - The plan left "issued", "taken by the write side" and the W order queue depth open
     - Minor
     - The plan names the grant, the buffer and the four-entry W order queue. The
       condition on issued source bursts is gone (row 72).
     - none needed
   * - 81
     - With a limit of nine buffered beats, which is what a stream at one beat a cycle keeps,
       one beat of another client on W during the stream leaves the encoder's buffer at ten
       for the rest of the stream, and the third-last source beat waits about eight cycles.
       Back-to-back encodes bring such a beat, the completion of the encode before
     - Major
     - Fixed. The clear counts the beats of other clients' granted bursts not yet in the W
       register with the encoder's buffered beats, and allows ten (``ENC_TAIL_BEATS``).
     - test_enc_latency, back-to-back phase (the last six source beats of every encode one
       a cycle); axi_mgr unit test, phase enc-tail (the clear against its exact rule)
   * - 82
     - An encode alone reaches the gate with no cycle to spare, and the plan left open
       whether the tail flag, the lock and the buffer count are those of the register or of
       the same cycle. Each other choice costs one or eight cycles on every encode
     - Minor
     - The plan states the registers and the cycles as built.
     - test_enc_latency (every encode alone takes its source at one beat a cycle); encoder
       unit test, phase with the write side clear
   * - 83
     - The plan quoted 26, 30 and 34 cycles from before the change and gave no count. By
       count the worst case at MB = 20 is about 36 cycles with the new limit
     - Not a fault
     - The plan gives the count (36 cycles at MB = 20) and the measured figures.
     - test_enc_latency and test_enc_contend
   * - 84
     - The hold sum leaves out two cycles to the last source beat and two to buffer and grant
       the last burst (115, not 111), and it is 130 if the four entries of the W order queue
       do not include the burst being loaded
     - Minor
     - The plan states that the burst in the W register holds one of the four entries and
       gives the sum as 114 with the new limit, within ``ENC_TAIL_HOLD`` = 128.
     - the tail-hold check of every top-level test
   * - 85
     - The lock now waits on R for six source beats. A read client that holds its R beat
       until one of its writes is granted would deadlock against it
     - Major
     - Not a fault as built. The ring fetch and the loader reserve their room before AR,
       and the min-sum reader and the estimate's list read take their beats without a
       write dependency. The plan now says so.
     - test_random and test_ms_random (encodes beside min-sum jobs under random
       backpressure, with the tail-hold check)
   * - 86
     - The hold bound leaves out cycles in which the encoder waits for a source beat, also
       when the wait comes from inside the block, and the completion bound did not leave
       them out
     - Minor
     - The completion bound of the specification now leaves out the cycles that the tail's
       bound leaves out.
     - test_ms_wait
   * - 87
     - A clear left from the previous transfer's lock could open the gate of the next
       encode while that transfer's last burst waits for AW
     - Minor
     - Not a fault as built. The encoder takes the clear only under its own tail flag,
       which cannot rise before its own transfer is accepted, and that comes after the
       previous lock's last grant.
     - encoder unit test (no tail before the write request is accepted)
   * - 88
     - The specification gave the tail's rules without their cycles, so a checker written
       from it would flag legal behaviour, and it named two conditions for one thing
     - Minor
     - Fixed. The specification gives the cycle of the lock and of the clear's condition.
     - none needed
   * - 89
     - The 40-cycle promise allows late B responses, and with 16 write bursts outstanding
       the encoder's last bursts cannot be granted
     - Minor
     - Fixed. The promise requires fewer than 16 outstanding write bursts.
     - none needed
   * - 90
     - The clear does wait on AW and on free outstanding slots, through the encoder's own
       grants, so a memory that holds AW or B until its R beats are taken would deadlock
       against the held beat
     - Minor
     - Fixed. The plan says what the clear waits on, and the specification requires the
       memory to take AW and W and return B without waiting for RREADY.
     - none needed
   * - 91
     - The plan left open where shortened columns pass the encoder. After the last source
       beats they would break both bounds
     - Minor
     - Not a fault as built. Shortened columns are zeros that never pass the encoder, and
       the plan now says so.
     - test_enc_latency (512-byte sectors, 16 to 18 source beats)
   * - 92
     - The plan did not say whether the wait count saturates, and a wrapping count would
       lose its precedence
     - Minor
     - Not a fault as built. The count saturates at ``MS_WAIT``, as the plan now says.
     - test_ms_wait
