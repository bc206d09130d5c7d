# Dungun-LDPC

Dungun-LDPC is a QC-LDPC codec for an enterprise NVMe SSD controller. It encodes and
decodes sectors of 512 B to 4 KiB with up to 64 B of metadata, using a proprietary code
family with 256-bit circulants, 130 information block columns and 12, 16 or 20 parity
block rows (rates 0.915, 0.890 and 0.867). Software submits jobs on a ring in memory and
gets completions back on another. A bit-flipping decoder serves clean reads, and a
layered offset min-sum decoder takes hard and soft input, by escalation or from the
start.

```
             APB4                                   AXI4 (256-bit, 40-bit address)
              |                                          |
        +-----+-----+      +------------+         +------+-----+
        | registers |<---->| job engine |<------->|    AXI     |
        |  and irq  |      |  64 tags   |  rings  |  manager   |
        +-----+-----+      +--+---+---+-+         +-+--+--+--+-+
              |               |   |   |             |  |  |  |
        +-----+------+        |   |   |  +--------+ |  |  |  |
        | code table |--------+---+---+->| encoder|<+  |  |  |
        |  RAM, one  |        |   |      +--------+    |  |  |
        | read port  |        v   |                    |  |  |
        +--+------+--+  +-----------+   columns        |  |  |
           |      +---->|bit-flipping|<----------------+  |  |
           |            |  decoder   |                   |  |
           |            +-----+------+                   |  |
           |                  |                          |  |
           |            +-----+--------+                 |  |
           |            | result writer|---------------->+  |
           |            +--------------+   escalation       |
           |            +----------------+ (job engine)     |
           +----------->|  min-sum engine|<---------------->+
                        | view, sequencer|  images, output
                        | APP memory, CNU|
                        +----------------+
```

## Features

- APB4 registers, one level interrupt, NVMe-style submission and completion rings
- 64 jobs in flight, completed out of order, with abort of queued, running and unfetched
  jobs
- Four code slots written at run time, checked on enable and protected while in use
- Shortening to 512 B sectors, metadata of 0 to 64 B, puncturing of up to 256 parity
  bits
- CRC-32 over data and metadata on every encode and decode
- Double-buffered fast path that builds the syndrome while the sector loads and flips
  eight block columns a cycle
- Encoder that accumulates parity one column a cycle, starts its parity write bursts
  before they are whole and keeps the other writers off the AXI write channel for its
  tail, so the parity leaves the AXI port within 40 cycles of the last input beat
- Layered offset min-sum decoder: 7-bit posteriors in register-file macros, stored minima
  in a 4-bit soft-bit code, one circulant a cycle with a scoreboard that reorders within
  a row, early termination with a check pass, a hard iteration cap
- Soft input from up to five reads at shifted thresholds, merged in place into regions
  and mapped through an 8-entry LLR table per job
- Escalation from bit flipping to hard and soft min-sum by the job's first and last stage,
  with statistics of every stage
- AXI4 manager with 16 read and 16 write bursts outstanding and error handling
- Read-threshold estimate job: the syndrome weight and ones count of up to five reads
  taken a threshold step apart, weighed on the fast path without decoding, with the run
  of least weights and a parabola-refined offset in a 32-byte record
- XOR job for parity recovery across dies: the byte-wise XOR of 1 to 64 buffers of user
  data, with an optional CRC check, on the min-sum engine, to build a stripe's parity
  sector or rebuild a lost member
- A wait bound for the min-sum engine and the completion writer on the AXI channels, so
  min-sum stages, XOR jobs and completions progress under a fast path that never leaves a gap
- Error-floor post-processor on a decode's last min-sum stage: when the stage fails with
  at most `PP_CTRL.WMAX` unsatisfied checks, the bits of those checks are weakened in the
  channel values and the stage decodes again for up to `PP_CTRL.CAP` iterations

The interface is specified in `doc/interface.rst`, the implementation is described in
`doc/architecture.rst`, and `doc/design_review.rst` lists the review findings, the fix of
each and the test, proof or check that covers it, where one does. Software uses
`sw/dgn_regs.h` and `sw/dgn_default_codes.h`.

## Release status

Release 1.3 adds to release 1.2 the error-floor post-processor and the completion writer's
wait bound, and `VERSION` reads `0x0001_0003`. Release 1.3 holds the APB registers and
interrupt, the code table with four protected slots, the job engine with 64 tags, abort
and escalation, the AXI4 manager, rate matching and CRC-32, the encoder, the soft
combiner, the bit-flipping decoder, the layered min-sum decoder with its check-node unit,
APP memory, circulant network and layer sequencer, the statistics of every stage, the
read-threshold estimate job, XOR parity recovery and the post-processor. No data
corruption is known. Two sectors interleaved in the min-sum pipeline and an 8 KiB
codeword are not built. Releases 1.1 and 1.2 read `0x0001_0000`, before `VERSION` named
the release.

Main has changed four things since release 1.3, and `VERSION` still reads `0x0001_0003`,
because no release has been made of them:

- The min-sum decoder's stored minima are limited to 15 APP units (*Min-sum saturation*).
  This changes the constant table `MS_DEQUANT` in `ms_cnu`, adds two assertions to
  `ms_pass` whose signals synthesis removes, and changes the decisions of the min-sum
  stage where a posterior used to clip, in the model and the RTL alike.
- The XOR output reader of the min-sum shell decides a cycle ahead whether a column is
  left to read (*Known issues*), with no cycle of behaviour changed.
- A min-sum result that ends as `READ_ERROR` or `WRITE_ERROR` after its post-processor
  started reports PP to the statistics, so `STAT_PP_RUNS` counts it. The completion still
  shows PP = 0 for these statuses.
- The encoder raises a stream flag once its last information column is out, and its write
  bursts then start before all their data is buffered. Its bursts are cut at 256-byte
  boundaries. From six source beats before its end until its last write burst, only the
  encoder's bursts are granted on the write channel, and its third-last source beat
  waits until W has at most ten beats to carry ahead of it, its own and those of bursts
  already granted. An encode alone takes its source at one beat a cycle, back-to-back
  encodes take their last six source beats one a cycle, and the last parity beat leaves
  the AXI port within 35 cycles of the last source beat, alone, back to back or beside
  fast-path decodes (*Measured results*). The wait bounds of the min-sum engine and the
  completion writer allow for one such tail (`ENC_TAIL_HOLD` = 128 cycles).

The figures below come from the RTL of commit 0e37551, which later commits leave
unchanged. Every unit and top-level test passed in the simulator on that RTL, and `make
lint` and `make elab` on the tree of commit 833a69b. The last whole `.ci/run` recorded
here is the one of *Running*, on the RTL before the encoder tail's lead. `make synth`,
`make gate-sim` and `make pnr-equiv` ran on the RTL of 0e37551. Eleven units were laid
out from commit 90bfcad, whose RTL of those units equals it, and `axi_mgr` and `encoder`
from 0e37551 (*Layout*, *Results*).

| Criterion | Status | Measured by |
|---|---|---|
| Self-checking unit and top-level tests, the model's checks | pass, with no test listed as a known issue | `make test` |
| Line and branch coverage of 90% and every cover point | pass on the RTL before the encoder tail's lead: 99.9% of lines and 99.7% of branches after the listed exclusions, 256 of 256 cover points. Not measured again on this RTL, which adds one cover point (`TailOtherAtLimit_C`), reached by a directed case of the AXI manager's unit test | `make coverage` |
| Formal proofs | pass | `make formal` |
| Mutants, every row killed or proved equivalent, at most two waived | pass on the RTL before the encoder tail's lead: 72 of 79 rows killed, M32, M41, M54 and M71 proved equivalent, M39 replaced by its proof, M30 and M33 waived. Not run again on this RTL; all 79 rows still apply (`scripts/mutants.py check --no-build`) | `make mutants` |
| Lint and elaboration | pass | `make lint`, `make elab` |
| Storage at most 768,000 bits, clock by the synthesis estimate | pass: 767,077 bits, clock met with 262 ps to spare | `make synth` |
| Every unit routed with every net, no DRC violation, setup and hold met at WC and at BC | pass: all thirteen units meet every criterion, the least setup slack +5.8 ps at WC in `code_table` and the least hold slack +8.7 ps at BC in `ms_shell` (*Layout*) | `make pnr` |
| Every routed unit equal to its RTL | pass: all thirteen routed units proved against the RTL of 0e37551, the planted change caught | `make pnr-equiv` |
| Both ends of every crossing between units use budgets that add up to one period | pass: 19,009 crossing bits between 54 pairs of units, no violation, both planted removals caught | `make pnr-budget` |
| The parents only wire their children | pass | `make pnr-wiring` |
| The synthesized netlist passes a top-level test and leaves reset from X with every control output known | pass: the job mix with its post-processed rescue on seeds 1 and 2, every control output known after reset | `make gate-sim` |

| Target of the requirements | Figure | Measured by |
|---|---|---|
| Fast path at least 3.0 GB/s per instance | 4.89 and 4.94 GB/s (seeds 1 and 2) with a 64-source 4 KiB + 64 B XOR job running beside the sectors | `make test-top_throughput` |
| Min-sum path adds no cycles to the fast path | no cycle lost beside eight soft jobs, beside a post-processing job or beside four 8-source XOR jobs, on either seed | `make test-top_throughput_soft` |
| Soft path within 0.25 dB of floating-point BP at FER 1e-2 | 0.149 dB on the bit-exact model with the minima limit | `make soft-target` |
| Storage at most 20 bits per bit of the rate-0.867 codeword | 767,077 bits, 19.98 per bit | `make synth` |
| Encoder input of 256 bits a cycle, parity within 40 cycles of the last beat | alone, every source taken at one beat a cycle (130 beats in 130 cycles), and back to back the last six source beats one a cycle; at most 35 cycles from the last source R beat to the last parity W beat at the AXI port, with the memory always ready, alone, back to back and beside one to four fast-path decodes | `make test-top_enc_latency`, `make test-top_enc_contend` |
| Hard decisions, iterations and corrected bits bit for bit with the model | every job of the unit and top-level tests | `make test` |
| Corrected only with a zero syndrome and a matching CRC | proved for both decoders, and for the min-sum response after the post-processor's re-decode, and checked in every test; an estimate never completes as `OK`; an XOR job with CHECK set completes as `OK` only on a matching CRC, proved in the min-sum response and in the job engine | `make formal`, `make test` |
| Exactly one completion a job, under abort | at most one completion queued for a job and none for a free tag, under abort, proved at 4 tags with the completion writer cut out; that every job gets its completion is checked at the end of every top-level test and not proved (`formal/README.rst`) | `make formal-job_engine`, `make test` |
| Release of a failing stage within its cap | within the bound in every stage of the min-sum unit test, and proved at a reduced size; with the post-processor at `PP_CTRL.CAP` 63 on the rate-0.867 code, 40,339 to 40,909 cycles in the unit test and 40,350 at the top level against a bound of 118,566 | `make test-ms_decoder`, `make test-top_pp_bound`, `make formal` |
| One clock near 400 MHz at ASAP7 | 2.5 ns met by the synthesis estimate of the layout with 262 ps to spare, and by all 13 laid-out units at WC and at BC (*Layout*) | `make synth`, `make pnr` |

## Running

```
make ci
```

`make ci` runs `make coverage formal elab lint test` side by side on every core, and then
`make mutants`. Each target also runs alone. `make test` runs every test in the simulator,
and `make coverage` runs the same tests and seeds in Verilator, which measures line and
branch coverage of the RTL and its cover points.

CI runs `.ci/run`. On a clean clone of commit d4b7489 with an empty home folder it took
71 min (4,279 s) from start to end on an 8-core machine, `make mutants` included. Most of
that goes to the Verilator runs of the top-level tests, and the longest of them are the two
seeds of `test_enc_contend`, about 13 min each in Verilator. Each mutant row of the
min-sum engine runs the cases of the unit test named in its `args` column, not the whole
test (`dv/mutants/README.rst`), and each seed of a simulator test is a target of its own,
so the two seeds of the min-sum unit test run side by side. The tools behind each step,
with their versions, are listed in `tools/README.rst`. `scripts/check_reg_header.py` checks that the register header
agrees with the RTL package.

## Measured results

Each figure names the make target that measured it. Synthesis figures are before placement.

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Fast-path throughput, back-to-back 4 KiB + 64 B sectors at rate 0.890, raw BER 1e-3, 80-cycle read latency, random backpressure, with a 64-source 4 KiB + 64 B XOR job reading beside them, counted as 4,096 user bytes a sector over the cycles from the doorbell to the last sector's completion | at least 3.0 GB/s at 400 MHz | 4.89 GB/s (seed 1, simulator), 4.94 GB/s (seed 2); no grant forced by the wait bound | `make test-top_throughput` |
| The same with soft min-sum jobs beside the fast path | at least 3.0 GB/s, and the same cycles as without them | 5.01 and 4.99 GB/s against 5.39 and 5.38 GB/s alone (128 sectors, random backpressure, seeds 1 and 2); 56 sectors beside 8 soft jobs took 14,114 and 13,683 cycles from the first load to the last result write, as many as alone (in-order memory at a fixed 80-cycle latency, seeds 1 and 2, simulator) | `make test-top_throughput_soft` |
| The same 56 sectors beside four XOR jobs of eight 4 KiB + 64 B sources, and beside a post-processing soft job with seven soft jobs | | 14,114 and 13,683 cycles, as many as alone, in both cases; three of the four XOR jobs still ran when the last sector ended | `make test-top_throughput_soft` |
| Code-table window wait while sectors stream at full rate and min-sum views build | at most 37 wait states, 4 on an idle port | at most 20 wait states, 4 on the idle block; fast path 5.11 and 5.16 GB/s in the same runs (seeds 1 and 2, simulator) | `make test-top_ct_window_wait` |
| Encoder source rate and parity after the last input beat, one encode at a time on an idle block, with the memory always ready (R 20 cycles after AR, B 4 cycles after the last W beat): the source R beats from first to last, and the last source R beat to the last parity W beat at the AXI port | one beat a cycle; parity within 40 cycles | every source in as many cycles as beats (130 in 130, 33 in 33, 16 to 18 in as many); parity at most 26, 30 and 34 cycles at MB 12, 16 and 20, over 45 jobs a code (4 KiB + 64 B, 1,048 B and 512 B sectors, P of 0, 256 and between, the destination placed so that a 512-byte boundary falls on each part of the parity), seeds 1 and 2, simulator | `make test-top_enc_latency` |
| The same for encodes back to back on one doorbell, in which the completion of the encode before writes during an encode's source: 100 encodes a code in groups (eight of 512 B, six of 1,048 B, four of 4 KiB + 64 B and mixed groups, the destination stepped through a 256-byte window) | the last six source beats of every encode one a cycle; parity within 40 cycles | last six source beats in six cycles for every encode, 71 to 79 encodes a code with a completion write during their source; parity at most 26, 31 and 35 cycles at MB 12, 16 and 20 (seeds 1 and 2, simulator) | `make test-top_enc_latency` |
| The same beside fast-path decodes: one 4 KiB + 64 B encode at a time, with one to four 4 KiB + 64 B sectors at rate 0.890 and raw BER 1e-3 submitted together every 5 cycles from 500 before the encode to 50 after it, and 100 random placements of one to four sectors within 500 cycles either side | within 40 cycles | at most 28, 31 and 35 cycles at MB 12, 16 and 20 (27 at MB 12 on seed 2), over 544 encodes a code, with at most one fast-path W beat between the last source beat and the last parity beat (seeds 1 and 2, simulator) | `make test-top_enc_contend` |
| Write channel held by an encoder tail, not counting cycles held by the memory or spent waiting for a source beat | at most `ENC_TAIL_HOLD` = 128 cycles | at most 57 cycles over 1,638 and 1,647 tails beside the fast path (seeds 1 and 2), 32 over 435 alone and back to back; checked in every top-level test | `make test-top_enc_contend`, `make test` |
| Encoder hand-over of the last parity beat to the AXI manager | | at most 27 cycles after the last input beat (seeds 1 and 2) | `make test-encoder` |
| Encoder, back-to-back 4 KiB + 64 B jobs at 80-cycle read latency | | 215.0 and 213.8 cycles a job for 130 input beats with the write side always ready and clear, 274.4 and 276.5 with its request ready and clear drawn at random (seeds 1 and 2, simulator) | `make test-encoder` |
| Min-sum stage against the bit-exact model | bit for bit | every stage of the engine's and the top-level tests: status, iterations, corrected bits, syndrome weight, CRC and every written byte | `make test` |
| Min-sum cycles per iteration, full size (E = 545, 553, 561) | one circulant a cycle | 559, 563 and 574 cycles (10 to 14 stall cycles) | `make test-ms_decoder` (cycle report, `+report`) |
| Min-sum cycles per iteration, 512 B with 256 punctured bits (E = 89, 97, 105) | | 101, 107 and 117 cycles | `make test-ms_decoder` |
| Release of a stage that fails at the cap | within cap x 2 x (E + 16 MB) + 256 cycles | at cap 20, 11,883 to 12,207 cycles at full size against 29,736 to 35,496, and 2,154 to 2,498 at 512 B against 11,496 to 17,256 | `make test-ms_decoder_cap20` |
| Soft path against floating-point BP at FER 1e-2, rate 0.890, five reads, at most 30 iterations | within 0.25 dB | 0.149 dB (min-sum 3.948 dB, BP 3.799 dB, 3,000 frames a point, bit-exact model with the minima limit) | `make soft-target` |
| Parity chain on clean hard input (one unsatisfied check), rate 0.890, 4 KiB + 64 B | the model's outcome, bit for bit | the stage holds the one check at caps 5 and 30, alone and after a bit-flipping stage, as the model and floating-point BP do; seeds 1 and 2 | `make test-top_ms_chain` |
| The same chain with the minima of release 1.3 | | 361 unsatisfied checks at cap 30, 33,260 of 33,280 information bits wrong | `make ms-trace MS_RULE=clip` |
| Precision sweep (APP 5 to 8 bits, stored minima linear against soft-bit code), minima without the limit | | 7-bit APP with soft-bit minima kept: 0.18 dB from BP at 200 frames a point, 8 bits identical, 6 and 5 bits fail, linear minima 0.17 dB worse | `make ms-sweep` |
| Clock at the ASAP7 slow corner, 2.5 ns, by the synthesis estimate of the layout | met with a tenth of the period to spare | met with 262 ps to spare; synthesis aims at nine tenths of the period | `make synth` |
| Worst setup slack at the ASAP7 slow corner before placement, 2.5 ns | 0 or more | met: +5.5 ps, from the APB address input (500 ps input delay) to the read data register of `dgn_regs` (`prdata_q`) | `make synth` |
| Storage, flop bits plus macro capacity | at most 768,000 bits (20 per bit of the 38,400-bit rate-0.867 codeword) | 767,077 bits (236,581 flops, 52 macros of 128 x 64, 71 of 32 x 46), 19.98 bits per codeword bit | `make synth` |
| Cell area of dgn_top | least | 211,970 um2, macros included (per unit in `doc/architecture.rst`) | `make synth` |
| Post-processor against 30 further plain iterations, rate 0.890, stage cap 10 | | hard stage at raw BER 0.0035: 107 of 107 small-weight failures rescued, as by the control; soft stage at sigma 0.48: 123 of 123, as by the control (*Post-processor*) | `make pp-track` |
| Post-processed stages against the bit-exact model | bit for bit | every post-processed stage of the min-sum unit test and the top-level tests: status, PP, PP_WEIGHT, iterations, corrected bits, syndrome weight and every written byte | `make test` |
| Layout of every unit at 2.5 ns (ASAP7, setup and hold at WC and at BC) | every net routed, no router DRC violation, no negative setup or hold slack | as in *Release status* (table in *Layout*, *Results*) | `make pnr` |
| Equivalence of every routed unit to its RTL | every unit proved | as in *Release status* (table in *Gate-level runs and equivalence*) | `make pnr-equiv` |
| Synthesized `dgn_top` in the simulator: job mix, and reset from X | passes, every control output known after reset | passes on seeds 1 and 2 (9 jobs with a checked XOR job, an estimate and a post-processed rescue, 15,109 cycles on seed 1); all 8 control outputs known from reset on | `make gate-sim` |
| Read-threshold estimate on a drifted channel: five reads a step apart (step 0.1 of the level distance 2, sigma 0.35), six drift points at each rate, against the threshold of least raw BER from the Gaussian model | mean error under half a step and worst under one step at every point | mean 0.072 to 0.304 steps a point, worst 0.500 (1,000 frames a point, 0.124 steps over all 18,000); the points whose best threshold lies half a step inside the last read have the largest mean, because the edge flag stops the refinement there | `make est-track-full` (`make est-track` checks the same bounds at 20 frames a point) |
| Fast path with estimates among the sectors: 64 sectors of 4 KiB + 64 B and eight five-read estimates | within five sector times and the list read latency for each estimate | 25,300 cycles against a bound of 27,182 (16,176 alone); the loads at 6.73 GB/s (seed 1, simulator) | `make test-top_est_throughput` |
| XOR engine time, from acceptance to response, at a fixed read latency and no other client | within the bound of the interface specification, *Engine time* | 64 sources of 4 KiB + 64 B: 11,242 cycles at a 21-cycle latency (bound 27,144) and 29,015 at 81 (bound 62,904); 1 source of 512 B: 90 and 150 cycles (bounds 276 and 516) (seed 1) | `make test-ms_decoder` |
| XOR destination bytes and completions against the model | byte for byte | every XOR job of the unit and top-level tests, and the rebuilt sector of `test_xor_stripe` equal to the lost member's user data at 4 KiB + 64 B, 2 KiB + 40 B and 512 B + 8 B | `make test` |
| Min-sum wait bound, a memory so slow that the fast path keeps a request on both channels, 220 sectors back to back beside a soft decode and an XOR job | both jobs complete within the bound that MS_WAIT = 8,192 gives, and every completion within 64 (MS_WAIT + 4 + ENC_TAIL_HOLD) cycles of its answer | soft decode in 127,668 cycles (bound 719,574), XOR job in 167,748 (bound 926,024); every completion within 532,736 cycles of its answer, longest 50,540, 16 completion writes went first; the fast path lost 544 of 177,857 cycles (seed 1; 118,868, 173,268, 50,334, 20 and 608 of 177,521 on seed 2) | `make test-top_ms_wait` |
| Estimate records against the bit-exact model | bit for bit | every record and completion of the unit and top-level tests | `make test` |
| Bit-flipping decoder against the bit-exact model | bit for bit | every job of the unit and top-level tests | `make test` |
| Mutants killed | every row, at most two waived | on the RTL before the encoder tail's lead, 79 rows: 72 killed, M32, M41, M54 and M71 proved equivalent (`make formal-m32-m33`, `make formal-m39-m41`, `make formal-m54`, `make formal-m71`), M39 proved equivalent by `make formal-m39-m41` in place of its simulation run (known issue), M30 and M33 waived | `make mutants` |
| Formal proofs of the burst splitter at windows of 16 and 8 beats (window, order, nothing lost, progress), the FIFO (order, count, flags), the job table (exclusive tags, CID read-back, busy count), the job engine at 4 tags (at most one completion a job under abort and escalation, a stage only for a queued job, OK only from a stage that said OK), the fast-path result writer and the min-sum response (OK only for a converged decode whose CRC matched), the code table (slot write protection, use counts that never wrap, read-port wait bounds), the estimate (a completion `ESTIMATED` only for an estimate and never `OK` for one, in the job engine and the result writer), XOR jobs (an XOR job with CHECK set answers `OK` only on a matching CRC, completes `OK` only when the engine said so, takes no use count and reports STAGE 0) and the layer sequencer (no issue to a pending column or uncommitted writer, whole rows in order, release bound) | proved | all proved without a depth bound and every cover reached; the sequencer's order at full size with rows of up to 6 edges, its release bound at 8 information columns, MB = 4, rows of up to 3 edges and cap 1 (`formal/README.rst`); every planted bug caught by its proof and, where a unit test holds the property's assertion, by that assertion with seed 1 (`make formal-mutants`) | `make formal` |
| Line and branch coverage of rtl/ | 90% each, and every cover point | on the RTL before the encoder tail's lead: 99.9% of lines and 99.7% of branches after the listed exclusions (98.6% and 99.4% before); 256 of 256 cover points | `make coverage` |

### Read-threshold estimate

An estimate job (opcode 3) names up to five reads of one sector at thresholds one step
apart. The fast path weighs each read after the punctured start, without iterating, and
the loader counts its ones, so a read far from the valley (nearly all zeros or all ones)
is kept out of the search. The record gives every read's weight and ones count, the run
of least weights with its edge flags, and a refined offset in eighths of a step from the
parabola through the least weight and its neighbours. The rules and the record are in
*Dungun-LDPC interface specification*, section *Estimate jobs*.

`make est-track-full` (outside CI, 1,000 frames a point) runs the bit-exact model on a
two-level channel whose levels have drifted (cells storing 0 at +1 + d0, cells storing 1
at -1 + d1, sigma 0.35), with five reads at -0.2 + 0.1 k and scrambled data. The estimate
(FIRST + OFFSET / 8 steps for a refined run, the run's centre otherwise) is compared with
the threshold of least raw BER of the Gaussian model, (d0 + d1) / 2. Mean error in steps:

| d0, d1 | Best threshold, steps from read 0 | Rate 0.915 | Rate 0.890 | Rate 0.867 |
|---|---|---|---|---|
| 0, 0 | 2.00 | 0.091 | 0.086 | 0.080 |
| -0.06, -0.02 | 1.60 | 0.107 | 0.098 | 0.103 |
| +0.05, +0.08 | 2.65 | 0.101 | 0.101 | 0.098 |
| -0.15, -0.05 | 1.00 | 0.073 | 0.074 | 0.072 |
| +0.12, +0.18 | 3.50 | 0.297 | 0.298 | 0.304 |
| -0.20, +0.04 | 1.20 | 0.088 | 0.086 | 0.083 |

In `make est-track-full` the worst error of any frame was 0.500 steps, and the mean over
all 18,000 frames 0.124 steps. The bounds, a mean under half a step and a worst under one
step, come from the sampling: the least read alone is within half a step of the valley,
and the refinement moves it by at most half a step. `make est-track` checks the same
bounds at 20 frames a point in CI. At the point whose valley lies half a step inside the
last read, about half the frames set EDGE_HI, which stops the refinement, and the mean
error is largest there.

On the fast path an estimate costs a sector load per read. In `make test-top_est_throughput`
64 sectors took 15,798 cycles alone and 24,920 with eight five-read estimates among them
(seed 1, simulator). The test's bound of 26,568 cycles takes the specification's cost,
five sector times and the list read's latency for each estimate, with the sector time of
the run alone. The estimates added exactly the load bursts of their reads.

### XOR jobs

An XOR job (opcode 4) writes the byte-wise XOR of 1 to 64 buffers of S + M bytes to its
destination. On the write path it builds the user data of a stripe's parity sector, which
an encode job then encodes. On the read path it rebuilds a member that stays
uncorrectable from the decoded data of the others and of the parity sector, and with
CHECK set it compares the CRC of the result with the lost member's CRC. The rules are in
*Dungun-LDPC interface specification*, section *XOR jobs*.

The job runs on the min-sum engine, in order with its decode stages, and accumulates in
one bit of each APP memory word, so it adds no store. Its reads share the engine's
read client, with one ID and at most two bursts of 16 beats in flight, and the list of
source addresses is read a 32-byte beat at a time as the job goes.

`test_xor_stripe` encodes eight sectors, builds their parity with an XOR job and encodes
it, programs the nine pages in the flash model, makes one member fail every stage,
decodes the other eight, and rebuilds the lost member with a checked XOR job, which
completes `OK` with every byte equal to the original. The engine time of the unit test
and the cost beside the fast path are in *Measured results*. A 64-source XOR job reading
beside back-to-back sectors under random backpressure takes the fast path from 5.39 to
4.89 GB/s on seed 1 (*Known issues*). With an in-order memory at a fixed latency it costs
no cycle (`make test-top_throughput_soft`).

The min-sum engine's reads and writes have the lowest priority. A min-sum burst that has
been ready for `MS_WAIT` = 8,192 cycles without a grant goes first for one burst. The
longest wait we saw under the fast-path target conditions was about 2,100 cycles, and the
throughput tests fail on any grant that the bound forces. `make test-top_ms_wait` shows
it at work under a memory that the fast path saturates.

### Post-processor

A decode with PP set in its descriptor runs the post-processor on its last stage when
that stage is a min-sum stage that fails at its cap with a final weight w, 0 < w <=
`PP_CTRL.WMAX`. A list pass records the w unsatisfied checks, the images are read again,
an erase pass sets every bit of those checks to magnitude 3 with its channel sign, and the
stage decodes again from fresh rows for up to `PP_CTRL.CAP` iterations. The completion
reports PP, the weight that started it and the iterations of both decodes. The rules are
in *Dungun-LDPC interface specification*, section *Post-processor*, and the design in
*Dungun-LDPC architecture*, section *Post-processor*. It adds no memory, only the list of
16 checks, the erase mask logic in the pass pipeline and a few counters.

We measured the rule in the bit-exact model before the RTL was written (`make pp-track`,
rate 0.890, 4 KiB + 64 B, P = 0, `MS_OFFSET` 2, `PP_CTRL.WMAX` 16 and `PP_CTRL.CAP` 30),
against a control of 30 further plain iterations of the failed stage. At the reset cap of
30 a failure with w <= 16 is rare at this rate (one in 12,000 frames at raw BER 0.004,
`make pp-track PP_TRACK_POINT="1 0.004 30" PP_FRAMES_MAX=12000`), so both points run the
stage at cap 10:

| Point | Frames | Stage failures by w: 1-4 / 5-8 / 9-12 / 13-16 / above 16 | Rule: rescued / wrong codeword / failed | Control: rescued |
|---|---|---|---|---|
| Hard stage, raw BER 0.0035, LLR word `0xA2B98013` | 4,800 | 56 / 21 / 19 / 11 / 789 | 107 / 0 / 0 of 107 | 107 |
| Soft stage, five reads, sigma 0.48 (Eb/N0 3.869 dB), LLR word `0x91B98013` | 2,400 | 64 / 25 / 17 / 17 / 2,008 | 123 / 0 / 0 of 123 | 123 |

With the minima limited to 15 (*Min-sum saturation*) `make pp-track` gave the same figures
on three workers in 386 s, in every row of both tables but one (magnitude 8 on soft input). The post-processor rescues as many
of these failures as the control and no more. Most
small-weight failures at cap 10 are slow convergence rather than trapping sets, which more
iterations also clear. We tried these variants of the erase in the same run:

| Erase variant | Hard, rescued of 107 | Soft, rescued of 123 |
|---|---|---|
| Erase to 0 (the plan's rule) | 107 | 69 |
| Erase to 0, `PP_CTRL.CAP` 63 | 107 | 78 |
| Magnitude 1 with the channel sign | 107 | 83 |
| Magnitude 2 | 107 | 123 |
| Magnitude 3 (built) | 107 | 123 |
| Magnitude 5 | 107 | 123 |
| Magnitude 8 | 107 | 122 (121 with the minima limit) |
| Erase to 0 only the 8 least reliable bits of each check | 106 | 123 |

Erasure to 0 leaves many soft failures unrescued, because a check with two zero inputs
sends zero to both, so we built the middle of the flat range, magnitude 3. No variant beat
the control, and no run produced a wrong codeword. Where the iteration cap leaves room, a
larger `MS_ITER_CAP` buys the same rescues at these points. The soft-path target
(`make soft-target`) is measured with the post-processor off.

#### At the error floor

`make pp-floor` (outside CI, two workers, fixed seeds) measures the rule where plain
iterations should stall, on rate-0.890 frames of 4 KiB + 64 B, P = 0, that carry a small
error pattern besides the channel errors. It runs at the reset values `MS_ITER_CAP` 30,
`MS_OFFSET` 2 and `PP_CTRL.CAP` 30, with `PP_CTRL.WMAX` 16, because its reset value 0 turns
the post-processor off. The control is again 30 further plain iterations from the stage's
end state. The cells of the pattern are written inverted and then read through the
channel, either as hard input at raw BER 1e-3 (LLR word `0xB3B98013`, hard entries +8 and
-8, nearest to the LLR of one read) or as five reads at sigma 0.48 (`0x91B98013`).

We used two kinds of pattern:

- The parity chain, lane i of p0 and lane (i - 72) mod 256 of p1 to p15, 72 being the
  shift of p0 in rows 0 and 15. These 16 bits leave exactly one unsatisfied check, in row
  9 (the row m of p0 without a shift). The run checks this at every lane against the
  encoder's syndrome, and draws the lane per frame.
- The smallest error sets that the plain stage leaves when it fails at cap 30, its decided
  image against the codeword, from 6,000 frames at raw BER 0.004 (LLR word `0xA2B98013`)
  and 3,000 at sigma 0.48. The eight smallest sets that differ by more than a lane shift
  hold 1, 1, 2, 2, 8, 8, 8 and 9 bits with 2 to 18 unsatisfied checks. The frames take
  them in turn, each at a drawn lane shift, which maps the code onto itself because every
  column is filled. The plain stage clears each set alone on noise-free hard input, so none
  is a trapping set of this decoder.

The failures of the collection runs themselves are in the table too. A stage failure is
post-processed when its final weight w is 1 to 16.

| Pattern | Input | Frames | Stage failures | Post-processed | Rule: rescues / wrong codewords | Control: rescues / wrong codewords |
|---|---|---|---|---|---|---|
| Parity chain | hard, raw BER 1e-3 | 4,000 | 4,000, all with w above 256 | 0 | 0 / 0 | 0 / 0 |
| Parity chain | five reads, sigma 0.48 | 4,000 | 4,000 (16 with w 17 to 64, 31 with 65 to 256) | 89 | 0 / 0 | 0 / 0 |
| Smallest failure sets | hard, raw BER 1e-3 | 8,000 | 0 | 0 | 0 / 0 | 0 / 0 |
| Smallest failure sets | five reads, sigma 0.48 | 8,000 | 2,165 | 39 | 8 / 0 | 39 / 0 |
| None (collection) | hard, raw BER 0.004 | 6,000 | 1,945 | 0 | 0 / 0 | 0 / 0 |
| None (collection) | five reads, sigma 0.48 | 3,000 | 527 | 7 | 1 / 0 | 7 / 0 |
| Parity chain, stage cap 4 | hard, raw BER 1e-3 | 4,000 | 4,000 | 3,999 | 0 / 0 | 0 / 0 |
| Parity chain, stage cap 4 | five reads, sigma 0.48 | 4,000 | 4,000, 3,999 with w above 256 | 0 | 0 / 0 | 0 / 0 |

The whole run took 1,031 s on two workers. Every frame that the rule rescued was also
rescued by the control, and the control rescued 37 post-processed soft stages that the rule
did not. Neither produced a wrong codeword.

The parity chain does not stall the decoder at the reset cap. The stage keeps its one
unsatisfied check for four iterations and then diverges. Alone, without channel errors,
the chain ends with 1,299 unsatisfied checks at cap 5, where 33,278 of the 33,280
information bits are decided wrong, and with 361 at cap 30. The floating-point BP
reference keeps it at one check through 30 iterations. So at cap 30 no hard chain frame
reaches the post-processor, and only 89 of the 4,000 soft ones do. At cap 4, the last cap
at which the chain alone still stalls, 3,999 hard chain frames are post-processed and
neither the rule nor the control rescues one. The soft row at cap 4 only shows that four
iterations cannot clear the channel errors at sigma 0.48. The same run also decodes the
chain alone with other APP widths of the model. At cap 30 it stays at one check with an
8-bit APP, the widest the model holds, and diverges with 6 bits as with the built 7.

The rule does not beat the control on these frames either, and on the soft frames the
control does better. The feature stays as specified (*Known issues*).

The table and the paragraph above describe the decoder of release 1.3. With the minima
limited to 15 (*Min-sum saturation*), `make pp-floor MS_RULE=limit15 PP_FLOOR_WORKERS=5
PP_FLOOR_FRAMES="6000 3000 1000 2000 0"` took 844 s. It skips the chain at the stall cap,
because the chain alone now stalls at its one check at every cap up to 30:

| Pattern | Input | Frames | Stage failures | Post-processed | Rule: rescues / wrong codewords | Control: rescues / wrong codewords |
|---|---|---|---|---|---|---|
| Parity chain | hard, raw BER 1e-3 | 1,000 | 1,000 | 1,000 | 0 / 0 | 0 / 0 |
| Parity chain | five reads, sigma 0.48 | 1,000 | 1,000 (12 with w 17 to 256, 149 above) | 839 | 0 / 0 | 0 / 0 |
| Smallest failure sets | hard, raw BER 1e-3 | 2,000 | 0 | 0 | 0 / 0 | 0 / 0 |
| Smallest failure sets | five reads, sigma 0.48 | 2,000 | 578 | 15 | 2 / 0 | 15 / 0 |
| None (collection) | hard, raw BER 0.004 | 6,000 | 1,945 | 0 | 0 / 0 | 0 / 0 |
| None (collection) | five reads, sigma 0.48 | 3,000 | 527 | 7 | 1 / 0 | 7 / 0 |

The collection found the same failures and the same eight smallest sets as under release
1.3. Every hard chain frame now reaches the post-processor as a stalled stage, as it would
under BP, and neither the erase rule nor 30 more iterations clears the chain. On the
chain alone the floating-point BP reference also ends at the one check.

The frames of the top-level post-processor tests come from `make pp-cases`, which writes
`dv/tests/cases/pp_frames.txt` with a line per frame from which the testbench rebuilds the
data, the reads and the expected result. `make test-ms-model` checks that every line still
gives its stated result. A line may also carry a `chain` field, a list of lanes j. For each
lane the bit j of p0 and the bit (j - x) mod 256 of p1 to p(MB-1) are flipped in every
image, which leaves only check j of row m unsatisfied, because every other row meets two of
the flips at the same check. The frame of `test_pp_one_row` is built from 16 such chains
with no channel errors, since no random frame gives a list within one row (*Known issues*).
The frames `chain` and `chain_cap5` carry a single chain at lane 0 on clean hard input, and
`test_ms_chain` decodes them with PP clear against the model at the reset cap, also after a
failed bit-flipping stage, and at cap 5, and prints the model's outcome with its count of
wrong information bits. The case `chain` of the min-sum unit test decodes the same pattern.

### Min-sum defaults

The offset and LLR table below come from the precision sweep (`make ms-sweep`). Entries 0
to 5 serve the regions of the soft stage and entries 6 and 7 the hard stage, so one table
serves a job that escalates. The interface specification gives the rule by which software
picks the entries at another noise level.

| Setting | Value |
|---|---|
| `MS_OFFSET` (reset value) | 2 |
| LLR table, soft stage, five reads (regions 0 to 5) | +8, +3, +1, -1, -3, -8 (codes 3, 1, 0, 8, 9, B) |
| LLR table, hard stage (entries 6 and 7) | +5, -5 (codes 2, A) |
| Descriptor word `LLR` at sigma 0.473 | `0xA2B98013` |

### Min-sum precision sweep

The sweep chose the widths before the minima's values were limited (*Min-sum saturation*),
and `make ms-sweep` still builds its decoders from the table formulas without the limit, so
its figures are those of the decoder of release 1.3. The bit-exact model has a parametric form: APP width and saturation, APP scale (the
tables are recomputed from their formulas at that scale), stored minima in the soft-bit
code or in a linear 4-bit code, and the offset. The linear code spaces its 15 bin edges
evenly up to the top soft-bit edge and keeps the top soft-bit value, which is how the
linear LLR quantizer is built in "Soft-Bit Decoding of Regular Low-Density Parity-Check
Codes", section IV. As in that section, we widened the precision until the frame-error
curves stopped moving towards the floating-point BP curve. The LLR table of every point is
the nearest 4-bit channel code to each region's exact LLR times a gain in APP units per
unit of LLR (`dgn_vt_llr_table`).

`make ms-sweep` (outside CI, 200 frames a point, 36 minutes on a shared 8-core machine)
decodes the rate-0.890 code with S = 4096 B, M = 64 B, P = 0, five reads and at most 30
iterations. Frame-error rates by APP width and minima code, at gain 1 and offset 2:

| APP bits | Minima | 4.430 dB | 4.239 dB | 4.052 dB | 3.869 dB | 3.690 dB | Eb/N0 at FER 1e-2 | Gap to BP |
|---|---|---|---|---|---|---|---|---|
| 5 | soft-bit | 1.000 | 1.000 | 1.000 | 0.995 | 1.000 | not reached | |
| 5 | linear | 1.000 | 1.000 | 1.000 | 1.000 | 1.000 | not reached | |
| 6 | soft-bit | 0.315 | 0.420 | 0.405 | 0.500 | 0.995 | not reached | |
| 6 | linear | 0.450 | 0.440 | 0.475 | 0.980 | 1.000 | not reached | |
| 7 | soft-bit | 0 | 0 | 0 | 0.155 | 0.995 | 3.990 dB | 0.18 dB |
| 7 | linear | 0 | 0 | 0.065 | 0.970 | 1.000 | 4.159 dB | 0.35 dB |
| 8 | soft-bit | 0 | 0 | 0 | 0.155 | 0.995 | 3.990 dB | 0.18 dB |
| 8 | linear | 0 | 0 | 0.065 | 0.970 | 1.000 | 4.159 dB | 0.35 dB |
| BP | floating point | 0 | 0 | 0 | 0 | 0.235 | 3.814 dB | |

The same `make ms-sweep` run gives the frame-error rates at 4.430 dB and 4.052 dB of the
specified widths (7-bit APP, soft-bit minima, tables at 8 units per LLR) by channel gain
and offset:

| Gain (units per LLR) | Offset 0 | Offset 1 | Offset 2 | Offset 3 | Offset 4 |
|---|---|---|---|---|---|
| 0.5 | 1.000, 1.000 | 0.025, 1.000 | 1.000, 1.000 | 1.000, 1.000 | 1.000, 1.000 |
| 1 | 1.000, 1.000 | 0, 0.145 | 0, 0 | 0.430, 1.000 | 1.000, 1.000 |
| 2 | 0.880, 1.000 | 0.220, 0.255 | 0.120, 0.090 | 0.015, 0.035 | 0, 0.960 |
| 4 | 1.000, 1.000 | 1.000, 1.000 | 1.000, 1.000 | 1.000, 1.000 | 1.000, 1.000 |
| 8 | 1.000, 1.000 | 1.000, 1.000 | 1.000, 1.000 | 1.000, 1.000 | 0.995, 1.000 |

In the same run, with the tables recomputed at a smaller scale and the channel at the same
scale, scale 4 reaches FER 1e-2 at 4.210 dB (offset 2) and 4.323 dB (offset 1), and
scale 2 does not reach it at any offset from 0 to 2.

What we took from `make ms-sweep`:

- The widths of the specification hold. Seven APP bits with 4-bit soft-bit minima are
  the narrowest that approach BP, and an eighth bit changes no frame. Six bits leave an
  error floor above 0.3 and five bits decode at most one frame in 200.
- Soft-bit minima are 0.17 dB better than linear 4-bit minima at 7 and 8 bits.
- The scale of 8 APP units per unit of LLR falls short as a rule for the LLR table. With
  the channel codes chosen at 8 units per LLR the decoder fails at least 199 of 200
  frames at both points and every offset. The tables themselves work at scale 8, but only
  with the channel codes chosen at about 1 unit per LLR, and recomputing the tables at
  scale 2 or 4 is worse.
- The offset window is narrow. At gain 1 only offset 2, the reset value of `MS_OFFSET`,
  comes within 0.2 dB of BP. Offset 1 loses another 0.19 dB, and offset 3 does not reach
  FER 1e-2 at any point.

The defaults above are those of the target noise level, sigma 0.473 (Eb/N0 3.99 dB), where
the 200-frame sweep crosses FER 1e-2. The 3,000 frames a point of `make soft-target` put
the crossing at 3.948 dB. That run prints the LLR word of each point. The word is
`0xA2B98013` from sigma 0.4700 to 0.4750, and at sigma 0.4775 the hard entries are +3
and -3 (`0x91B98013`).

### Min-sum saturation

The min-sum pass works on 7-bit values saturated at +-63. Each circulant adds the message
of the column's last writer to the stored Q, giving the posterior, and subtracts the
row's own old message to form the new Q. With the soft-bit minima of up to 33 (a message of
31 at `MS_OFFSET` 2) and hard channel values of 8, a weight-4 column's posterior reaches
8 + 4 x 31 = 132, so both steps clipped. The specification now limits the minima's values
to 15 (`MS_MSG_LIMIT`), and the pass no longer clips with the working channel values
(*Dungun-LDPC interface specification*, section *Min-sum path*).

#### The divergence traced

`make ms-trace` (outside CI, under a second) decodes the 16-bit parity chain alone on
clean hard input (LLR word `0xB3B98013`, entries +8 and -8) with each candidate rule. Beside
the decoder it keeps every column's Q without saturation, built from the same messages, and
counts the updates whose sign differs from it. With the rule of release 1.3 (`MS_RULE=clip`)
the chain at lane 0 gave:

| Iteration | Syndrome weight | Information bits wrong | Posteriors clipped | Q clipped | Signs turned against the unsaturated Q |
|---|---|---|---|---|---|
| 1 | 1 | 0 | 0 | 0 | 0 |
| 2 | 1 | 0 | 14,012 | 0 | 0 |
| 3 | 1 | 0 | 130,784 | 73 | 0 |
| 4 | 1 | 0 | 107,988 | 156 | 0 |
| 5 | 1,299 | 33,278 | 17,517 | 352 | 72,706 |
| 30 | 361 | 33,260 | 2 | 7 | 133,022 |

An iteration has 141,568 edge updates, so from iteration 3 the posterior clipped on most
of them. The first sign to turn was that of bit 134 of information column 99, which holds
no error and never received a negative message. `MS_TRACE_WATCH="99 134"` prints its
updates:

| Iteration, row | Q | Writer's message | Posterior | Old message | New Q | New Q unsaturated |
|---|---|---|---|---|---|---|
| 3, row 15 | 45 | +22 | 63 (67) | 31 | 32 | 79 |
| 4, row 0 | 32 | +31 | 63 | 18 | 45 | 92 |
| 4, row 13 | 45 | +31 | 63 (76) | 31 | 32 | 92 |
| 4, row 10 | 32 | +22 | 54 | 22 | 32 | 92 |
| 4, row 15 | 32 | +9 | 41 | 31 | 10 | 70 |
| 5, row 0 | 10 | +18 | 28 | 31 | -3 | 57 |

This confirms the mechanism: a clipped posterior loses the part of the writer's message
above 63, and the pass still subtracts the row's old message in full. The loss adds up over
the rows, and once the messages shrink (the writer's 9 and 18 against an old 31) the stored
Q falls through zero while the unsaturated value with the same messages stays at +57. A bit
whose sign turns flips the sign product of its four rows, which sends large wrong messages
to every other bit of those rows, and in iteration 5 the turn reached nearly every
information bit.

#### Candidates

We evaluated these rules in the bit-exact model, each within the requirements' widths
(7-bit stored APP words, 4-bit soft-bit codes for the minima and the channel table):

- `clip`, the control: the rule of release 1.3.
- `wide`: the posterior one bit wider inside the pass (+-127), so that it clips only past
  127 (a weight-4 column reaches 8 + 4 x 31 = 132) and the stored Q saturates at +-63 as
  before. It adds the 256-bit stage register of the posterior and the rotator's 256-bit
  internal stage, about 512 flops. The first stage loses its clamp and the third subtracts from one
  more bit, which leaves the pass's longest path about where it is.
- `hold`: a saturation-aware update that stores a posterior at +-63 as it is, without
  subtracting the old message. No flop, and a compare of the rotated posterior with +-63
  ahead of the third stage's result select.
- `limitN`: the minima's values limited to N, so that a weight-4 column and its channel
  value stay within range. No flop and no change to any path: the 16-entry constant table
  changes. With N = 15 and `MS_OFFSET` 2 a message is at most 13, and a column with a
  channel value of up to 11 stays within +-63.

Zhang and Siegel, "Quantized Min-Sum Decoders with Low Error Floor for LDPC Codes" (ISIT
2012), trace error floors of fixed-point min-sum decoders to the message quantizer's
limited dynamic range. We read only its abstract, and our quantizer is already the
nonlinear soft-bit one, so we took no rule from it.

| Rule | Added flops | Chain alone at cap 30 (`make ms-trace`) | Chain frames at raw BER 1e-3, hard (`make pp-floor`) | Soft path, FER 1e-2 gap to BP (`make ms-candidates`) | Wrong codewords in 20,000 seeds (`make pp-cases`) |
|---|---|---|---|---|---|
| `clip` (release 1.3) | 0 | weight 361, 33,260 information bits wrong | 4,000 of 4,000 fail with weight above 256 | 0.149 dB | 0 |
| `wide` | about 512 | weight 1,795, 14,040 wrong | 500 of 500 fail with weight above 256 | 0.149 dB | 0 |
| `hold` | 0 | weight 1,084, 8,281 wrong | 500 of 500 fail with weight above 256 | 0.149 dB | 0 |
| `limit15` (built) | 0 | weight 1, none wrong | 1,000 of 1,000 stall with weight 16 or less; neither the post-processor nor 30 more iterations rescues one | 0.149 dB | 0 |
| `limit13` | 0 | weight 1, none wrong | 500 of 500 stall with weight 16 or less | 0.149 dB | 0 |
| `limit11` | 0 | weight 1, none wrong | not run | 0.149 dB, with 1 and 2 of 3,000 frames lost at 4.052 and 4.006 dB | 0 |
| `limit9` | 0 | weight 1, none wrong | not run | 0.161 dB, with a floor of 13 of 3,000 frames at 4.052 dB | not run |

The chain frames carry the chain at a drawn lane and random channel errors. The release 1.3
row is that of *At the error floor*, and the others ran `make pp-floor MS_RULE=NAME` with
fewer frames (`PP_FLOOR_FRAMES`). The soft-path figures come from `make ms-candidates` (3,000 frames a point at the points
of `make soft-target`, BP in the same run at 3.799 dB, 1,476 s on six workers of a shared
8-core machine). `clip`, `wide`, `hold`, `limit15` and `limit13` lost exactly the same
frames at every point, so at the soft-path target the saturation rule changes nothing.
`make ms-candidates` fails only when the built rule (`limit15`) misses the target, is not
bracketed or is not among the rules, and it lists every rule that missed.
The wrong-codeword search of `make pp-cases` ran on a copy of the model with each rule in
place of the specified one.

The same run gives the frame-error rates at 4.430 dB and 4.052 dB by channel gain (APP
units per unit of LLR) and offset, 200 frames a point, as `make ms-sweep` does for the
control (*Min-sum precision sweep*). Offsets 0 to 4 left to right:

| Rule | Gain 1 | Gain 2 | Gain 4 |
|---|---|---|---|
| `clip` | 1.000, 1.000; 0, 0.145; 0, 0; 0.430, 1.000; 1.000, 1.000 | 0.880, 1.000; 0.220, 0.255; 0.120, 0.090; 0.015, 0.035; 0, 0.960 | 1.000 at every offset |
| `wide` | 1.000, 1.000; 0, 0.140; 0, 0; 0.430, 1.000; 1.000, 1.000 | 0.160, 1.000; 0, 0.035; 0, 0; 0, 0; 0, 0.960 | 0.990, 1.000; 0.805, 0.985; 0.370, 0.845; 0.170, 0.630; 0.090, 0.385 |
| `hold` | as `wide` | 0.150, 1.000; 0, 0.035; 0, 0; 0, 0; 0, 0.960 | 0.930, 1.000; 0.450, 0.915; 0.100, 0.475; 0.015, 0.110; 0, 0.010 |
| `limit15` | as `wide` | 0.150, 1.000; 0, 0.035; 0, 0; 0.005, 0.015; 0.005, 0.960 | 0.045, 0.755; 0.110, 0.205; 0.890, 0.995; 0.900, 0.995; 0.910, 0.995 |
| `limit13` | as `wide` | 0.115, 1.000; 0, 0.030; 0.005, 0.015; 0.005, 0.040; 0.030, 0.965 | 0.890 to 0.985, 0.995 to 1.000 |
| `limit11` | as `wide` | 0.100, 1.000; 0.005, 0.045; 0.005, 0.040; 0.065, 0.155; 0.310, 0.980 | 0.895 to 1.000, 0.995 to 1.000 |

Gain 0.5 and gain 8 fail at nearly every offset under every rule. The gain-1 row of
`clip` is that of `make ms-sweep` at 200 frames, and one frame at 4.052 dB and offset 1
separates it from the others.

We chose `limit15`. It is the only kind of rule that keeps the parity chain at its one
check, as floating-point BP does, it costs no flop and no path, it loses no frame at the
soft-path target, and it widens the window: at gain 2, where the control lost 9% to 26% of
the frames at offsets 1 to 3, it loses none at offset 2 and at most 3.5% at offsets 1 and 3. `limit13` does as well on the chain and the target but less at gain 2, and `limit11`
and `limit9` begin to lose frames at high signal-to-noise ratios. `wide` and `hold` widen
the window at gain 4 but leave the chain to diverge, because a weight-4 column's stored Q
still clips (it reaches 8 + 3 x 31 = 101) and the same erosion follows. The channel values
of up to 11 that the limit covers hold every entry of the working tables (+8 at most).

### Soft path against BP

`make soft-target` (outside CI) decodes 3,000 frames a point with the bit-exact model as
built (`dgn_ms_decode`, minima limited to 15, soft stage, `MS_OFFSET` = 2 and the LLR
table of each point at 1 unit per LLR) and with the floating-point LLR-domain BP decoder.
The channel and code are those of the sweep: rate 0.890, S = 4096 B, M = 64 B, P = 0,
five reads and at most 30 iterations. Each decoder runs only at the points around its own
crossing, because BP takes most of the time. The crossing of FER 1e-2 is interpolated in
log FER between the two points around it.

The run fails when the gap exceeds 0.25 dB or when either curve does not cross FER 1e-2
between its points. `ms_sweep --gap DB` can lower the target below its default of 0.25 dB,
only to show that a miss fails. `MS_WORKERS` sets the number of workers, every core by
default, and the results do not depend on it.

| sigma | Eb/N0 (dB) | LLR table | FER, min-sum | Mean iterations, min-sum | FER, BP | Mean iterations, BP |
|---|---|---|---|---|---|---|
| 0.4700 | 4.052 | `0xA2B98013` | 0 | 8.3 | | |
| 0.4725 | 4.006 | `0xA2B98013` | 0.0003 | 9.4 | | |
| 0.4750 | 3.960 | `0xA2B98013` | 0.0060 | 11.1 | | |
| 0.4775 | 3.914 | `0x91B98013` | 0.0400 | 13.9 | | |
| 0.4800 | 3.869 | | | | 0.0013 | 11.7 |
| 0.4850 | 3.779 | | | | 0.0177 | 15.4 |

The model crosses FER 1e-2 at 3.948 dB and BP at 3.799 dB, so the soft path is 0.149 dB
from BP against a target of 0.25 dB. The run took 498 s on three workers (`MS_WORKERS=3`)
of an 8-core machine that other jobs shared. The soft entries of the table are the same at
all four min-sum points, and only the unused hard entries change.

In CI, `make test-ms-model` runs the bit-exact model's self-test and a short form of the
comparison (four frames at sigma 0.44 and 0.49). It checks that both decoders converge at
the first point and that min-sum has at least as many frame errors as BP at the second.

### Bit-flipping convergence

The model's self-test (`make test-model`, 40 frames a line in CI; the figures below are
from `make test-model MODEL_FRAMES=100`) decodes 4 KiB + 64 B sectors with random hard errors at raw BER 1e-3
under schedule 0 (thresholds 4, 4, then 3). The 8 KiB line decodes 8 KiB + 128 B sectors
in the same way:

| Code | Puncturing | Converged | Mean iterations |
|---|---|---|---|
| rate 0.915 (slot 0) | none | 100 of 100 | 3.20 |
| rate 0.890 (slot 1) | none | 99 of 100 | 3.14 |
| rate 0.867 (slot 2) | none | 97 of 100 | 3.07 |
| rate 0.890 (slot 1) | 256 bits | 83 of 100 | 3.30 |
| rate 0.890, 8 KiB (M_b 32) | none | 98 of 100 | 3.18 |

### Default code family

`scripts/gen_base_matrices.py` searched the three default matrices of each codeword size
with a fixed seed per size, and `make lint` checks the committed tables against its report.
Software loads the 4 KiB ones from `sw/dgn_default_codes.h`, because the code table has no
reset image:

| Codeword | K_b | Rate | M_b | m | x | Girth | 6-cycles in the base graph | Row weight |
|---|---|---|---|---|---|---|---|---|
| 4 KiB | 130 | 0.915 | 12 | 6 | 217 | 6 | 135 | 45 to 46 |
| 4 KiB | 130 | 0.890 | 16 | 9 | 72 | 8 or more | 0 | 34 to 35 |
| 4 KiB | 130 | 0.867 | 20 | 10 | 149 | 8 or more | 0 | 28 to 29 |
| 8 KiB | 260 | 0.915 | 24 | 13 | 221 | 8 or more | 0 | 45 to 46 |
| 8 KiB | 260 | 0.890 | 32 | 17 | 136 | 8 or more | 0 | 34 to 35 |
| 8 KiB | 260 | 0.867 | 40 | 21 | 92 | 8 or more | 0 | 28 to 29 |

### Floating-point BP reference

The C model carries a floating-point belief-propagation decoder in two domains as the
reference for the soft path. Both run a flooding schedule over the full parity-check
matrix, stop on a zero syndrome or at the iteration cap, treat shortened bits as known
zeros and start punctured bits as erasures. The LLR decoder updates checks with the phi
function. The soft-bit decoder multiplies soft bits tanh(LLR/2) at the checks, as in
"Soft-Bit Decoding of Regular Low-Density Parity-Check Codes", section II. Both clip
variable-to-check messages at an LLR magnitude of 25, so they differ only in rounding.

The channel places a cell storing 0 at +1 and a cell storing 1 at -1, with Gaussian noise
of standard deviation sigma. Five reads at 0, -d, +d, -2d and +2d (d = sigma/2) give the
hard images, and the region of a bit is the number of reads that returned 1. The LLR of
each region is computed exactly from the Gaussian model.

`make bp-table` (outside CI, about six minutes) gave, for the rate-0.890 code with
S = 4096 B, M = 64 B, P = 0, five reads and at most 30 iterations:

| sigma | Eb/N0 (dB) | raw BER | frames | FER, LLR | FER, soft-bit | mean iterations | frames that differ |
|---|---|---|---|---|---|---|---|
| 0.4750 | 3.960 | 1.77e-2 | 40 | 0.000 | 0.000 | 9.8 | 0 |
| 0.4800 | 3.869 | 1.87e-2 | 40 | 0.000 | 0.000 | 12.4 | 0 |
| 0.4850 | 3.779 | 1.98e-2 | 150 | 0.033 | 0.033 | 15.6 | 0 |
| 0.4875 | 3.734 | 2.03e-2 | 40 | 0.075 | 0.075 | 19.8 | 0 |
| 0.4900 | 3.690 | 2.06e-2 | 150 | 0.260 | 0.260 | 22.1 | 0 |
| 0.4950 | 3.602 | 2.18e-2 | 40 | 0.675 | 0.675 | 27.6 | 0 |

The two decoders gave the same hard decisions and iteration counts on every frame. The
agreement check (`make test-bp`, in CI with fewer frames) allows up to 1% of frames to
differ and frame-error counts to differ by at most 2. The curve is coarse at 40 to 150
frames a point. The 3,000 frames a point of the soft-path target belong to the
fixed-point comparison above.

## Layout

`make pnr` (outside CI) lays the block out unit by unit on the ASAP7 platform of
OpenROAD-flow-scripts at the 2.5 ns clock. The block is 1.37 million cells by `make synth`,
far past what one layout takes on an 8-core machine, so the block is laid out as thirteen
units. Every unit is a leaf of the hierarchy: a unit of the top, or a leaf of the two
decoders, which are split further. Every module below a unit is flattened into it, so the
logic of each module lies in exactly one unit. The parents (`dgn_top`, `dgn_bf_decoder`,
`dgn_ms_decoder` and `dgn_ms_datapath`) only instantiate and wire their children. `make
pnr-wiring` synthesizes each parent with its children as black boxes and without port
buffers, and fails if the netlist holds any cell but the children and tie cells. A unit's
ports are therefore the ports of its own module, and every wire between units belongs to
a parent.

The settings are in `syn/pnr/`: the unit list (`units.mk`), the flow configuration
(`config.mk`), one constraints file for every unit (`unit.sdc`), the choice of the
reference register with the repairs after the clock tree (`clock_reference.tcl`), the pin
keepout of the register files (`macro_pin_keepout.tcl`, before global routing), further
router calls while violations remain (`route_again.tcl`) and the report hook of the last step (`unit_report.tcl`). `scripts/pnr_table.py` reads each
unit's reports and prints the table below. It fails on a missing report or section and on
a line it cannot read, and `make pnr` exits non-zero when any unit misses a criterion:
every net routed, no router DRC violation, and no negative setup or hold slack at either
corner (WC and BC) after the route. `tools/README.rst` names the tools behind each step.

### Port budget

Every port of a unit but the clock crosses to another unit or leaves the block. Its input
or output delay in `unit.sdc` counts from the clock edge at the unit's registers. Before
the clock tree, and in synthesis, the clock is ideal with no latency, so that edge is the
edge at the clock port. After the clock tree, the hook `clock_reference.tcl` takes the
register clock pin of median arrival at WC as the unit's reference and reads `unit.sdc`
again with every delay counted from the clock's arrival at that pin (`-reference_pin`),
at each corner. The repairs after the clock tree then run in the hook against that
reference. A unit's own clock insertion therefore lies outside its shares, and the block's
clock tree must balance the references of the units instead of their clock ports. By
default the shares of a crossing add up to one period:

| Setup | ps | Period |
|---|---|---|
| Driving unit, from its reference edge to the output pin | 750 | 30% |
| Wire from pin to pin | 200 | 8% |
| Skew between the two units' references | 50 | 2% |
| Receiving unit, from the input pin to the capturing register | 1,500 | 60% |
| Total | 2,500 | 100% |

Every output therefore has an output delay of 1,750 ps and every input an input delay of
1,000 ps. Unit outputs leave from registers wherever the protocol allows, with a
clock-to-output of 65 to 100 ps at WC, so the driving side needs little. The reset is
timed as data with the same budget.

Hold works from the earliest launch of the driving unit:

| Hold | ps |
|---|---|
| Driving unit keeps its outputs after its reference edge (minimum output delay -25) | 25 |
| Least wire | 0 |
| Skew, reference of the receiving unit late | -50 |
| Earliest arrival at the receiving unit after its reference edge (minimum input delay) | -25 |

The 25 ps lie below the clock-to-output of the fastest register at BC (29.6 ps for
`DFFHQNx1`), so a registered output whose register sees the clock with the reference
holds them without delay cells. A register clocked s ps later than its unit's reference
needs s ps more of path behind an input, and one clocked earlier needs delay on its
output path. The unit's hold repair pads both at BC, and the table below gives each
unit's clock range beside its reference.

Take a registered output of a unit with a small clock tree (reference 20 ps after its
port) into a register of a unit with a large one (150 ps) with a hold time of 10 ps. The
assembly brings the driver's port edge 130 ps after the receiver's, so the references see
the edge together, within 50 ps. The driver's output changes no earlier than 30 ps after
its reference, and the receiver pads the path from its pin to its register to at least
10 + 25 = 35 ps at BC if that register sees the clock with the reference. With the
receiver's reference 50 ps late, the data reaches the register 30 + 0 + 35 - 50 = 15 ps
after the receiver's reference edge, which leaves 5 ps over the hold time of 10 ps. The
two insertions no longer enter the sum, and the receiver pads 35 ps instead of 185 ps.

The block must be assembled by these rules, which the unit runs cannot check and which no
layout of the whole block has checked:

- The clock reaches the reference registers of all units within 50 ps of each other, at
  WC and at BC separately. Each unit's port gets the edge earlier by its reference's
  arrival, which the table gives at both corners. The parents have no cells, so every
  unit's clock pin is reached by the block's own tree.
- A wire from one unit's pin to another's takes at most 200 ps at WC. Its least delay is
  taken as 0.
- The block's own ports keep the same budget towards the system around it, counted from
  the edge at the units' references. The system delivers the block's clock pin with the
  insertion that the block's tree gives the references, at each corner, as it would for a
  macro's clock pin.

#### Special budgets

A port with logic on both sides of its crossing gets its own latest time. The entries are
grouped per unit by port name pattern, and the other side of the crossing gets the
matching entry, so the shares still add up. Hold keeps the default budget. Four times
cover them:

| Time | ps | Sum |
|---|---|---|
| Early output, a register and at most a short select | valid by 450 | |
| Feedthrough input | arrives at 700 | 450 + 200 + 50 |
| Feedthrough output, a few gates and the port buffers | valid by 950 | 700 + 250 |
| Input behind a feedthrough | arrives at 1,200 | 950 + 200 + 50, leaving 1,300 to the receiver |

| Crossing | Driving side | Receiving side | Reason |
|---|---|---|---|
| Ready and valid feedthroughs | early outputs: `axi_mgr` write-beat ready and write response, `regs` abort, `code_table` slot status, request and response valids of the clients, `ms_seq` and `ms_pass` status | feedthrough windows: `encoder` write-beat to read-beat ready, `job_engine` dispatch, retire and completion arbitration, `result_writer` write response ready, `code_table` request arbiter, `bf_control` read-soon, `ms_shell` start, decode and output space of the sequencer; behind them 1,200 | A few gates pass a valid or ready on in the same cycle |
| Deep logic behind a register | early outputs of `regs` (configuration, code table requests), `axi_mgr` (error record), `result_writer` (response, column read), client responses, `bf_core` code table lookups, `ms_pass` operands of the check-node unit | inputs at 700: `job_engine` configuration and responses, `regs` error record, `code_table` requests and lookups, `bf_control` column read, `result_writer` statistics record, `ms_cnu` operands | 790 to 1,360 ps of logic on the receiving side |
| Circulants of the flipping core | `code_table` `bf_circs_o` by 600 | `bf_core` `ct_bf_circs_i` at 850, leaving 1,650 | 1,430 ps into the flips of the lanes |
| Start of the flipping core | `bf_core` `busy_o` by 750 | `bf_control` passes it to `core_start_o` by 1,250, `bf_core` `start_i` at 1,500 | The control unit starts the core from its busy flag |
| Write of the flip plane | `bf_core` `fp_wr_flips_o` by 1,400 | `bf_flip_plane` `wr_flips_i` at 1,650 | The punctured start selects a syndrome row by the code geometry, about 960 ps after the registers, and the plane needs about 340 ps |
| Read words of the flip plane | `bf_flip_plane` `rd_data_o` and `col_flips_o` by 1,300 | `bf_core` `fp_rd_data_i` and `bf_control` `flip_col_i` at 1,550 | A select of 12 cells over 38.9 kbit of flops, 1,273 ps in the last layout |
| Memory word of the min-sum engine | `ms_pass` `app_rdata_o` (the 768 bits of region counts) by 650 | `ms_shell` turns `app_rdata_i` into `app_wdata_o` by 1,650, `ms_pass` `app_wdata_i` at 1,900 | Soft combining and passes turn the read word into the write word in about 625 ps, and the register files of `ms_pass` see the clock about 270 ps before its flops |
| Messages of the check-node unit | `ms_cnu` by 1,250 | `ms_pass` at 1,500 | A select of up to 12 cells after registers spread over 360 um |
| Statistics of min-sum completions | `job_engine` `ms_rsp_ready_o` by 950 | `result_writer` `ms_stat_valid_i` and `ms_stat_ready_i` at 1,200 | The ready comes through the arbiter of the job engine, and the result writer joins the two in one gate before a register |

The times and reasons stand beside each entry in `unit.sdc`. A pattern that matches no
port of a unit does nothing, so the entries hold when a struct grows or a port moves to
another unit.

`make pnr-budget` checks that both ends of every crossing use matching entries, which no
unit run can see. It reads the netlists of `make pnr-syn-<unit>` and `make pnr-wiring` from
`PNR_DIR`, evaluates `unit.sdc` for each unit with stub commands in Tcl, and follows every
port bit through the wiring of the parents from the unit that drives it to each unit that
receives it.
Every crossing must meet the setup and hold sums above. The target fails on a violation,
a missing netlist, an error in `unit.sdc` or a port bit without a single driver. Ports of
the block, unit outputs that no unit reads and patterns that match no port are listed but
not judged. A second run removes one paired entry from a copy of `unit.sdc` (the read word
of `ms_pass`, then the read word of the flip plane at `bf_core`) and fails unless the
check reports the broken crossing. The target runs outside CI and synthesizes nothing.
On the netlists of `make pnr-syn-<unit>` and `make pnr-wiring` of the current RTL, `make
pnr-budget` found 18,871 crossing bits between 55 pairs of units with no violation, and
caught both removed entries (768 setup violations into `ms_shell` and 2,048 into
`bf_core`).

`syn/pnr/port_survey.tcl` times the netlist of `make pnr-syn-<unit>` against the budget
at one corner with an ideal clock, and lists every bus of ports with its worst path, the
outputs that it reaches combinationally and its slack. It is run with the timer of the
flow and takes its inputs from the environment (`UNIT_TOP`, `UNIT_NETLIST`, `UNIT_LIBS`,
`UNIT_SDC`, `UNIT_OUT`). We used it at WC to find the ports above.

Under the overlapping budget (*Under the overlapping budget*), three crossings did not fit
one period with room for the layout:

- The statistics of min-sum completions in `result_writer`. The completion valid of the
  min-sum shell passed the arbiter of the job engine and a glue gate of the top, and
  left 950 ps for 950 ps of counting. `result_writer` now registers the statistics
  before it counts them, which delays them by one cycle and changes nothing else, and
  the glue gate has since moved into the result writer.
- The syndrome update of `bf_core` into the syndrome sets. The sets now lie in
  `bf_core`, and the entries of the old ports are gone.
- The messages of `ms_cnu` into the pass pipeline. With the budget counted from the clock
  port, `ms_cnu` presented `old_mag_o` about 1,540 ps after its port, and the pipeline has
  700 ps of logic behind it, so the two sides and one hop came to about 2,490 ps. Counted
  from the reference registers, `ms_cnu` has its messages valid by 1,250 and both units
  meet their shares (*Results*), so no stage was added and the pipeline of the min-sum
  engine keeps its depth.

### Partition

Cells and area are those of the unit's synthesis in `make pnr`, before placement.

| Unit | Top module | Cells | Area um2 | Why it stands alone |
|---|---|---|---|---|
| `ms_cnu` | `dgn_ms_cnu` | 421,296 | 65,854 | Row state (76.8 kbit), both message units and the edge signs (16 register files) |
| `bf_core` | `dgn_bf_core` | 345,617 | 41,646 | The eight lanes of the flipping core, most of the decoder's logic, and the syndrome sets they read and update |
| `ms_pass` | `dgn_ms_pass` | 57,412 | 18,247 | APP memory (67 register files), rotator and pass pipeline |
| `bf_control` | `dgn_bf_control` | 49,066 | 9,618 | Loader, channel planes (8 register files), plane control, reports and column reads |
| `bf_flip_plane` | `dgn_bf_flip_plane` | 196,189 | 30,153 | 38.9 kbit of flops with a word and a column select |
| `axi_mgr` | `dgn_axi_mgr` | 88,261 | 13,196 | Unit of the top |
| `ms_seq` | `dgn_layer_seq` | 50,372 | 7,360 | Sequencer with its code view |
| `ms_shell` | `dgn_ms_shell` | 40,587 | 4,857 | Shell with its pass modules, soft combining and rate matchers |
| `code_table` | `dgn_code_table` | 49,416 | 8,754 | Unit of the top (16 register files) |
| `encoder` | `dgn_encoder` | 47,555 | 6,517 | Unit of the top |
| `job_engine` | `dgn_job_engine` | 22,402 | 4,476 | Unit of the top (16 register files) |
| `result_writer` | `dgn_result_writer` | 13,445 | 2,002 | Unit of the top |
| `regs` | `dgn_regs` | 1,966 | 308 | Unit of the top |
| Sum | | 1,383,584 | 212,987 | `make synth`: 210,824 um2 for the whole block |

The units add up to 1.0% more area than the block built at once, because synthesis no
longer optimizes across their ports and sizes each port path for its share of the period.

We split the bit-flipping decoder three ways below the parent that wires them. Its
flipping core and its flip plane are each close to 200,000 cells or more, and the rest of
the decoder, its control, is a unit of its own. The syndrome sets lie in `bf_core`,
because the core reads and updates them in every cycle, and with the sets outside it both
paths crossed the unit's ports. The loader in `bf_control` reaches them with a column, its
circulants and three control bits, all from registers. The min-sum engine splits into its
shell, its sequencer, its pass pipeline and its check-node unit, as the engine's own
structure does. `ms_cnu` and `bf_core` stay above the 250,000 cells we aim at. The row
state and message units of `ms_cnu` work lane by lane, so it can only be split into lane
slices, which takes a change of `dgn_ms_cnu` into slice modules. The eight lanes of
`bf_core` all read and update the same syndrome sets, so a split of its lanes moves that
traffic onto unit ports. The pass modules of the shell are flattened into `ms_shell`, so a
new pass module changes no setting.

### Register file pins

The register files of the platform carry their signal pins along one long edge, as 24 nm
squares on M4, and block M1 to M4 over the rest of the macro. In the 128 x 64 file the
M4 supply rails, 96 nm wide, start 24 nm inside the pin edge, and the technology asks for
72 nm between such wide metal and any other. Router metal that reaches past a pin into
the macro therefore violates spacing, and 105 of the 210 pins lie level with a rail or
within 24 nm of one. The 32 x 46 and 64 x 64 files keep their rails 72 nm from the pins,
and the 32 x 46 files of `code_table` and `job_engine` routed cleanly with the same halo.

The router enters a pin from M5 wherever an M5 track crosses the pin column. The M4
enclosure of that via, and the patch that the router adds for the M4 minimum area, then
extend past the pin onto or beside the rails. On a test layout of six 128 x 64 files with
registers on every pin, every fault lay within half a micron of a pin edge, as in the
earlier unit runs. They were shorts, spacing and end-of-line violations against VDD and
VSS, and shorts between neighbouring pins that took the one M5 track over the column. How
many a macro got followed where its pin column fell on the 48 nm grid of M5 tracks. With
the same 2 um halo and the platform's power grid, the keepout below removed them all.

`macro_pin_keepout.tcl` puts a routing obstruction on M5 over the pin column of every
macro, from 50 nm outside the pin edge to 200 nm inside the macro. Supply stripes that
cross it are cut out of it with the 72 nm of wide metal around them. The router then
reaches each pin along its own M4 track from outside the macro, and the wire ends within
the pin. The halo stays at the platform's 2 um, and the macros keep the places and
orientations of the macro placer.

| Unit | Register files | DRC before | DRC with the keepout |
|---|---|---|---|
| `bf_decoder` (now `bf_control`) | 8 of 128 x 64 | 468 | 0 |
| `ms_datapath` (now `ms_pass`) | 28 of 128 x 64, 39 of 32 x 46 | 1,439 at 30% core use, nets unrouted | 0 at 40% and at 45% |
| `ms_cnu` | 16 of 128 x 64 | 2,205 | 0 |

The counts are the router's DRC violations at the end of `make pnr-<unit>`, on the
partition of that time, in which the register files of `bf_control` and `ms_pass` lay in
their parents' units. The layouts under the overlapping budget (*Earlier layouts*) were
routed with earlier forms of the keepout, which overlapped the stripes or came closer to
them than metal spacing.

### Results

The thirteen units were laid out by two calls of `make pnr`, with the settings of
`syn/pnr/`, while other jobs shared the 8-core machine:

- all thirteen units on commit 90bfcad (`PNR_JOBS=2`, `PNR_CORES=3`),
- `axi_mgr` and `encoder` again on commit 0e37551 (`PNR_JOBS=2`, `PNR_CORES=4`), whose RTL
  is that of the tree.

Between the two commits only `dgn_axi_wr`, a constant of `dgn_pkg` that only `dgn_axi_wr`
reads, and comments of `dgn_axi_mgr` and `dgn_encoder` changed, so the other eleven units
have the same RTL in both. `make pnr-equiv` proved all thirteen against the RTL of
0e37551. Every unit meets every criterion. The table comes from `scripts/pnr_table.py`
over the reports of those calls, with the rows of `axi_mgr` and `encoder` from the second:

| Unit | Cells | Macros | Core um2 | Cell area um2 | Util % | WNS WC ps | TNS WC ps | Hold BC ps | WNS BC ps | Hold WC ps | Reference WC/BC ps | Clock BC-WC ps | DRC | Unrouted | Opens | Time s | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| ms_cnu | 477,109 | 16 | 131,212 | 70,691 | 54 | 198.9 | 0.0 | 19.3 | 719.3 | 27.1 | 636/361 | 160-663 | 0 | 0 | 0 | 1161 | met |
| bf_core | 404,448 | 0 | 83,198 | 46,305 | 56 | 88.5 | 0.0 | 13.4 | 335.6 | 59.7 | 378/217 | 207-388 | 0 | 0 | 0 | 1574 | met |
| ms_pass | 86,019 | 67 | 44,500 | 21,960 | 49 | 33.5 | 0.0 | 8.9 | 263.9 | 18.8 | 522/280 | 136-532 | 0 | 0 | 0 | 401 | met |
| bf_control | 57,716 | 8 | 19,282 | 10,475 | 54 | 47.8 | 0.0 | 13.5 | 153.3 | 54.4 | 342/179 | 85-347 | 0 | 0 | 0 | 284 | met |
| bf_flip_plane | 219,755 | 0 | 60,183 | 32,332 | 54 | 316.9 | 0.0 | 19.4 | 666.9 | 61.2 | 332/184 | 174-339 | 0 | 0 | 0 | 748 | met |
| axi_mgr | 99,484 | 0 | 25,756 | 14,119 | 55 | 162.6 | 0.0 | 11.3 | 314.6 | 56.9 | 234/131 | 120-238 | 0 | 0 | 0 | 192 | met |
| ms_seq | 53,165 | 0 | 14,710 | 7,709 | 52 | 206.2 | 0.0 | 13.5 | 334.8 | 63.5 | 194/106 | 101-196 | 0 | 0 | 0 | 214 | met |
| ms_shell | 49,419 | 0 | 9,888 | 5,579 | 56 | 48.0 | 0.0 | 8.7 | 152.7 | 41.8 | 149/82 | 75-152 | 0 | 0 | 0 | 197 | met |
| code_table | 54,129 | 16 | 18,101 | 9,566 | 53 | 5.8 | 0.0 | 9.6 | 131.2 | 68.4 | 328/161 | 78-331 | 0 | 0 | 0 | 194 | met |
| encoder | 52,839 | 0 | 13,310 | 7,160 | 54 | 38.0 | 0.0 | 16.1 | 149.5 | 75.6 | 166/94 | 89-174 | 0 | 0 | 0 | 145 | met |
| job_engine | 27,277 | 16 | 9,622 | 5,267 | 55 | 17.4 | 0.0 | 12.3 | 133.8 | 58.5 | 275/143 | 70-283 | 0 | 0 | 0 | 108 | met |
| result_writer | 16,463 | 0 | 4,067 | 2,293 | 56 | 81.2 | 0.0 | 9.3 | 170.5 | 49.7 | 136/73 | 69-138 | 0 | 0 | 0 | 72 | met |
| regs | 3,271 | 0 | 625 | 420 | 67 | 247.8 | 0.0 | 9.9 | 358.7 | 51.2 | 84/43 | 41-84 | 0 | 0 | 0 | 51 | met |

Total: 1,601,094 cells, 233,876 um2 of cells and macros, 5,341 s

Times are synthesis and layout of each unit, while simulations shared the machine with
the two slots of the first call. `make pnr-wiring` found
that the four parents only wire their children, and `make pnr-budget` passed on the
netlists of these calls (19,009 crossing bits between 54 pairs of units, no violation, both
planted removals caught).
No ECO or metal change was made to any layout, so the tree holds no such scripts or
patches.

The earlier layouts below are kept for reference.

The last call of all thirteen units before XOR jobs is below. Its table comes from `scripts/pnr_table.py` over one call of `make pnr` (`PNR_JOBS=2`,
`PNR_CORES=4`) on the RTL and settings of that time, after the route. Cells and area are those
of the routed unit, with its buffers, clock tree and tie cells and without taps and
fillers. Reference is the clock arrival at the unit's reference register after its clock
port, the latest at WC and the earliest at BC, and clock is the range over all its register
clock pins, from the earliest at BC to the latest at WC. Time is synthesis and layout of
the unit in seconds, on four cores, while a CI run shared the 8-core machine.

| Unit | Cells | Macros | Core um2 | Cell area um2 | Util % | WNS WC ps | TNS WC ps | Hold BC ps | WNS BC ps | Hold WC ps | Reference WC/BC ps | Clock BC-WC ps | DRC | Unrouted | Opens | Time s | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| ms_cnu | 479,019 | 16 | 131,760 | 71,462 | 54 | 214.6 | 0.0 | 21.9 | 703.4 | 39.9 | 643/370 | 166-655 | 0 | 0 | 0 | 663 | met |
| bf_core | 404,448 | 0 | 83,198 | 46,305 | 56 | 88.5 | 0.0 | 13.4 | 335.6 | 59.7 | 378/217 | 207-388 | 0 | 0 | 0 | 833 | met |
| ms_pass | 79,511 | 67 | 42,507 | 21,185 | 50 | 47.1 | 0.0 | 8.0 | 291.9 | 36.5 | 533/285 | 138-537 | 0 | 0 | 0 | 152 | met |
| bf_control | 57,813 | 8 | 19,282 | 10,474 | 54 | 52.1 | 0.0 | 11.5 | 155.5 | 41.7 | 335/177 | 85-347 | 0 | 0 | 0 | 106 | met |
| bf_flip_plane | 219,755 | 0 | 60,183 | 32,332 | 54 | 316.9 | 0.0 | 19.4 | 666.9 | 61.2 | 332/184 | 174-339 | 0 | 0 | 0 | 329 | met |
| axi_mgr | 101,134 | 0 | 26,349 | 14,400 | 55 | 177.8 | 0.0 | 6.8 | 318.4 | 45.5 | 237/132 | 121-242 | 0 | 0 | 0 | 197 | met |
| ms_seq | 52,913 | 0 | 14,664 | 7,677 | 52 | 216.1 | 0.0 | 4.5 | 338.0 | 46.8 | 197/107 | 100-200 | 0 | 0 | 0 | 106 | met |
| ms_shell | 48,822 | 0 | 9,680 | 5,525 | 57 | 47.0 | 0.0 | 8.7 | 152.7 | 56.4 | 147/80 | 76-149 | 0 | 0 | 0 | 107 | met |
| code_table | 54,129 | 16 | 18,101 | 9,566 | 53 | 5.8 | 0.0 | 9.6 | 131.2 | 68.4 | 328/161 | 78-331 | 0 | 0 | 0 | 141 | met |
| encoder | 52,690 | 0 | 13,001 | 6,983 | 54 | 46.9 | 0.0 | 13.8 | 151.6 | 63.9 | 189/103 | 98-190 | 0 | 0 | 0 | 158 | met |
| job_engine | 27,162 | 16 | 9,532 | 5,252 | 55 | 16.0 | 0.0 | 8.3 | 134.0 | 43.0 | 253/132 | 66-263 | 0 | 0 | 0 | 101 | met |
| result_writer | 16,467 | 0 | 3,975 | 2,272 | 57 | 50.9 | 0.0 | 9.0 | 154.5 | 58.0 | 125/65 | 64-128 | 0 | 0 | 0 | 68 | met |
| regs | 3,132 | 0 | 608 | 403 | 66 | 252.0 | 0.0 | 9.1 | 359.5 | 46.2 | 84/43 | 41-86 | 0 | 0 | 0 | 42 | met |

Total: 1,596,995 cells, 233,836 um2 of cells and macros, 3003 s

`make pnr` passes: every one of the thirteen units meets every criterion, with every net
routed, no router DRC violation, and no negative setup or hold slack at WC or at BC. The
call took 1,510 s from start to end. It synthesized the units two at a time, then laid
out `ms_cnu` and `bf_core` side by side and the other eleven units one after another in
the two slots as they freed. The router of every unit ended its first call with no
violation, so the further router calls of `route_again.tcl` did not run. The call also had
a hook that would have run the router's own finishing step on violations left after them.
It never acted, and it has since been removed, so the call ran exactly the commands of the
current settings. The times of the rows add up to more than the call because of the two
slots.

The thirteen units take 432,840 um2 of core and 233,836 um2 of routed cell area, macros
included. `make synth` gives 210,824 um2 of cell area for the whole block, and the units'
own syntheses in `make pnr` add up to 212,987 um2 (*Partition*). The rows of `ms_cnu`,
`bf_flip_plane`, `axi_mgr`, `ms_seq`, `code_table`, `encoder`, `job_engine` and `regs`
equal those of their layouts before the parents were made to only wire, because their RTL
and settings did not change. `bf_control`, `ms_pass`, `ms_shell` and `result_writer` are
new layouts of moved or changed logic, and `bf_core` is run 8 below.

#### The flipping core

`bf_core` closed on its seventh layout under the budget counted from reference registers,
and the eighth is the current one. Run 7 was part of an earlier call of `make pnr` on the
RTL of its time, in which all thirteen units met every criterion (2,393 s), and run 8 is
part of the call above. The first six ended short:

| Run | Settings | After global routing, WC | Detailed routing | End |
|---|---|---|---|---|
| 1 | 50% core use, write word of the flip plane valid by 950 | -98.5 ps at `fp_wr_flips_o` | 3,558 violations when stopped | stopped |
| 2 | 50%, write word valid by 1,400 and taken at 1,650 | -3.4 ps | 4,453 violations after 3 iterations | stopped |
| 3 | 40% core use | -168.8 ps at `ct_bf_circs_i` into the flips of the lanes | 4,104 violations after 10 iterations | stopped |
| 4 | 50%, as run 2, one call of the router | -3.4 ps | 105 violations after 23 iterations, when the count stopped falling | ended, no timing report |
| 5 | 50%, as run 4, with further router calls | -3.4 ps | 12 violations after three calls (105, 12, 12) | ended, no timing report |
| 6 | 50%, placement density 0.52 instead of 0.60 | -20.3 ps | 1,737 violations after 15 iterations | stopped |
| 7 | 50%, as run 4, weight count with the set moving down a row a cycle (below) | +11.8 ps | 0 violations after one call | met, +90.1 ps at WC, hold +3.5 ps at BC |
| 8 | 50%, as run 4, weight count through the row select of lane 0 (below) | +11.9 ps | 0 violations after one call | met, +88.5 ps at WC, hold +13.4 ps at BC |

The twelve violations of run 5 were eight shorts, two end-of-line keepouts, one end-of-line
spacing and one cut spacing, all on one vertical line at x = 142.5 to 143.2 um, the middle
of the core, between y = 130 and 182 um. To find what narrowed the routing there, we laid
the core out again to global routing on the RTL and settings of run 4 and read the
database along that line:

- No pin lies near it. The 4,958 pins sit on the four die edges, 47 to 241 um along each,
  at one-track spacing, and 4,096 of them are the read and write words of the flip plane.
  The clock pin is at x = 140.8 um on the top edge and the root buffer of the clock tree at
  (138.1, 211.1) um, so the wider clock wires end above the line.
- The line is a pair of M5 power stripes, VSS at x = 142.69 to 142.81 um and VDD at 142.88
  to 143.00 um, the pair of the platform's grid (one every 5.4 um) nearest the middle of
  the core. About 3,300 via shapes tie it to the M2 rails in every row, 0.54 um apart, and
  block M3 and M4 beside it.
- The middle of the core was short of tracks all round. Global routing ended with 348,096
  tracks of overflow, M4 at 94.9% and M6 at 97.3% of their capacity, and the horizontal
  layers worst, while the cells filled only about 30% of the rows in the middle against
  80% next to the pins. The lanes' flip registers sit in clusters of 2 to 45 um next to
  the pins of their flip-plane words, and the syndrome bits are spread over the whole
  core by quarters of the row (about 100 um either way), so every lane reads across the
  middle.
- 2,656 nets had a route guide across the strip, nearly all of them horizontal. Traced to
  their nearest registers, 866 led into the weight count or the zero test of the syndrome
  (787 into the weight count's row select, 136 of them into that select alone), 663 into
  the syndrome sets (the lanes' and the loader's updates), 327 into the lanes' flips and
  271 came from the circulant inputs.
  The weight count selected one of 20 rows by a counter, a select of all 5,120 bits whose
  256 row registers were placed around the middle (x = 166 +- 48, y = 135 +- 51 um) to meet
  the popcount, and its own nets were 5% of the core's wiring.

So the narrowing is no single object. It is the most crowded spot of the core, where the
stripe pair and its vias take the last tracks, and the weight count's select drew bits
from the whole core into it. Run 7 took the select away: the count read row 0 alone while
the set moved down a row a cycle through the core's update path. The estimate of global
placement at its most crowded 5% fell from 1.243 to 1.174 of the horizontal capacity,
global routing ended with 213,913 tracks of overflow instead of 348,096 (M4 92.7%, M6
94.3%), and the router ended its first call with no violation. That count cost about
990 um2 of logic, an XOR and a wider update select on every syndrome bit. Run 8 has the
current form (*Dungun-LDPC microarchitecture*, *Stop rule*): lane 0, which is idle during
the count, is given the rows of the counted row's block with zero shifts, and the count
takes the row from the lane's views. It needs no select of its own and no change of the
set, and `bf_core` synthesizes to 41,646 um2 against 41,935 um2 with the old select and
42,539 um2 in run 7. With it, global placement put its most crowded 5% at 1.067 of the horizontal
capacity, and global routing ended with 24,305 tracks of overflow (M4 75.6%, M6 77.4%) and
5.80 m of wire, against 348,096 tracks and 7.45 m before run 7 and 213,913 tracks and
7.08 m in run 7. Neither form changes a result or a cycle. In both runs the router ended its first call
with no violation, so the further calls of `route_again.tcl` had nothing to do.

We also tried a core 1.12 times taller than wide, on the RTL of run 4, to global routing.
It lowered the horizontal layers (M4 91.5%, M6 93.6%) but raised the vertical ones, and
the overflow grew to 377,804 tracks, so the core stays square. A power grid with M5 pairs
10.8 um apart and clear of the middle was started as a further step and stopped once run 7
had met, so the core keeps the platform's grid.

### Earlier layouts

The layouts below used the partition of their time, in which `bf_decoder`, `ms_decoder`,
`ms_datapath` and `top` were units that held logic beside their children, laid out with
the children as black boxes. Their logic is now in `bf_control`, `ms_shell`, `ms_pass` and
`result_writer`.

#### Under this budget

An earlier call of `make pnr` on this budget, with the special budgets before the last
three changes, ran three units at a time on three cores each. Eleven of the thirteen units
that ended in it met every criterion. The units below were laid out again after the
changes that their results led to, and those changes are in the current settings:

| Unit | First run | Change | Second run |
|---|---|---|---|
| `ms_datapath` | -12.3 ps WC | The memory word passes the shell by 1,650 instead of 1,750 ps, because the register files of the datapath see the clock about 270 ps before its flops, and the shell had 250 ps to spare | met, +31.4 ps |
| `ms_decoder` | met, +35.0 ps | The same budget | -1.8 ps hold at BC after the route, then met (+39.1 ps) with a 10 ps hold margin for the repairs (`HOLD_SLACK_MARGIN`), a third run |
| `top` | -18.7 ps WC | The glue gate gets 150 ps instead of 100 ps | met, +23.9 ps |
| `result_writer` | met, +58.6 ps | Its statistics valid arrives 50 ps later, into a register | met, +84.4 ps |
| `bf_flip_plane` | met, +314.2 ps | The write word of the flip plane is valid by 1,400 instead of 950 ps, 920 ps of slack on those inputs in its first layout | met, +316.9 ps |

Against the overlapping budget (*Under the overlapping budget*), the reference registers
remove most hold padding on the same RTL: `ms_datapath` fell from 126,152 to 83,376 cells
and `ms_cnu` from 583,302 to 479,019, and `ms_cnu` now meets setup with 214.6 ps to spare.
`bf_decoder` fell from 211,236 to 58,732 cells, but it also gave its syndrome sets to
`bf_core` in between. The clock and reference columns show that some trees clock a few
register pins well before the reference. At BC the earliest lie up to 204 ps before it
(`ms_cnu`), and 143 ps in `ms_datapath`. In the earlier layout of `ms_datapath` these were
the register files, at 306 to 327 ps at WC against 580 to 587 ps for the flops after the
clock tree step, so a port path into a register file gets about 270 ps less than its
share. The memory word of `ms_datapath` is the one that needed more. We have not looked at
which pins they are in the other units.

#### Under the overlapping budget

The rows below were laid out under the first port budget, in which outputs left by 60%
of the period and inputs arrived at 40%, with minimum delays of 5% on both sides. They
show what the pin keepout and the hold repair do. The table comes from `scripts/pnr_table.py` after the route. Cells and area are those of
the routed unit, with its buffers, clock tree and tie cells and without taps and fillers.
Time is synthesis and layout of the unit in seconds, on 4 of 8 cores that other jobs
shared (`bf_decoder` on 2). `code_table` and `ms_decoder` were laid out again on the current RTL, after the
bounded read port of the code table and the split of the min-sum shell into its passes.
`bf_decoder`, `ms_datapath` and `ms_cnu` ran with the pin keepout, `bf_decoder` and
`ms_cnu` with its first form, which did not yet cut the supply stripes out. `bf_decoder`
was laid out on the RTL in which the syndrome sets still sit in the decoder.

| Unit | Cells | Macros | Core um2 | Cell area um2 | Util % | WNS WC ps | TNS WC ps | Hold BC ps | DRC | Unrouted | Opens | Time s | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| bf_core | 347,256 | 0 | 65,322 | 39,766 | 61 | -114.6 | -234990.0 | 30.1 | 0 | 0 | 0 | 2043 | miss |
| bf_flip_plane | 225,280 | 0 | 60,156 | 32,874 | 55 | 227.3 | 0.0 | 43.9 | 0 | 0 | 0 | 480 | met |
| bf_decoder | 211,236 | 8 | 39,543 | 27,929 | 71 | 13.3 | 0.0 | 40.5 | 0 | 0 | 0 | 4378 | met |
| ms_cnu | 583,302 | 16 | 131,760 | 79,945 | 61 | -50.2 | -3622.7 | 34.6 | 0 | 0 | 0 | 6167 | miss |
| ms_datapath | 126,152 | 67 | 42,174 | 25,511 | 60 | 430.0 | 0.0 | 23.1 | 0 | 0 | 0 | 1506 | met |
| ms_seq | 53,454 | 0 | 14,657 | 7,723 | 53 | 990.0 | 0.0 | 33.6 | 0 | 0 | 0 | 140 | met |
| ms_decoder | 49,514 | 0 | 9,996 | 5,550 | 56 | 56.6 | 0.0 | 11.6 | 0 | 0 | 0 | 102 | met |
| axi_mgr | 105,052 | 0 | 26,534 | 14,740 | 56 | 676.5 | 0.0 | 34.8 | 0 | 0 | 0 | 230 | met |
| code_table | 54,160 | 16 | 17,833 | 9,507 | 53 | 297.0 | 0.0 | 34.2 | 0 | 0 | 0 | 126 | met |
| encoder | 50,500 | 0 | 13,498 | 7,238 | 54 | 196.1 | 0.0 | 30.0 | 0 | 0 | 0 | 197 | met |
| job_engine | 26,539 | 16 | 9,203 | 5,129 | 56 | 302.8 | 0.0 | 18.3 | 0 | 0 | 0 | 109 | met |
| result_writer | 13,618 | 0 | 3,439 | 1,907 | 55 | 337.8 | 0.0 | 7.0 | 0 | 0 | 0 | 73 | met |
| regs | 3,573 | 0 | 609 | 441 | 72 | 540.0 | 0.0 | 10.6 | 0 | 0 | 0 | 184 | met |
| top | 4 | 0 | 665 | 7 | 1 | 402.5 | 0.0 | 43.5 | 0 | 0 | 0 | 229 | met |

`bf_core` misses setup by 114.6 ps at WC. The failing endpoints are its syndrome update
ports (`syn_update_o`), reached from the lane registers through the rotate-back and the
eight-lane XOR. In the whole block that path ends at the syndrome register in the same
cycle, so the core's 60% of the period is not enough for it, and a register stage there
would add a word to the lag of the decision rule. Its first run was stopped after the
clock tree at 38 ps short, and the second gave the row above.

`ms_cnu` routes without a DRC violation and meets hold, but misses setup by 50.2 ps at WC
on 118 endpoints. All of them are row-state registers (`min1_q`, `min2_q`, `acc_min1_q`,
`acc_min2_q`) reached from the update inputs (`upd_q_i`). After global routing the worst
end was 12.1 ps short at the message outputs (`wr_mag_o`), and the routed wires took the
rest from the row-state paths. A second run at 55% core use, with a 50 ps setup margin for
the repairs after the clock tree and global routing and the second hold repair below,
added 149,429 hold buffers against 105,540 and ended 165.9 ps short on 645 endpoints,
mostly the message outputs (`old_mag_o`, `wr_mag_o`), in a core of 119,738 um2 (1,818 s,
with the machine less loaded). The row is the first run, at 50%, and the settings are back
to it.

Hold decides much of the cell count of the three units with 128 x 64 register files. Inputs are
timed to arrive 5% of the period after the edge at the clock port, while the clock trees
reach the registers and register files 207 to 470 ps (`bf_decoder`), 269 to 558 ps
(`ms_datapath`) and 302 to 665 ps (`ms_cnu`) after it, so hold repair pads every input
path by the difference. Where an input net feeds both short and long paths, part of the
padding sits on the shared wire and delays the long path as well, which is what the
failing paths of `ms_cnu` carry. Hold repair also stops at a buffer count of 20% of the
instances. The first `ms_datapath` run, at 40% core use, stopped there after the clock
tree and again after global routing, and its routed layout missed hold by 49.3 ps at BC on
2,360 endpoints, mostly write data pins of the register files. A second hold repair after
the clock tree, with a cap of 60%, was added for every unit then, and is now part of
`clock_reference.tcl`.
In its second run, at 45%, the three repairs added 50,813 hold buffers, 40% of its routed
cells, and hold met. `bf_decoder` met hold without the script (62,758 hold buffers), and in
`ms_cnu` the extra padding cost setup.

Both shares of the port budget are timed against an ideal clock at the port, so a unit
with a deep clock tree pays its whole insertion delay in hold padding on its inputs. A
budget that counts the insertion delay of the driving unit would remove most of that
padding, and with it the setup loss of `ms_cnu`. Splitting `dgn_ms_cnu` into lane slices
would shorten its clock tree as well.

The fourteen units in the table add up to 258,267 um2 of routed cell area, macros
included, and 435,389 um2 of core (`make synth` gives 211,458 um2 of cell area for the
current RTL). By synthesis in `make pnr`, all fourteen units gave
213,988 um2 against 210,676 um2 for the whole block by `make synth` on the same RTL. The
three units with 128 x 64 register files grew by 29,646 um2
from synthesis to the route, mostly in hold buffers. The units ran as separate make
targets, two or three at a time, while other jobs loaded the machine (load 10 to 30 on 8
cores), and `bf_decoder` had 2 cores. Their rows add up to 15,964 s.

#### Under the port-referenced additive budget

Before the reference registers, the same shares counted from the edge at each unit's
clock port. `make pnr` was started once under that budget and stopped after the clock
tree step of the four largest units, so no unit was routed under it. A unit's own clock
insertion then lay inside both of its shares, and the units with 128 x 64 register files, whose
trees reach the registers 200 to 670 ps after the port, lost it twice. `ms_datapath` had
-434.1 ps at `app_rdata_o` and its hold repair stopped at the buffer cap after 62,469
buffers with -236.9 ps left, `bf_decoder` had -97.9 ps of setup, and `ms_cnu` found
96,971 endpoints short of hold. `bf_core` had -200.9 ps at `syn_set_o`, because synthesis
had joined the port's copy of the set register with the copy behind the wide select of
the sets. That copy is now kept apart (design review, row 47).

## Gate-level runs and equivalence

Two targets outside CI check the netlists against the RTL. Each exits non-zero on any
failure. The tools behind them are listed in `tools/README.rst`.

`make gate-sim` takes the netlist of `make synth` (it refuses one older than the RTL) and
runs it in the simulator in four states, every flop starting at X, with the ASAP7 cell
models of the kit in `$(FLOW_HOME)` and the register file models of `rtl/macros/sim`:

- Reset from X (`dv/gate/tb_reset_x.sv`). With the APB and AXI ports idle, the reset is
  asserted for 8 cycles and released between clock edges. The test fails if `pready_o`,
  `pslverr_o`, `irq_o` or an AXI valid or ready is unknown or high in reset, or unknown at
  a clock edge or a change in the 64 cycles after. The target then runs the same test on a
  copy of the netlist in which the flop behind `irq_o` has no reset
  (`scripts/netlist_drop_reset.py`), and fails unless the test fails there on `irq_o`.
- The top-level test `test_gate_mix` on seeds 1 and 2, with `GATE_LEVEL` defined, which
  leaves out the code table port reader of `test_ct_ram` because it forces nets inside the
  RTL hierarchy. The test loads slot 1 and runs an encode, a bit-flipping decode and a
  min-sum decode of a 512 B sector (hard min-sum) and of a 4 KiB + 64 B sector (soft
  min-sum from five reads), an XOR job with CHECK set over four 4 KiB + 64 B sources, one
  of them placed across a 4 KiB page at a point drawn from the seed, and a five-read
  estimate, each checked against the C model as in RTL simulation. After them it runs the
  `w16` frame of `make pp-cases` alone with the post-processor, which must rescue it from a
  list of 16 checks. The same test runs at RTL in `make test`.

`make pnr-equiv` reads the layout status file (`PNR_STATUS`), which names for each routed
unit its top module, its synthesized netlist, the stages folder of that synthesis and the
routed netlist. The equivalence checker proves each routed netlist equal to the RTL of its
top, with the register file macros compared at their pins as black boxes. A routed netlist
whose ports differ from those of the synthesized one fails before the check. Only a proof
counts as a pass. A
difference, an undecided proof, a spent time budget (one hour a unit by default,
`PNR_EQUIV_BUDGET`) or a missing file fails the unit. The target then checks a copy of the
smallest proved unit with one AND2 cell turned into an OR2 and fails unless the checker
finds the difference. `build/pnr-equiv/summary.txt` lists every unit.

| Check | Target | Result | Run time |
|---|---|---|---|
| Reset from X, netlist of `make synth` (1.37 million cells) | `make gate-sim` | every control output low in reset and known for 64 cycles after, all 8 unknown before reset | 7 s |
| Reset from X, copy with the reset of the `irq_o` flop removed | `make gate-sim` | fails, `irq_o` unknown in reset | 5 s |
| `test_gate_mix` on the netlist, seed 1 | `make gate-sim` | passes, 9 jobs checked against the model (8 `OK`, one of them the post-processed rescue of `w16`, and 1 `ESTIMATED`), 15,096 cycles | 102 s |
| `test_gate_mix` on the netlist, seed 2 | `make gate-sim` | passes, 9 jobs as on seed 1, 14,554 cycles | 108 s |

These figures come from a run on the netlist of the RTL of 0e37551 by `make synth`, while
an equivalence run and a synthesis shared the 8-core machine.

The thirteen units of *Layout*, *Results* were proved against the RTL of 0e37551 by one
call of `make pnr-equiv` on three threads, over the status file of both calls of `make
pnr`, in which the later layouts of `axi_mgr` and `encoder` count, and the checker found
the planted change in a copy of `regs`. Times are those of
`build/pnr-equiv/summary.txt`.

| Unit | Top | Result | Time |
|---|---|---|---|
| ms_cnu | `dgn_ms_cnu` | proved | 243 s |
| bf_core | `dgn_bf_core` | proved (reference findings: x) | 376 s |
| ms_pass | `dgn_ms_pass` | proved | 30 s |
| ms_seq | `dgn_layer_seq` | proved (reference findings: x) | 22 s |
| ms_shell | `dgn_ms_shell` | proved (reference findings: x) | 23 s |
| bf_flip_plane | `dgn_bf_flip_plane` | proved | 70 s |
| code_table | `dgn_code_table` | proved | 17 s |
| encoder | `dgn_encoder` | proved (reference findings: x) | 40 s |
| result_writer | `dgn_result_writer` | proved (reference findings: x) | 18 s |
| axi_mgr | `dgn_axi_mgr` | proved | 40 s |
| regs | `dgn_regs` | proved | 3 s |
| bf_control | `dgn_bf_control` | proved (reference findings: x) | 28 s |
| job_engine | `dgn_job_engine` | proved | 14 s |
| planted change in a copy of regs | `dgn_regs` | caught, exit 1 | 12 s |

The references of `dgn_bf_core`, `dgn_bf_control`, `dgn_layer_seq`, `dgn_ms_shell`,
`dgn_encoder` and `dgn_result_writer` hold an unknown constant (x). Their proofs keep such
an x free, so the netlist had to agree whatever value it takes.

## Known issues

Every test of `make test` passes.

Features not built yet, weaknesses and open checks:

- The later work of the requirements other than the read-threshold estimate, XOR parity
  recovery and the error-floor post-processor is not built: two sectors interleaved in the
  min-sum pipeline and an 8 KiB codeword. The default matrices and the model's encoder,
  bit-flipping decoder and estimate take the 8 KiB codes, while no engine of the RTL does
  and the min-sum model stops on them.
- The post-processor rescued no more failed stages in the model than the same number of
  further plain iterations, neither at the points of `make pp-track` nor on the error-floor
  frames of `make pp-floor` (*Post-processor*). On soft frames with the smallest failure
  sets the control rescued all 39 post-processed stages and the rule 8, and on parity-chain
  frames neither rescued any. The feature stays as specified, and it has not been shown to
  gain over a larger `MS_ITER_CAP`.
- The minima limit keeps the min-sum pass from clipping only where a column's channel
  value and messages stay within +-63: at `MS_OFFSET` 2 with channel values of up to 11.
  The shortened bits of the partial column start at +63 and still clip, so four later
  messages of -13 could decide a known zero as 1 (`doc/design_review.rst`, row 62).
  Pinning the shortened lanes at +63 in the write-back is not done. At `MS_OFFSET` 13 to
  15 the messages are at most 2, 1 and 0.
- The minima limit does not open gain 4 of the gain and offset window. There `limit15`
  fails at least 75% of the frames at 4.052 dB at every offset, where the saturation-aware
  `hold` reached 1% at offset 4 (*Min-sum saturation*). A limit and `hold` together were
  not measured to the end.
- The min-sum unit test's case of the release bound at `PP_CTRL.CAP` 63 on the rate-0.867
  code searched random frames at raw BER 0.007 for a re-decode that fails at its cap. With
  the minima limit it found none in four times 15,000 tries on seed 1 in Verilator, so the
  case now decodes a parity chain, which the stage leaves at one check and the re-decode
  fails to clear in all 63 iterations. No random frame of that kind is in the test.
- No random frame gives a list whose checks all lie in one row, because every information
  column has an edge in each row group, so the frame of `test_pp_one_row` is built from
  parity chains (*Post-processor*). The post-processor does not rescue it, and the
  re-decode fails with 16 unsatisfied checks (`make pp-cases`). The erase weakens only the
  bits on the checks of row m, which hold the flipped p0 bit of each chain but only 2 of
  the 240 flipped bits of p1 to p15.
- No frame converges to a wrong codeword after the post-processor in 20,000 seeds
  (`make pp-cases`), so `test_pp_fail` checks no post-processed `CRC_MISMATCH`, and the
  testbench has no cover point for one. The min-sum unit test has one, from a wrong CRC in
  the descriptor.
- `test_pp_errors` places its abort in the erase pass by the bus, four cycles after the
  re-read's last beat, and cannot show from the bus alone that it met the erase pass and
  not the end of the input pass. The min-sum unit test aborts in each phase by the
  engine's own state.
- The frame of `test_pp_bound` runs all 63 iterations of its re-decode only because it
  sets `MS_OFFSET` to 15, which zeroes every message. With the working offset no such frame
  was found in 4,000 seeds at rate 0.867.
- The layout is checked unit by unit. The rules for assembling the units (the clock at
  every unit's reference register within 50 ps at WC and at BC, wires between units
  within 200 ps, and the block's own ports counted from the references) are not checked
  by any layout of the whole block (*Port budget*).
- Some clock trees clock a few register pins well before the unit's reference, up to
  201 ps at BC in `ms_cnu`. In `ms_pass` these are its register files, about 270 ps
  before its flops at WC, so a port path into them has that much less than its share.
  The budget of the memory word was split for it.
- `ms_cnu` (479,019 routed cells) and `bf_core` (404,448) stay above the size we aim at
  for one layout. A split into lane slices is not done for either.
- The 40-load gate behind the shell's read enable and address of the APP memory
  (`app_re_o`, `app_raddr_o`, driving the read enables of the 39 tail register files and
  the read-region register) is left to the layout's buffering. The XOR output reader's
  registered column compare (`out_left_q`) shortened the logic ahead of it, and `ms_shell`
  meets its layout with +48.0 ps at WC.
- `syn/pnr/unit.sdc` still budgets the `rd_beat_ready_o` output of `job_engine` as a
  feedthrough (valid by 950 ps), although it now leaves from flops at 757 ps. The budget is
  looser than the unit needs and was kept so that `job_engine` and `axi_mgr` were laid out
  under the constraints that `make pnr-budget` checked.
- The fast path keeps its cycles beside min-sum jobs only as far as the AXI arbitration
  foresees its needs. A min-sum burst issued just before the fast path needs a channel
  again can still delay it, by at most two min-sum read bursts or one write burst: after a
  sector that is aborted or has a read error (its plane frees at dispatch without a
  write), after a failed decode or an estimate image whose last pass is shorter than
  those bursts take on R, when a fast-path write starts while a min-sum write burst is on
  W, or with a memory that returns bursts out of order. A read burst can hold R for more
  cycles than its 16 beats while the min-sum reader stalls its beats. The in-order case at
  a fixed latency costs no cycle with soft jobs, XOR jobs or a post-processing job beside
  the sectors. Seed 2 of `make sim-top_throughput_soft` lost 4 cycles of 13,888 before the
  lookahead covered the last pass. A trace of that run showed a min-sum burst issued 10
  cycles before a sector failed at its cap of 20 iterations, whose beats held R until the
  next sector's first beats, which came 11 cycles late.
  Under random backpressure a 64-source 4 KiB + 64 B XOR job, which reads without a break,
  takes the fast path from 5.39 to 4.89 GB/s on seed 1 (5.38 to 4.94 on seed 2), still
  above the 3.0 GB/s target (`make test-top_throughput`, `make test-top_throughput_soft`).
- The storage count is 767,077 bits, 923 under the limit, so no store can move from
  flops into macros without another store giving room. The four AXI write buffers would
  save about 760 um2 each in 32 x 46 register files but count 5,696 bits more.
- The min-sum decoder performs within 0.25 dB of BP only with LLR entries chosen at about
  one APP unit per unit of LLR and `MS_OFFSET` = 2 (`make ms-sweep`). With the entries
  chosen at the 8 units per LLR of the table formulas it fails at least 199 of 200 frames
  at both points and every offset.
- With 256 punctured bits, bit flipping at raw BER 1e-3 converges on 83 of 100 frames of
  the rate-0.890 code (`make test-model MODEL_FRAMES=100`). Such jobs escalate to min-sum when their LAST
  stage allows it.
- The rate-0.915 default matrix keeps 135 six-cycles in its base graph; the other two
  have none.
- While sectors stream in at full rate or a min-sum view builds, a code-table window
  access can hold PREADY low for up to 37 cycles and an enable walk read can wait up to 33,
  and the data path gives up at most one table port cycle in 17 (`make formal-code_table`).
  The unit test saw at most 32 wait states (`make test-regs_ct`) and the top-level test at
  most 20 (`make test-top_ct_window_wait`), so no test has shown 37. The table itself
  reaches its part of the bound only when the next request follows a response at once,
  which the APB side cannot do (`formal/README.rst`).
- The test of the table under min-sum port reads checks directly that the loader and
  encoder never wait for the port. Its whole-run cycle comparison allows 8 cycles,
  because two runs without the reads already differ by a few cycles.
- A min-sum stage whose count pass (the second read of image 0) fails answers
  `READ_ERROR` after its output pass has written the decoded bytes. The interface
  specification says so.
- Mutant M39 (a generate condition in `dgn_ms_msg` that lets a spare row read past its
  input array) is proved equivalent for the rows the sequencer can select. Its Verilator
  model runs about 50 times slower than the unmutated one, so `make mutants` lists the
  row with its proof in place of the simulation run, and the proof
  (`make formal-m39-m41`) runs outside CI. Mutant M33 (a reset value in `dgn_ms_view`)
  is waived, because its `edges_o` differs until the first build, and it is proved equal
  from then on.
- Mutant M30 (the reset value of the core's word register) is waived. `make formal-m30`
  proves the core's control half equal to the mutant with the lanes cut out. The task
  with the lanes ran 19 minutes without an answer.
- The gate-level runs simulate the netlist before placement, without delays, and their
  job mix holds no post-processing job.
- The job engine's proof covers safety only: nothing is lost, doubled or answered without
  a job, but that every job completes is not proved. The completion writer's rule (retire
  only after the completion is queued) is assumed there and checked in simulation, and its
  ring writes and its replay after a write error are not proved.
- A job aborted while it waits in a dispatch queue, or in the cycle it escalates, is still
  handed to its unit, which is told of the abort at hand-over and answers `ABORTED`. So no
  stage is queued after an abort, which is proved, but a stage can start for an aborted
  tag.
- The layer sequencer's release bound is proved only at cap 1, MB = 4, rows of up to 3
  edges and 8 information columns, with one decode per build (`formal/README.rst`). Its
  order properties are proved at full size with rows of up to 6 edges.
- The Verilator build of the top-level testbench takes about 90 s on 8 cores.
- The encoder requests the next job's source only after the current job has read all of
  its columns, so back-to-back encodes at 80-cycle read latency take 215 cycles for 130
  input beats. Requesting earlier would park the next job's beats at the head of the
  shared read data path and hold back the fast path's loads.
- When the read latency is shorter than the parity phase (MB + 8 cycles), the encoder's
  first beats can still hold the shared read data path for that long.
- `test_enc_latency` and `test_enc_contend` measure the encoder at the ports alone, back to
  back and beside fast-path decodes. No test runs the encoder beside
  min-sum writes or completion bursts under a tail. Beside other writers the encoder's
  tail holds its third-last source beat, and with it every R beat behind it, until W has
  drained the other clients' bursts, at most four, and the backlog of W down to ten beats.
  An encode streaming at one beat a cycle keeps nine beats buffered, so one beat of another
  client during its source, such as the completion of the encode before, costs nothing,
  but each further one makes the third-last source beat wait about eight cycles. An encode
  alone reaches the gate in the first cycle its clear can be seen, with no cycle to spare.
- The back-to-back phase of `test_enc_latency` counts an encode as hit when any W beat of
  another client falls between its first and last source beats, without checking where
  that beat falls against its tail.
- An encoder burst that starts early holds W while it waits for its remaining beats. The
  encoder's assertion `StreamGaps_A` bounds those gaps to three cycles, which the three
  buffered beats cover, and the AXI manager's unit test shows W waiting only for a client
  that breaks its stream, which the encoder never does. No formal proof covers the early
  start or the tail's lock, and the tail's hold bound of 128 cycles comes from a count by
  hand, which the testbench checks in every top-level test.
- No mutant rows were drawn on the lines of the encoder's stream flag, the early start of
  its bursts, the splitter's window parameter, the encoder's tail or the PP flag of the
  min-sum response's error statuses. The tail's checks in the unit tests caught planted
  changes applied by hand to copies (the lock without its flop, no hold of the third-last
  beat, the tail flag at three source beats left, the clear without the other clients'
  beats, with a count of their bursts instead of beats, and with the earlier rule of nine
  buffered beats), but those are not rows of the table.
- The 0.25 dB check of the soft path runs only in `make soft-target`, outside CI. The
  model's check in CI (`make test-ms-model`) decodes four frames a point and checks only
  the order of the curves.
- The top-level memory model takes a burst's last W beat only after its AW. W bursts that
  finish before their AW are exercised in the AXI manager's unit test only.
- An estimate aborted after the job engine has decided to hand over its first image still
  loads all its images, because the fast path answers an estimate on its last image only.
  It completes as `ABORTED`.
- Mutant M54 (the default of the estimator's image select) is proved equivalent only for
  image indices up to 4, which the job engine guarantees and the estimator asserts
  (`make formal-m54`).
- The popcounts of the loader, the flipping core and the min-sum datapath are written
  out in each module rather than shared.
- A finished job's completion write has only a loose bound behind a fast path that
  saturates the write channel. The completion writer writes one entry at a time and each
  may wait `MS_WAIT` cycles and one encoder tail, so the interface specification (*Min-sum
  wait bound*) allows 64 (`MS_WAIT` + 4 + `ENC_TAIL_HOLD`) = 532,736 cycles from a job's
  answer, not counting cycles held by the memory or software. In `make test-top_ms_wait` the longest completion wait was 50,620
  cycles (seed 1; 50,266 on seed 2), and 17 (15) completion writes went first after
  `MS_WAIT`.
- After a read error, a bad list entry or an abort, an XOR job still reads the rest of
  the transfers it has already handed to the AXI manager: the rest of the current source
  and at most the next source or list beat, since a request cannot be withdrawn. The
  specification counts them among the reads in flight.
- The top-level check that a completing job has no read outstanding matches reads by
  address alone, so tests keep jobs that read the same buffer apart in time
  (`test_xor_stripe` runs its encodes and parity XOR one after another).
- The XOR fetch checks are proved assuming no read error on the entry's beats
  (`make formal-sq_fetch`). The list sequencing and beat routing of the min-sum engine, and
  its per-entry list check, are checked in simulation only.
- Mutant M37 (the min-sum view's MB) is killed only by the view's own assertion
  `MbSupported_A` right after reset. No check of the min-sum unit test sees it in any of
  its cases (`dv/mutants/README.rst`).
- The proof of the min-sum response cuts out the sequencer and the datapath, so the list
  pass, the re-read, the erase pass and the post-processor's release bound are checked by
  the min-sum unit test and the top-level tests only (`formal/README.rst`).
- A job aborted while it waits in the queue is announced to its unit two cycles after the
  hand-over. The min-sum engine requests no read in its first three cycles, so such a job
  reads nothing there.
