=============
Design review
=============

The architecture plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below is a concrete failing case, and the plan
was fixed before the RTL was written. Rows 1 to 15 come from the first round, which
looked at ordinary operation, limits, errors and mode changes, and the budgets. Rows 16
to 20 come from a second round on the fixed plan. Rows 21 to 25 come from a review of the
later change that moved the code table into a RAM without reset image. Row 26 comes from a
review of the table's read port. Rows 27 and 28 come from a review of the bounded read
port.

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
     - make synth (storage count)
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
     - dv/unit/ms_decoder (stages that fail at caps 3 and 20 at every rate, cycles
       against the bound) and ReleaseBound_A in ``dgn_layer_seq``
   * - 9
     - A register write during a job changed that job
     - Minor
     - Caps, offset and schedule captured per job at fetch
     - test_reg_midjob
   * - 10
     - An aborted job freed its tag while its reads were still in flight
     - Minor
     - Tag and use count held until all of the job's reads and writes have drained
     - test_abort (abort while loading at 80 cycles of read latency, with an assertion
       on tag reuse)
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
     - test_slot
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
     - test_bad_desc
   * - 20
     - A second abort replaced the first while the first job was still unfetched
     - Minor
     - ``ABORT_STATUS.PENDING``, and a second abort while pending fails with PSLVERR
     - test_abort
   * - 21
     - The table in 128 x 64 register files plus the flipping core's copies put the storage
       plan at 768.8 kbit, over the limit
     - Serious
     - The table goes to 32 x 46 register files with an 8-row flop tail (23.9 kbit), and the
       copies and the min-sum view are counted in the plan (759.4 kbit)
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
     - dv/unit/ms_decoder (cycles from the last image beat to the response at every
       rate, against the bound plus the view build that is not hidden)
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
     - Plan text corrected. The count clears in every cycle in which neither side waits and
       at every grant. The RTL already cleared it when neither side waits and forces a cycle
       only while a side waits.
     - regs_ct (test_walk_cancel, a walk under load cancelled at each of the 17 phases of
       the count), ForcedGrantTaken_A and LoaderHeldOnlyByForce_A in ``dgn_code_table``
   * - 28
     - The forced cycle went to whichever of the walk and the window had the turn, and the
       turn passed at every grant, so a lone walk or a lone window could be held forever
       while the forced cycle went to the side that was absent
     - Serious
     - Plan text corrected. The forced cycle goes to the side that waits, the turn decides
       only when both wait, and the count and the turn reset to 0. The RTL already granted
       the forced cycle to the waiting side.
     - regs_ct (test_walk_cancel, with a lone walk and lone window reads under load),
       ForcedGrantTaken_A and LoaderHeldOnlyByForce_A in ``dgn_code_table``
