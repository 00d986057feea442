Top-level test plan
===================

The top-level testbench (``dv/tb``, top module ``tb``, file list
``dv/tb/tb.f``) drives ``mnc_top`` with the default configuration through
behavioral models of its surroundings and checks every job against the
reference model ``mnc_model_pkg``. It is written from the interface,
register, job control, rate recovery and decoder chapters and from the
port list of ``mnc_top``, without reference to the unit RTL.

Testbench
---------

================== ==================================================================
part               function
================== ==================================================================
``mnc_tb_axi_mem`` AXI4 memory: byte memory as an associative array, random latency
                   of 1 to 128 cycles or a fixed latency, random ready on AR, AW and
                   W, random gaps on R and B, read responses out of order across IDs
                   and interleaved at beat level, in order within one ID, SLVERR and
                   DECERR injected by address range, count and direction
APB host           ``mnc_tb_host`` class on the ``mnc_tb_apb_if`` interface. Write,
                   read, expected PSLVERR, schedule load, configuration, descriptor
                   staging and push, ring polling or interrupt-driven read-out
scoreboard         ``mnc_tb_scoreboard``. Predicts every pushed job with the model
                   and compares records, output memory, HARQ regions and sequence
                   numbers
upset injector     ``mnc_tb_upset.svh``. Flips one bit of a RAM model through its
                   ``flip_bit`` function, or one bit of one copy of a triplicated
                   register by forcing ``value_q`` just after a falling edge and
                   releasing it at once, so the copy is wrong until its next
                   rising edge
tests              ``mnc_tb_tests.svh`` and ``mnc_tb_upset_tests.svh``, one test a
                   run, selected by ``+test=NAME``
================== ==================================================================

Every test starts from reset, loads the schedule image
``dv/tests/cases/sched/sched_image.hex`` through SCHED_BASE and
SCHED_LOAD, programs the α table and thresholds and enables dispatch. Input
data are written into the memory model and into the model's copy of memory
alike. The model predicts each job when it is pushed, from the memory as
it is expected after the earlier jobs. A test ends with ``PASS NAME`` and
fails through ``$error`` or ``$fatal``. The seed is fixed by the run.

Checks
------

These checks run in every test:

* Each record is matched to its push by queue and sequence number. A record
  with no matching push, a second record for one push, or a push without a
  record at the end fails the test.
* Tag, operation and status are compared with the prediction. For jobs
  that ran, TB_CRC_OK, MAX_ITER_USED, TOTAL_ITER, CB_CRC_FAIL, UNCONVERGED
  and FIRST_FAIL_CB are compared with the model, HARQ_INCOMPLETE with
  the model (255 for every job that ran without a fault), and CORRECTED,
  UNCORRECTABLE and RETRIES with 0 unless the test injects an error.
* Status OK without a passing TB CRC or with an unconverged block fails.
* Every output byte and every HARQ region byte of a HARQ_STORE job
  predicted by the model is compared with memory, and a write to any byte
  outside these ranges fails.
* Each record must be posted within
  ``(C + C' + 1) (8 + 7 RETRY_LIMIT) WDOG_LIMIT + 8`` cycles, counted from
  the later of its push and the previous record.
* PREADY and every AXI VALID and READY driven by the block are low while
  ``rst_ni`` is low and on the first two rising edges after it rises.
* AXI protocol, checked by the memory model: INCR bursts of AxSIZE 4, at
  most 16 beats, no 4 KB crossing, WLAST on the last beat, full WSTRB on
  every beat but the first and last of a burst, at most 8 reads and 4
  writes outstanding, AR, AW and W held stable until ready, no VALID in
  reset. The testbench adds read IDs 0 to 7 and AxLOCK, AxCACHE, AxPROT and
  AxQOS zero.
* A cycle watchdog ends every run (``+max_cycles``, default 20,000,000).

Tests
-----

Status is the result of the last run against the integrated ``mnc_top``,
in the simulator and in the coverage build. A failing test is listed with
its cause under Known issues.

=================== ================================================================ ======
test                what it checks                                                   status
=================== ================================================================ ======
smoke               one BG2 Zc 16 job: AXI traffic, a record, output bytes           pass
cases               the generated cases of ``dv/tests/cases/decode_list.txt`` (BG1   pass
                    and BG2, Zc 4 to 384, Qm 2 to 6, fillers, Ncb with rv3,
                    repetition, C 2), against the model and against the transmitted
                    block
lift_sizes          BG1 and BG2 at Zc 2, 15, 52 and 384, each with a noisy all-zero  pass
                    codeword and with random LLRs
fillers             K' < K on BG1 Zc 52 and BG2 Zc 26, rv0 and rv1                   pass
ncb_rv3             limited Ncb with rv3 so that selection wraps at Ncb, Qm 6 and 4  pass
repetition          E > Ncb − F with input values near saturation                    pass
crc_single          C = 1 with CRC24A and with CRC16                                 pass
multi_cb            C = 4 with E0 and E1 and an input start at an odd byte, and C =  pass
                    3
first_block         the same input decoded twice after power-up, both equal to the   pass
                    model and to each other
back_to_back        six jobs of two blocks, rv0 and rv3, with CTRL.OVERLAP set and   pass
                    then clear
priority            jobs in all four queues, dispatched by priority after the entry  pass
                    already presented
queue_full          16 pushes, a refused 17th push, OVERFLOW, QUEUE_OVERFLOW,        pass
                    QUEUE_SEQ unchanged
ring_full           24 records against a ring of 16, a refused tail write, no record pass
                    lost
invalid             one descriptor per validation rule, each INVALID without AXI     pass
                    traffic
slverr_single       one read SLVERR and one write SLVERR, each retried, job OK with  pass
                    no retry counted
bus_fault           two read SLVERRs, two write SLVERRs and a DECERR: FAULT with     pass
                    nothing outstanding, HALTED, IRQ FAULT, a later plain job runs,
                    a fenced job is ABORTED without AXI traffic
reset_traffic       reset during LLR reads, an APB read started in the cycle reset   pass
                    ends, reset values, then a new job
reset_first_write   an APB write in the first cycle after reset                      pass
registers           reset values, RO, unmapped, misaligned and partial-strobe        pass
                    accesses, THRESH order, RING_TAIL past the head
irq_coalesce        DONE after IRQ_COALESCE.COUNT records and after the age limit,   pass
                    W1C
irq_jobs            jobs read out from the interrupt instead of polling              pass
harq                HARQ combine from stored regions with rv0, 2, 3 and 1, values    pass
                    near saturation, reads of the regions, write-back of the two
                    HARQ_STORE jobs compared with the model, and a failure when a
                    HARQ_STORE job makes no write-back command
harq_order          A (C = 1, HARQ_STORE) and B (rv2, combine and store) on one      pass
                    region, queued together with write responses 400 cycles late:
                    B's region equals the model's saturating sum and B reads only
                    after every earlier write in the region has its response. Two
                    combine jobs on distinct regions overlap (the later one reads
                    before the earlier one's last write response), two on one
                    region are ordered
harq_fault          two SLVERRs on one write-back burst of block 1 of a C = 3 store  pass
                    job: FAULT with HARQ_INCOMPLETE 1 and region 0 equal to the
                    model, the queued combine job ABORTED, a combine job pushed
                    before HALT_CLEAR ABORTED without AXI traffic, the same job OK
                    after HALT_CLEAR
dual                dual-block mode with E0 and E1 in one pair, and C = 3            pass
watchdog            a stage stalled by memory latency: WATCHDOG log entries, FAULT   pass
                    within the bound, the next job runs
throughput          BG1 Zc 384, 46 layers, 8 iterations, latency 100, overlap on     pass
iteration_cycles    cycles per iteration at Zc 384 for BG1 and BG2                   pass
seu                 upset campaign, see below (``+upsets=N``, 100 in the list)       pass
upset_readout       after the decoder wrote a converged block's hard decisions and   pass
                    before the check read them, one word is replaced by another
                    written word of the buffer (valid check bits, wrong data): the
                    block is decoded again, output equal to the model and to the
                    transmitted block, RETRIES 1
upset_tmr           one bit of one copy of the job-control state flipped during each pass
                    of six jobs: records and output equal to the model, CORRECTED
                    at least 1, RETRIES 0
upset_queue         two bits flipped in the queue RAM word of the second of four     pass
                    queued descriptors: that push completes DESC_LOST with its
                    queue and sequence number, ECC_QUEUE counts it, the other three
                    run
upset_ring          two bits flipped in the second of four posted records: its ring  pass
                    read ends with PSLVERR, STATUS and IRQ_STATUS RECORD_LOST are
                    set, the other three records are read, so every sequence
                    number is seen or reported lost
upset_hold          job A (C = 1, a generated case) passes its check while AW and W  pass
                    ready are held low for 60,000 cycles, job B (C = 3) is queued
                    behind it: A's output equals the transmitted block
=================== ================================================================ ======

The throughput and iteration figures are printed and never fail a run.

Upset campaign
--------------

The ``seu`` test runs a stream of jobs, one at a time, and injects exactly
one single-bit upset into each job at a random cycle within the first 90 %
of that job kind's upset-free duration. Five job kinds take turns: BG2 Zc 16
(C = 1), BG1 Zc 24 (C = 2), BG2 Zc 20 (C = 2, HARQ combine, rv2, Qm 4), BG2
Zc 192 (C = 1) and BG2 Zc 96 (C = 2, dual-block). Each kind first runs once
without an upset and must match the model exactly. The place is drawn with
equal weight from 22 places: the twelve RAM models (queue, ring, log, DMA
read and write buffers, channel buffers, schedule, P, check-node record,
check-node sign, Q FIFO, hard-decision buffer) and the ten triplicated
registers (queue push counts and pop state, ring and log pointers, job
control, schedule held state, and the CRC unit's block, stream, job and
request state). Within a place the word, the bit and the copy are uniform.
WDOG_LIMIT is 8,192 cycles.

Each upset ends in one of four outcomes:

============ ===============================================================
outcome      condition
============ ===============================================================
correct      output bytes equal to the model, no write outside the job's
             output, and every record field but the error counts equal to
             the model
flagged      status FAULT or DESC_LOST, or a ring read with PSLVERR and
             RECORD_LOST, or status FAIL or changed iteration counts with a
             retry, corrected or uncorrectable count, a new fault log entry,
             or a change of ECC_QUEUE, ECC_RING, ECC_LOG or TMR_MISMATCH
miss         anything else, for example status OK with a wrong output byte
hang         no record within twice the job's watchdog bound, after which
             the block is reset and the campaign continues
============ ===============================================================

Every upset prints one line with its place, word, bit and copy, its cycle,
the job and the outcome. A miss or hang also prints the previous upset,
because an upset that lands between two jobs can show in the next one.
The test fails when fewer than 99 % of the upsets end correct or flagged.

``dv/tests.list`` runs every test but the two measurements and ``seu`` once
more from a random initial state of ``mnc_top`` (name suffix ``_random``,
seed 7), with the same results as above. ``seu`` runs there with 100
upsets.

Measured figures
----------------

================================================ ================== ==========
figure                                           measured           target
================================================ ================== ==========
BG1 Zc 384, two jobs of 4 blocks, first push to  3,392 cycles a     160 Mb/s
last record                                      block, 159.0 Mb/s
the same, second record after the first          3,122 cycles a     160 Mb/s
                                                 block, 172.7 Mb/s
cycles per iteration, BG1 Zc 384                 382.5 to 386.8     395
cycles per iteration, BG2 Zc 384                 238.0 to 242.2     246
single upsets ending correct or flagged,         2,000 of 2,000,    99 %
``seu`` with ``+upsets=2000`` and seed 11        100.00 %
the same, ``seu`` as listed (100 upsets,         100 of 100,        99 %
seed 1)                                          100.00 %
================================================ ================== ==========

In the 2,000-upset run no upset was flagged, missed or hung. 696 of the
correct ones left a count (a retry, a corrected error, a log entry or a
TMR mismatch), and the rest had no visible effect. That run took 4,536,412
cycles and about two minutes in the simulator. The 100-upset run left a
count in 35 cases.

Cycles per iteration are the difference of two jobs with 4 and 12
iterations, early termination off, divided by 8, with the ring polled every
32 cycles, so the figure is within about 8 cycles. The two values of each
range come from the two simulators, whose random LLRs differ.

Cover points
------------

================================= ===============================================
cover point                       test
================================= ===============================================
each base graph at Zc 2 and 384   lift_sizes, cases
every Qm of 2, 4 and 6            cases, ncb_rv3, multi_cb
each rv                           fillers, ncb_rv3, repetition, harq
filler skip, Ncb wrap             fillers, ncb_rv3, cases
repetition with saturation        repetition
C = 1 CRC24A and CRC16, C > 1     crc_single, multi_cb, cases
E0 and E1 in one job              multi_cb, dual
unaligned LLR start               multi_cb
status OK, FAIL, INVALID,         all tests together
FAULT, ABORTED
every validation rule             invalid
each queue, queue full            priority, queue_full
ring full                         ring_full
read and write SLVERR, DECERR     slverr_single, bus_fault
watchdog trip                     watchdog
reset under traffic               reset_traffic
APB access right after reset      reset_traffic, reset_first_write
interrupt count and age           irq_coalesce, irq_jobs
overlap on and off                back_to_back
dual-block mode                   dual
upset in every RAM model and      seu
triplicated register
converged block re-decoded after  upset_readout
a read-out upset
masked job-control upset          upset_tmr, seu
DESC_LOST, RECORD_LOST            upset_queue, upset_ring
HARQ write-back against the model harq, harq_order
HARQ read ordered behind a store  harq_order
write-back fault, HARQ_INCOMPLETE harq_fault
write path held by the memory     upset_hold
================================= ===============================================

Not covered: a double-bit upset in the schedule RAM during a decode, the
codec build, a configuration register parity error and upsets in flops
that are neither triplicated nor inside a RAM model (unit state machines,
counters, pipeline registers), which the injector does not reach.

Known issues
------------

None of the listed tests fails against the current ``mnc_top``. The
following are known limits of the testbench:

* Random-LLR jobs are only useful where the selected positions reach the
  systematic columns. The scoreboard prints a note for every job that is
  predicted to fail with an all-zero output, because such a job does not
  exercise the output packing.
* The cycles-per-iteration figure is taken from the ring polled every 32
  cycles.
* The per-job bound is counted from the later of the push and the previous
  record, which can be earlier than the moment the job becomes the oldest,
  so the check is looser than the stated bound.
* The campaign draws each of its 22 places with equal weight, not by bit
  count. The jobs use Zc 16 to 192, so most upsets in the decoder RAMs and
  channel buffers land in lanes or words that the job does not use and end
  correct without any effect. The figure is therefore not a failure rate
  per bit of the chip.
* In ``upset_hold`` job B decodes only its first block during the hold (10
  hard-decision words into each buffer), because the block keeps A's buffer
  until A's output has left. The case where B's blocks decode into A's
  buffer while A's data is still held does not arise, and the test checks
  A's output only.
* ``seu`` (10 upsets), ``upset_readout``, ``upset_tmr``, ``upset_queue``
  and ``upset_ring`` have also passed in the coverage build. ``upset_hold``,
  ``harq_order``, ``harq_fault`` and the extended ``harq`` have run in the
  simulator only.
* The injector names instance paths inside ``mnc_top`` (``mnc_tb_upset.svh``),
  so a renamed unit instance, RAM or triplicated register breaks the
  testbench build until the table is updated. Flops outside RAM models and
  triplicated registers are not reached.
