# Dungun-LDPC

Dungun-LDPC is a QC-LDPC codec for an enterprise NVMe SSD controller. It encodes and
decodes sectors of 512 B to 4 KiB with up to 64 B of metadata, using a proprietary code
family with 256-bit circulants, 130 information block columns and 12, 16 or 20 parity
block rows (rates 0.915, 0.890 and 0.867). Software submits jobs on a ring in memory and
gets completions back on another. A bit-flipping decoder serves clean reads, and a
layered min-sum decoder for hard and soft input is planned.

```
             APB4                                   AXI4 (256-bit, 40-bit address)
              |                                          |
        +-----+-----+      +------------+         +------+-----+
        | registers |<---->| job engine |<------->|    AXI     |
        |  and irq  |      |  64 tags   |  rings  |  manager   |
        +-----+-----+      +--+------+--+         +--+--+--+---+
              |               |      |               |  |  |
        +-----+------+        |      |   +---------+ |  |  |
        | code table |--------+------+-->| encoder |<+  |  |
        |  4 slots   |        |          +---------+    |  |
        +-----+------+        v                         |  |
              |        +--------------+    columns      |  |
              +------->| bit-flipping |<----------------+  |
                       |   decoder    |                    |
                       +------+-------+                    |
                              |                            |
                       +------+-------+                    |
                       | result writer|------------------->+
                       +--------------+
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
- Encoder that accumulates parity one column a cycle
- AXI4 manager with 16 read and 16 write bursts outstanding and error handling

The interface is specified in `doc/interface.rst`, the implementation is described in
`doc/architecture.rst`, and `doc/design_review.rst` lists the review findings and the
tests that cover them. Software uses `sw/dgn_regs.h` and `sw/dgn_default_codes.h`.

## Running

```
make ci
```

`make ci` runs `make coverage formal elab lint test` side by side on every core, and then
`make mutants`. Each target also runs alone. `make test` runs every test in the simulator,
and `make coverage` runs the same tests and seeds in Verilator, which measures line and
branch coverage of the RTL and its cover points.

CI runs `.ci/run`. On a clean clone with an empty home folder it took 6 min 53 s on
8 cores, and 10 min 20 s in an earlier run with other jobs on the machine. The tools behind each step, with their versions, are listed in
`tools/README.rst`. `scripts/check_reg_header.py` checks that the register header
agrees with the RTL package.

## Measured results

Each figure names the make target that measured it. Synthesis figures are before placement.

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Fast-path throughput, back-to-back 4 KiB + 64 B sectors at rate 0.890, raw BER 1e-3, 80-cycle read latency, random backpressure | at least 3.0 GB/s at 400 MHz | 5.36 and 5.43 GB/s (seeds 1 and 2, simulator), 5.39 and 5.41 GB/s (Verilator) | `make test-top_throughput` |
| Encoder parity after the last input beat | within 40 cycles | at most 26 cycles | `make test-encoder` |
| Encoder, back-to-back 4 KiB + 64 B jobs at 80-cycle read latency | | 215 cycles a job for 130 input beats (seeds 1 and 2, simulator) | `make test-encoder` |
| Worst setup slack at the ASAP7 slow corner, 2.5 ns clock | 0 or more | +264.0 ps, total negative slack 0 | `make synth` |
| Storage, flop bits plus macro capacity | at most 768,000 bits (20 per bit of the 38,400-bit rate-0.867 codeword) | 218,121 bits (108,425 flops, 8 macros of 128 x 64, 30 of 32 x 46), 5.7 bits per codeword bit | `make synth` |
| Cell area of dgn_top | least | 110,239 um2, macros included | `make synth` |
| Bit-flipping decoder against the bit-exact model | bit for bit | every job of the unit and top-level tests | `make test` |
| Soft path against floating-point BP at FER 1e-2 | within 0.25 dB | not measured, min-sum not built | |
| Precision sweep (APP 5 to 8 bits, stored minima linear against soft-bit code) | | not run, min-sum not built | |
| Mutants killed | 30, at most two waived | 29 killed, 1 waived (M30, partly proved by `make formal-m30`) | `make mutants` |
| Formal proofs of the burst splitter (window, order, nothing lost, progress), the FIFO (order, count, flags) and the job table (exclusive tags, CID read-back, busy count) | proved | all proved without a depth bound | `make formal` |
| Line and branch coverage of rtl/ | 90% each, and every cover point | 100% of lines and 99.8% of branches after 6 listed exclusions (97.6% and 99.2% before), 87 of 87 cover points | `make coverage` |

The storage and area figures cover the block as built, without the min-sum engine, whose
stores dominate the budget in `doc/architecture.rst`.

### Bit-flipping convergence

The model's self-test (`make test-model`, 40 frames a line in CI; the figures below are
from `make test-model MODEL_FRAMES=100`) decodes 4 KiB + 64 B sectors with random hard errors at raw BER 1e-3
under schedule 0 (thresholds 4, 4, then 3):

| Code | Puncturing | Converged | Mean iterations |
|---|---|---|---|
| rate 0.915 (slot 0) | none | 100 of 100 | 3.25 |
| rate 0.890 (slot 1) | none | 100 of 100 | 3.07 |
| rate 0.867 (slot 2) | none | 99 of 100 | 3.04 |
| rate 0.890 (slot 1) | 256 bits | 78 of 100 | 3.51 |

### Default code family

`scripts/gen_base_matrices.py` searched the three default matrices with a fixed seed, and
`make lint` checks the committed tables against its report. Software loads them from
`sw/dgn_default_codes.h`, because the code table has no reset image:

| Rate | M_b | m | x | Girth | 6-cycles in the base graph | Row weight |
|---|---|---|---|---|---|---|
| 0.915 | 12 | 6 | 217 | 6 | 135 | 45 to 46 |
| 0.890 | 16 | 9 | 72 | 8 or more | 0 | 34 to 35 |
| 0.867 | 20 | 10 | 149 | 8 or more | 0 | 28 to 29 |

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
fixed-point comparison, which comes with the min-sum engine.

## Known issues

Features not built yet:

- The min-sum engine, hard and soft, is not built. Decode jobs whose first stage is
  min-sum complete as uncorrectable at once, with no data access and ITERATIONS 0.
- Escalation is not built. Decode jobs that fail bit flipping complete as uncorrectable
  whatever their last stage.
- The soft combiner is not built, so images 1 to 4 and the LLR table are not used yet.
- The soft-path target (within 0.25 dB of floating-point BP) and the precision sweep wait
  for the min-sum engine and its bit-exact model.
- Tests owed by the min-sum engine: the review rows marked owed in
  `doc/design_review.rst`, the fast-path throughput with a soft job running beside it,
  and a column shared by the last block of one layer and the first of the next.

Weaknesses and open checks:

- With 256 punctured bits, bit flipping at raw BER 1e-3 converges on 78 of 100 frames of
  the rate-0.890 code (`make test-model`). The uncorrected frames are meant for min-sum,
  which is not built.
- The rate-0.915 default matrix keeps 135 six-cycles in its base graph; the other two
  have none.
- Window accesses to the code table take the lowest priority on its one read port, so
  they can wait several hundred cycles while sectors stream in at full rate.
- The test of the table under min-sum port reads compares the fast path against two runs
  without them, which already differ by a few cycles of memory timing, so it bounds the
  effect by that spread rather than proving it zero.
- Mutant M30 (the reset value of the core's word register) is waived. `make formal-m30`
  proves the core's control half equal to the mutant with the lanes cut out. The task
  with the lanes ran 19 minutes without an answer.
- The layout flow, equivalence of the netlist and gate-level simulation are not written
  yet. The timing and storage figures
  come from synthesis before placement, with the reset path set false until placement.
- The Verilator build of the top-level testbench takes about 90 s on 8 cores.
- The encoder requests the next job's source only after the current job has read all of
  its columns, so back-to-back encodes at 80-cycle read latency take 215 cycles for 130
  input beats. Requesting earlier would park the next job's beats at the head of the
  shared read data path and hold back the fast path's loads.
- When the read latency is shorter than the parity phase (MB + 8 cycles), the encoder's
  first beats can still hold the shared read data path for that long.
- The top-level memory model takes a burst's last W beat only after its AW. W bursts that
  finish before their AW are exercised in the AXI manager's unit test only.
