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
tests that cover them. Software uses `sw/dgn_regs.h`.

## Running

```
make lint test elab
```

CI runs `.ci/run`. The tools behind each step, with their versions, are listed in
`tools/README.rst`. `scripts/check_reg_header.py` checks that the register header
agrees with the RTL package.

## Measured results

| Figure | Target | Result |
|---|---|---|
| Fast-path throughput, 4 KiB at rate 0.890, raw BER 1e-3 | 3.0 GB/s | not measured yet |
| Soft path against floating-point BP at FER 1e-2 | within 0.25 dB | not measured yet |
| Storage, bits per codeword bit of the rate-0.867 code | at most 20 | not measured yet |
| Clock at the ASAP7 slow corner | 400 MHz | not measured yet |
| Precision sweep (APP 5 to 8 bits, stored minima linear against soft-bit code) | | not measured yet |

## Known issues

- Min-sum engine, hard and soft, is not built. Decode jobs whose first stage is min-sum
  complete as uncorrectable at once, with no data access.
- Soft combiner is not built, so images 1 to 4 and the LLR table are not used yet.
- Escalation is not built. Decode jobs that fail bit flipping complete as uncorrectable
  whatever their last stage.
- Coverage, formal, mutant and layout targets are not in CI yet.
