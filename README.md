# Minicoy-LDPC

Minicoy-LDPC is a 3GPP NR LDPC codec subsystem for a regenerative satellite
payload, written in SystemVerilog for IHP SG13G2 at 64 MHz. This repository
holds the decode-only build: base graphs 1 and 2 at every lifting size from
2 to 384, rate recovery with HARQ preload and combining, a 384-lane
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
  repetition with saturation in transmission order, and HARQ preload, into
  two SECDED channel-buffer slots.
- Schedule memory loaded at run time from an image made by
  `scripts/gen_schedule.py`, with SECDED, a scrubber and automatic reload.
- Layered min-sum decoder with rotated P storage, a ZMax-wide shifter that
  splits into two halves, adaptive normalization by degree class and
  failed-check proportion, early termination and inert-layer skipping.
- CRC24A, CRC24B and CRC16 checks at 128 bits a cycle and the packed TB
  output stream.

HARQ write-back, the codec variant (encoder and rate matcher), forwarding
and residue replay in the decoder, and the upset-injection campaign are not
built yet. See `doc/known_issues.rst`.

## Use

```
make ci        # lint, elab, test and mutants, as CI runs them
make lint      # Verilator -Wall and slang on rtl/mnc_decoder.f
make elab      # synthesis read of the whole design: no latch, loop, undriven or multiply driven net
make test      # every test of dv/tests.list, ONLY=name selects some
```

`.ci/run` installs the Python packages of `dv/requirements.txt` and runs
`make ci`. The commands of the simulator, synthesis, the router and the
equivalence checker are kept in `tools/` (see `tools/README.rst`).

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| cycles per iteration, BG1, Zc 384 | at most 395 | 382 | `make test ONLY=dec` |
| cycles per iteration, BG2, Zc 384 | at most 246 | 243 | `make test ONLY=dec` |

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
