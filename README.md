# Minicoy-LDPC

Minicoy-LDPC is a 3GPP NR LDPC codec subsystem for a regenerative satellite
payload, written in SystemVerilog for IHP SG13G2 at 64 MHz. It ships as two
builds. The decode-only build (384 or 96 lanes) decodes base graphs 1 and 2
at every lifting size from 2 to 384, with rate recovery, HARQ combining and
write-back, a block-parallel layered min-sum decoder and CRC checks. The
codec build (`rtl/mnc_codec.f`, top `mnc_top_codec`) adds encode jobs: TB
CRC attach and segmentation, LDPC encoding checked against H·c = 0, and rate
matching, beside decode jobs. Both protect the state that decoding cannot
rebuild against single upsets. Software posts one descriptor per transport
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
  sequence numbers in TMR counters, voted configuration registers, a fault
  log and interrupt coalescing.
  Every transfer takes one wait state. Job control fetches each descriptor
  by a registered request, so the priority rule holds at the moment of
  dispatch.
- Job control as small controllers with their own TMR state (dispatch and
  validation, block sequencing, watchdog, fault log, statistics):
  descriptor validation, k0 and block addresses, load, decode and unload of
  consecutive blocks with or without overlap, two jobs in flight, dual-block
  mode, re-decode after a CRC failure of a converged block, retries, a
  watchdog, a bounded wait for idle units after an abort and a halt after a
  fault.
- AXI4 DMA with eight reassembly slots (ARID per slot), out-of-order and
  interleaved read data, parity on buffered bytes, SECDED on its read
  output queues, a W output queue whose spoilt beat sends its burst again,
  SECDED write buffer held until BRESP, one retry on SLVERR.
- Rate recovery for Qm 1 to 8 and rv 0 to 3 with fillers, limited Ncb,
  repetition with saturation in transmission order, HARQ preload and HARQ
  write-back, into two SECDED channel-buffer slots, with registered
  handshakes to the DMA, a duplicated split, parity on every value from
  the split to the bank write, and triplicated or duplicated control. A job's HARQ store range
  is reserved at dispatch, so a later job never reads a region before the
  earlier job's write of it has its response.
- Schedule memory loaded at run time from an image made by
  `scripts/gen_schedule.py`, with SECDED, a scrubber, automatic reload,
  edge streams run as lockstep pairs, and an edge port for the encoder.
- Layered offset min-sum decoder with rotated P storage, one fractional
  bit of the received values (9-bit P and Q, 6-bit messages), a ZMax-wide
  shifter that splits into two halves, adaptive normalization by degree
  class and failed-check proportion, early termination decided after the core layers
  and inert-layer skipping. Pipeline conflicts are resolved by forwarding
  from the write stage or its register, then by residue update, and by a
  stall only as a last resort.
- CRC24A, CRC24B and CRC16 checks at 128 bits a cycle and the packed TB
  output stream, with a duplicated block check that also checks the TB
  CRC advance, a parity check of the emit pass and TMR control.
- A 96-lane build (`rtl/mnc_decoder96.f`, top `mnc_top_zmax96`) for the
  layout flow, linted, elaborated and tested beside the 384-lane build.
- Codec build (`rtl/mnc_codec.f`): a CRC attach stage (CRC24A or CRC16,
  segmentation with CRC24B, fillers) with a checkpointed TB CRC, a QC
  encoder with SECDED codeword buffers, an H·c = 0 check before any
  column leaves and the last delivered codeword kept for a second delivery,
  and a rate matcher with a SECDED buffer, Qm interleaving, checkpointed
  stream state and duplicated datapath. Job control sequences
  encode jobs in a controller of its own, so an encode job runs beside a
  decode job, and the schedule unit serves the decoder first. Encode
  output, loopback through the decoder and mixed runs are tested at the top
  level against py3gpp.
- Upset protection of every unit: SECDED on every RAM, voted control
  state and reset synchronizer, parity on moving registers, lane-sum checks
  of the decoder's shifters, duplicated transforming stages and error event
  registers, each with a retry from retained input (see
  `doc/fault_tolerance.rst`). The shared FIFO checks its count against
  its pointers and empties itself on a mismatch, which each user takes as
  the loss of its entries.

Timing closure at 64 MHz and the completed layout are not done yet. Every
open point is listed in `doc/known_issues.rst`.

## Use

```
make ci            # lint, elab, formal, coverage, the CI share of the tests and mutants, as CI runs them
make lint          # Verilator -Wall and slang on the three builds and the encode units, and slang on the builds with the SRAM macros
make elab          # synthesis read of the three builds: no latch, loop, undriven or multiply driven net
make test          # every test of dv/tests.list, ONLY=name selects some, CI_SHARE=1 the share of make ci
make campaigns     # the upset campaigns of dv/tests.list alone, at full size
make test-times    # enter the CPU times of the last test run into dv/tests.times
make formal        # SymbiYosys proofs of the FIFO, TMR register and descriptor queues
make formal-long   # the queue control proof without helper invariants and the deeper bounded proofs (outside CI)
make coverage      # line and branch coverage of rtl/ in Verilator (outside CI)
make coverage-ci   # the CI share of coverage: the codec build and dv/coverage_ci.list
make coverage-rank # tests of the last make coverage ranked by the coverage they add per CPU second
make mutants       # the mutants of dv/mutants.tsv against their tests, MUTANT_IDS=32,56 some rows
make mutants-equiv # equivalence proofs of the mutant rows that no test can kill (outside CI)
make upset-places  # regenerate the testbenches' lists of flops of the three builds after an RTL change
make synth         # synthesis and timing of the 384-lane build (outside CI)
make synth-codec   # synthesis and timing of the codec build (outside CI)
make pnr           # layout of every unit at 96 lanes, one unit at a time (outside CI)
make pnr-unit      # layout of the unit named by PNR_UNIT, such as PNR_UNIT=mnc_dma (outside CI)
make pnr-report    # cells, area, macros, slacks per corner, DRC and unrouted nets of the laid-out units
make netlist-test  # one top-level test on the synthesized 96-lane netlist (outside CI)
make netlist-reset-x # the 96-lane netlist from unknown values: control outputs known after reset (outside CI)
make equiv-units   # each unit's synthesized netlist proved equal to its RTL (outside CI)
make equiv-routed  # each unit's routed netlist of make pnr proved equal to its RTL (outside CI)
make perf          # fixed-point against floating-point decoding loss (outside CI)
make perf-rtl      # a few blocks of the loss study through the decoder testbench (outside CI)
make perf-study    # the loss study alone, without the decoder check first (outside CI)
make seu           # 2,000 single upsets at random places and cycles (outside CI)
make seu-flops     # 300 single upsets in flops only (outside CI)
make seu-codec     # 2,000 single upsets in the codec build, encode and decode jobs (outside CI)
make seu-codec-flops # 300 flop upsets in the codec build (outside CI)
make formal-tmr    # TMR copies survive Yosys merging, per job-control controller (outside CI)
make enc-selfcheck # the encoder's H·c check against a copy with a planted fault (outside CI)
make crcattach-faults # planted faults in copies of the CRC attach stage (outside CI)
```

`.ci/run` installs the Python packages of `dv/requirements.txt` and runs
`make ci`. `make ci` runs the coverage step (`make coverage-ci`) and the
tests side by side on every core (`JOBS`, from `nproc`), lint, elab and
formal one after another beside them, and the mutants last. It ends with
the tally of every step and fails when any step fails. Its tests are the
CI share of `dv/tests.list`: a test marked `noci` runs only outside CI, a
campaign marked `ci:N` runs N upsets, and every other campaign runs half
of its upsets, rounded up, unless it is marked `whole`. CI runs 267 of the
319 tests. The plain copies of the top-level `@sva` tests, 11 `_random`
copies, the codec copies of five decode-only upset tests, `codec_random`,
`upset_class_crc_input_limit0`, the campaigns whose places a CI class
test also draws from and, for time, 13 of the longer HARQ write-back,
APB, random load and 96-lane pairing tests run only outside it, and the campaigns run 2 to 20
upsets there. The CI share section of `doc/test_plan.rst` gives each group
and size. `make test` and `make campaigns` run the whole list at full
size. Tests start longest first by `dv/tests.times`, and the simulator
keeps compiled testbenches in `build/sim_cache`. The results table gives
the time of `.ci/run` on two cores. The commands of the
simulator, synthesis, the router and the equivalence checker are kept in
`tools/` (see `tools/README.rst`).

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| cycles per iteration, BG1, Zc 384 | at most 395 | 350 at worst (reads per iteration: 296 fresh, 7 forwarded, 13 residue, 0 stalled), on b92e41d, whose decoder RTL is the present one; 350.0 from job spans on cc21b48 | `make test ONLY=dec@paths`, `make test ONLY=dec_paths`, `make test ONLY=iteration_cycles` |
| cycles per iteration, BG2, Zc 384 | at most 246 | 222 at worst (181 fresh, 11 forwarded, 5 residue, 0 stalled), on b92e41d, whose decoder RTL is the present one; 227.5 from job spans on cc21b48 (223.1 on b92e41d) | `make test ONLY=dec@paths`, `make test ONLY=dec_paths`, `make test ONLY=iteration_cycles` |
| decoded throughput, BG1 Zc 384, all 46 layers, 8 iterations, latency 100, overlap on, counting the K' - 24 payload bits of each block; random LLRs, so that no block converges and each runs its 8 full iterations | at least 160 Mb/s | 188.2 Mb/s in steady state over 8 blocks (2,864.0 cycles a block); 171.6 Mb/s from the first push over two jobs of 4 blocks, pipeline fill included; on 4afbf3a | `make test ONLY=throughput_steady`, `make test ONLY=throughput` |
| the same with HARQ store (four writes in flight) | none | 171.5 Mb/s (3,144.2 cycles a block), on 4afbf3a | `make test ONLY=throughput_store` |
| the same with HARQ combine | none | 149.6 Mb/s (3,604.6 cycles a block), on 4afbf3a | `make test ONLY=throughput_combine` |
| decoder cycles per iteration with encode jobs running, BG1 Zc 384 | unchanged | 349.72 with encode jobs, 349.91 alone | `make test ONLY=codec_mixed` |
| single upsets ending correct, or flagged and retried | at least 99 % of 2,000 | 2,000 of 2,000 (100 %), none retried, missed or hung, 442 of the correct ones counted; 300 of 300 with flops only (84 counted, 19 drawn again); on cc21b48 (the RTL of 4afbf3a); and 2,000 of 2,000 in a flop-only run of 2,000 draws (`SEU_UPSETS=2000 SEU_RUNS=4 SEU_ARGS=+upset_kind=flop`) on b92e41d | `make seu SEU_RUNS=4 SEU_JOBS=4`, `make seu-flops SEU_RUNS=2` |
| single upsets of the codec build ending correct, or flagged and retried | at least 99 % of 2,000 | 2,000 of 2,000 (100 %), 1,002 in encode jobs, none retried, missed or hung, 243 of the correct ones counted; 300 of 300 with flops only (68 counted, 17 drawn again), 147 in encode jobs; on cc21b48 (the RTL of 4afbf3a) | `make seu-codec SEU_CODEC_RUNS=4`, `make seu-codec-flops SEU_CODEC_RUNS=2` |
| fixed-point loss at BLER 1e-2, BG1 Zc 384 rate 1/3 | at most 0.3 dB | 0.249 dB (95 % interval 0.240 to 0.260 dB, fit 0.255 dB), one fractional bit and the tuned α table, acceptance run of seed 8801 with the floating point measured on the same blocks; 115 and 108 fixed-point, 106 and 103 floating-point block errors at the bracketing points | `make perf` (runs in doc/performance.rst) |
| fixed-point loss at BLER 1e-2, BG2 Zc 52 rate 1/5 | at most 0.3 dB | 0.262 dB (95 % interval 0.230 to 0.289 dB, fit 0.275 dB), the same run; 113 and 101 fixed-point, 110 and 101 floating-point block errors at the bracketing points | `make perf` (runs in doc/performance.rst) |
| worst setup slack at 64 MHz, 384 lanes | 0 ns or more | missed: -0.87 ns with ideal clocks before repair, 61 failing endpoints, total -13.2 ns, all in the decoder (block state into the P RAM's flop bank); every other unit meets the clock, rate recovery by 0.88 ns, the register unit by 1.31 ns and job control by 1.41 ns; the layout estimate meets the clock by 0.016 ns; on 4afbf3a | `make synth` |
| worst setup slack at 64 MHz, codec build | 0 ns or more | missed: -0.47 ns with ideal clocks before repair, 35 failing endpoints, total -7.7 ns, in job control (its voted job state into the next state, -0.47 ns) and the decoder (-0.41 ns); every other unit meets the clock; the layout estimate meets the clock by 0.009 ns; on 4afbf3a | `make synth-codec` |
| layout of each unit at 96 lanes, 64 MHz | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | every unit passes; every unit routed with no DRC violation and no unrouted net; rate recovery meets by 0.171 ns of setup at the slow corner and 0.087 ns of hold at the fast one; the register unit, the rate matcher and the CRC attach stage laid out on 4f98e94, rate recovery on 014b9d7, job control, the DMA, the schedule unit, the output stage and the encoder on 4afbf3a, each the RTL of its unit in 4afbf3a, and the decoder on 7d9799d, whose RTL differs from 4afbf3a only in a rewritten RAM wrapper line of the same logic (read, not proved on the layout); scripts of 710fcd3 (the decoder's margins of e5dc314), one unit at a time with PNR_CORES=2 | `make pnr-unit PNR_UNIT=<unit> PNR_CORES=2`, `make pnr-report` (runs in doc/implementation.rst) |
| synthesized 96-lane netlist: one top-level test, and control outputs known after reset from unknown values | pass | `smoke` passes on the flat netlist (768,375 cells, 246 macros); from unknown values no control output is unknown in reset or the 263 cycles after; on cc21b48 (the RTL of 4afbf3a) | `make netlist-test`, `make netlist-reset-x` |
| unit netlists equal to their RTL | proof | every unit's synthesized netlist at 96 lanes, the codec units in `MncCfgCodec96`, proved equal (10 of 10), the register unit, rate recovery, the rate matcher and the CRC attach stage on 014b9d7 and the other units on 4afbf3a (each unit's RTL is the same in its commit and in 4afbf3a); routed netlists of the layouts above: 8 of 10 proved, no answer (exit 2) for the DMA (on 4afbf3a) and the decoder (on 7d9799d) | `make equiv-units`, `make equiv-routed` |
| encode and rate matching, BG1 Zc 384 | at most one decode at 8 iterations (8 x 350 = 2,800 cycles) | 1,815 cycles | `make test ONLY=enc_chain@perf` |
| DMA read rate at latency 100 | 1 beat a cycle | missed: 0.996 alone, 0.988 beside writes (seed 1, a known failure), on b92e41d | `make test ONLY=dma_rate@1` |
| rate recovery input at Zc 16 and above | 16 LLRs a cycle | missed: 15.83 at Zc 36 and Qm 1 (185 beats in 187 cycles), 16.00 in the other 19 cases (a known failure), on b92e41d | `make test ONLY=ratrec_rate@1` |
| line and branch coverage of rtl/ | at least 90 % each | 95.5 % lines and 93.1 % branches on earlier RTL, in a run that failed (doc/coverage.rst); not run on the present RTL | `make coverage` |
| line and branch coverage of rtl/, CI share | at least 90 % each | 96.3 % lines, 93.7 % branches, every unit at 90.8 % of its branches or more, 48 tests of the codec build and `sched@2` of the schedule unit testbench, on 4fbee9b | `make coverage-ci` (a step of `make ci`) |
| `make ci` on a fresh clone, empty HOME, two cores (`taskset -c 0,1`) | within 60 minutes, aim half an hour | missed: 65 min 10 s, 308 passed, 0 failed, with the other six cores idle, on 4685e2f (tests 3,663 s for 267 tests, 5,142 CPU s; coverage 2,124 s; lint 300 s; elab 36 s; formal 264 s; mutants 245 s), and 62 min 22 s on 4fbee9b; 83 min 42 s on 2da8fcf on a machine that ran about 2.9 times slower | `.ci/run` |
| user cover points: covergroup bins of the testbench and cover properties of the RTL | every one hit, or waived with its reason | 202 of 220 hit, the other 18 waived by the 17 rules of `dv/coverage_waivers.txt`, on 4fbee9b | `make coverage-ci`, `make coverage-points` |
| mutants: one-line RTL faults of `dv/mutants.tsv`, each killed by its test or proved equivalent | every row, at most two waived | 39 of 39 rows: 34 killed by their tests, 4 proved equivalent (rows 16 and 51 on b92e41d, rows 29 and 59 on 4afbf3a), 1 waived (row 56); in the CI run on 4fbee9b | `make mutants` (a step of `make ci`), `make mutants-equiv` |
| TMR copies survive merging | proof | kept netlist equal and merged netlist fails on every job-control controller and on job control as a whole (`mnc_fault`, 21 copies), each check run alone: `mnc_fault` on 4afbf3a, dispatch, statistics and the encode sequencer on 4c72428 (the job-control RTL of 4afbf3a), the watchdog, the log and the ports on 2ff2866 (their own files unchanged since, the job-control package changed); `make formal-tmr` not run as a whole | `make formal-tmr-kept`, `make formal-tmr-merged` |

The reference review of decoder architectures used for the decoder's shape
is "Review on 5G NR LDPC Code: Recommendations for DTTB System" (IEEE
Access, 2021), sections III.B (scheduling) and IV.B to IV.D
(parallelization, message passing network, pipelining).

## Layout

| folder | contents |
|---|---|
| `rtl/` | the RTL, one folder per unit, `mnc_decoder.f` and `mnc_decoder96.f` for the decode-only builds, `mnc_codec.f` for the codec build |
| `dv/` | testbenches, the reference model, vector generators and test inputs |
| `doc/` | the specification (`interface.rst`) and the design documents |
| `sw/` | the register header `mnc_regs.h` |
| `syn/` | clock and port constraints, and the layout's constraints, settings and scripts per unit |
| `scripts/` | test runner, mutant tool, schedule image generator |
| `tools/` | the team's tool commands and versions |
