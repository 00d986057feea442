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
                   and compares records, output memory and sequence numbers
tests              ``mnc_tb_tests.svh``, one test a run, selected by ``+test=NAME``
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
  and FIRST_FAIL_CB are compared with the model, HARQ_INCOMPLETE with 0 for
  jobs with HARQ_STORE and 255 otherwise, and CORRECTED, UNCORRECTABLE and
  RETRIES with 0.
* Status OK without a passing TB CRC or with an unconverged block fails.
* Every output byte predicted by the model is compared with memory, and a
  write to any byte outside the predicted output ranges fails. This build
  writes no HARQ region, so a HARQ region must stay unchanged.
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
                    near saturation, reads of the regions, no HARQ write
dual                dual-block mode with E0 and E1 in one pair, and C = 3            pass
watchdog            a stage stalled by memory latency: WATCHDOG log entries, FAULT   pass
                    within the bound, the next job runs
throughput          BG1 Zc 384, 46 layers, 8 iterations, latency 100, overlap on     pass
iteration_cycles    cycles per iteration at Zc 384 for BG1 and BG2                   pass
=================== ================================================================ ======

The throughput and iteration figures are printed and never fail a run.
``dv/tb/tests.list`` runs every test but the two measurements once more
from a random initial state of ``mnc_top`` (name suffix ``_random``, seed
7), with the same results as above.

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
================================================ ================== ==========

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
================================= ===============================================

Not covered: DESC_LOST and upsets in the queue, ring and schedule RAMs (no
upset injector yet), the codec build, HARQ write-back (not in this build)
and a configuration register parity error.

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
