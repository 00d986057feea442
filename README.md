# Minicoy-LDPC

Minicoy-LDPC is a 3GPP NR LDPC codec subsystem for a regenerative satellite
payload, written in SystemVerilog for IHP SG13G2 at 64 MHz. This repository
holds the decode-only build: base graphs 1 and 2 at every lifting size from
2 to 384, rate recovery with HARQ combining and write-back, a 384-lane
block-parallel layered min-sum decoder, CRC checks, and EDAC on the state
that decoding cannot rebuild. Software posts one descriptor per transport
block through APB, and the block reads and writes memory as an AXI4
manager.

```
        APB4                                                    irq_o
         |                                                        ^
   +-----v------+  descriptors  +-----------+  records, log       |
   |  mnc_regs  |-------------->| mnc_fault |---------------------+
   +------------+<--------------+ job ctrl  |
                                +--+--+--+--+
                  block commands   |  |  |
          +------------------------+  |  +--------------------+
          v                           v                       v
   +------------+  channel   +------------------+  hard   +---------+
   | mnc_ratrec |----slot--->| mnc_dec          |-bits--->| mnc_crc |
   +-----^------+            | ctl + dp + shift |         +----+----+
         |                   +--------^---------+              |
         | LLR, HARQ                  | edges                  | TB stream
   +-----+----------------------------+------------------------v----+
   |                mnc_dma (AXI4 manager, 128 bits)   mnc_sched     |
   +-----------------------------------------------------------------+
                                   AXI4
```

## Features

- APB4 register file with four strict-priority descriptor queues of 16
  entries and a completion ring of 16 records, both in SECDED RAM, per-queue
  sequence numbers in TMR counters, a fault log and interrupt coalescing.
- Job control in TMR registers: descriptor validation, k0 and block
  addresses, load, decode and unload of consecutive blocks with or without
  overlap, two jobs in flight, dual-block mode, re-decode after a CRC
  failure of a converged block, retries, a watchdog and a halt after a
  fault.
- AXI4 DMA with eight reassembly slots (ARID per slot), out-of-order and
  interleaved read data, parity on buffered bytes, SECDED write buffer held
  until BRESP, one retry on SLVERR.
- Rate recovery for Qm 1 to 8 and rv 0 to 3 with fillers, limited Ncb,
  repetition with saturation in transmission order, HARQ preload and HARQ
  write-back, into two SECDED channel-buffer slots. A job's HARQ store range
  is reserved at dispatch, so a later job never reads a region before the
  earlier job's write of it has its response.
- Schedule memory loaded at run time from an image made by
  `scripts/gen_schedule.py`, with SECDED, a scrubber and automatic reload.
- Layered min-sum decoder with rotated P storage, a ZMax-wide shifter that
  splits into two halves, adaptive normalization by degree class and
  failed-check proportion, early termination on the core checks and
  inert-layer skipping.
- CRC24A, CRC24B and CRC16 checks at 128 bits a cycle and the packed TB
  output stream.

The codec variant (encoder and rate matcher), forwarding and residue
replay in the decoder, and timing closure at 64 MHz are not done yet. Every
open point is listed in `doc/known_issues.rst`.

## Use

```
make ci        # lint, elab, formal, coverage, test and mutants, as CI runs them
make lint      # Verilator -Wall and slang on rtl/mnc_decoder.f
make elab      # synthesis read of the whole design: no latch, loop, undriven or multiply driven net
make test      # every test of dv/tests.list, ONLY=name selects some
make formal    # SymbiYosys proofs of the FIFO, TMR register and descriptor queues
make coverage  # line and branch coverage of rtl/ in Verilator
make mutants   # the thirty mutants of dv/mutants.tsv against their tests
make synth     # synthesis and timing of the whole build at ZMax 384 (outside CI)
make perf      # fixed-point against floating-point decoding loss (outside CI)
```

`.ci/run` installs the Python packages of `dv/requirements.txt` and runs
`make ci`. The commands of the simulator, synthesis, the router and the
equivalence checker are kept in `tools/` (see `tools/README.rst`).

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| cycles per iteration, BG1, Zc 384 | at most 395 | 382 | `make test ONLY=dec` |
| cycles per iteration, BG2, Zc 384 | at most 246 | 243 | `make test ONLY=dec` |
| decoded throughput, BG1 Zc 384, 8 iterations, latency 100, overlap on | at least 160 Mb/s | 172.7 Mb/s from one job's record to the next; 159.0 Mb/s over a run of 8 blocks from the first push, pipeline fill included | `make test ONLY=throughput` |
| single upsets ending correct or flagged | at least 99 % of 2,000 | 2,000 of 2,000 (run by hand with `+upsets=2000`; the list runs 100) | `make test ONLY=seu` |
| fixed-point loss at BLER 1e-2, BG1 Zc 384 rate 1/3 | at most 0.3 dB | 0.70 dB | `make perf` |
| fixed-point loss at BLER 1e-2, BG2 Zc 52 rate 1/5 | at most 0.3 dB | 0.82 dB | `make perf` |
| worst setup slack at 64 MHz, ZMax 384 | 0 ns or more | -12.32 ns | `make synth` |
| DMA read rate at latency 100 | 1 beat a cycle | 0.994 to 0.997 | `make test ONLY=dma` |
| line and branch coverage of rtl/ | at least 90 % each | 93.9 % of lines, 90.7 % of branches | `make coverage` |

The reference review of decoder architectures used for the decoder's shape
is "Review on 5G NR LDPC Code: Recommendations for DTTB System" (IEEE
Access, 2021), sections III.B (scheduling) and IV.B to IV.D
(parallelization, message passing network, pipelining).

## Layout

| folder | contents |
|---|---|
| `rtl/` | the RTL, one folder per unit, and `mnc_decoder.f` for the decode-only build |
| `dv/` | testbenches, the reference model, vector generators and test inputs |
| `doc/` | the specification (`interface.rst`) and the design documents |
| `sw/` | the register header `mnc_regs.h` |
| `syn/` | clock and port constraints |
| `scripts/` | test runner, mutant tool, schedule image generator |
| `tools/` | the team's tool commands and versions |
