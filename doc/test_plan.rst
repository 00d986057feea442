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
                   DECERR injected by address range, count and direction, and
                   for the write channel alone AW and W ready and B valid rates
                   and random stalls of up to a set length
APB host           ``mnc_tb_host`` class on the ``mnc_tb_apb_if`` interface. Write,
                   read, expected PSLVERR, schedule load, configuration, descriptor
                   staging and push, ring polling or interrupt-driven read-out. Its
                   noise mode (``set_noise``) drives random PADDR, PWRITE, PWDATA,
                   PSTRB and PPROT in every cycle with PSEL low, a random PPROT
                   and, for reads, a random PWDATA in every transfer, and up to a
                   given number of random idle cycles before each setup
APB phase check    ``mnc_tb_vapb_tests.svh``, in the ``apb_`` tests. PREADY must be
                   low in the first access cycle and high in every other cycle,
                   and PRDATA and PSLVERR must not change while the clock is low,
                   since a change there would come from the request without a
                   register
scoreboard         ``mnc_tb_scoreboard``. Predicts every pushed job with the model
                   and compares records, output memory, HARQ regions and sequence
                   numbers
upset injector     ``mnc_tb_upset.svh``. Flips one bit of a RAM model through its
                   ``flip_bit`` function, or one bit of any flop by forcing the
                   flipped value of its variable just after a falling edge and
                   releasing it at once, so the flop holds the wrong value until
                   its next write. The flops come from the generated include
                   ``mnc_tb_upset_flops.svh``
tests              ``mnc_tb_tests.svh``, ``mnc_tb_upset_tests.svh``,
                   ``mnc_tb_fault_tests.svh``, ``mnc_tb_abort_tests.svh`` and
                   ``mnc_tb_codec_tests.svh``, one test a run, selected by
                   ``+test=NAME``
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
  the model (255 for every job that ran without a fault), CORRECTED and
  UNCORRECTABLE with 0 unless the test injects an error, and RETRIES with
  the number of blocks that the model decodes to a converged word with a
  failing CRC, each of which is decoded once more.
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

Status is the result of the last run against the integrated ``mnc_top``
in the simulator. A failing test is listed with its cause under Known
issues. The coverage chapter gives the tests that fail or cannot run in
the coverage build.

====================== ================================================================ ======
test                   what it checks                                                   status
====================== ================================================================ ======
smoke                  one BG2 Zc 16 job: AXI traffic, a record, output bytes           pass
cases                  the generated cases of ``dv/tests/cases/decode_list.txt`` (BG1   pass
                       and BG2, Zc 4 to 384, Qm 2 to 6, fillers, Ncb with rv3,
                       repetition, C 2), against the model and against the transmitted
                       block
lift_sizes             BG1 and BG2 at Zc 2, 15, 52 and 384, each with a noisy all-zero  pass
                       codeword and with random LLRs
fillers                K' < K on BG1 Zc 52 and BG2 Zc 26, rv0 and rv1                   pass
ncb_rv3                limited Ncb with rv3 so that selection wraps at Ncb, Qm 6 and 4  pass
repetition             E > Ncb − F with input values near saturation                    pass
crc_single             C = 1 with CRC24A and with CRC16                                 pass
multi_cb               C = 4 with E0 and E1 and an input start at an odd byte, and C =  pass
                       3
first_block            the same input decoded twice after power-up, both equal to the   pass
                       model and to each other
back_to_back           six jobs of two blocks, rv0 and rv3, with CTRL.OVERLAP set and   pass
                       then clear
priority               jobs in all four queues, dispatched by priority after the entry  pass
                       already presented
queue_full             16 pushes, a refused 17th push, OVERFLOW, QUEUE_OVERFLOW,        pass
                       QUEUE_SEQ unchanged
queue_full_dispatch    one queue filled to 16 entries with dispatch off, then dispatch   pass
                       on and DESC_PUSH to that queue in every APB transfer (16
                       pushes) or in every second one with the tag rewritten in
                       between (10 pushes), after six start delays, over all four
                       queues. Every push answer must follow the full rule, by which
                       a push whose first access cycle is that of a dispatch read of
                       the full queue, or the cycle after it, is refused with
                       OVERFLOW. Pushes must meet every offset from -2 to 3 cycles of
                       such a read. Every accepted push posts exactly one INVALID
                       record with its tag, in sequence order per queue, and
                       ECC_QUEUE stays zero. ``queue_full_dispatch@sva`` runs it with
                       the queue and push checkers of the formal chapter bound in
ring_full              24 records against a ring of 16, a refused tail write, no record pass
                       lost
ring_read_post         each word of a record read with its setup cycle in the cycle the pass
                       record is posted returns the word the RAM holds afterwards, and
                       ECC_RING stays zero
invalid                one descriptor per validation rule, the NCB rule also with Ncb   pass
                       equal to F (BG2 Zc 16, K' 32, F 128, Ncb 128), each INVALID
                       with the record fields of a refused job and without AXI
                       traffic, then a valid job that equals the model
slverr_single          one read SLVERR and one write SLVERR, each retried, job OK with  pass
                       no retry counted
bus_fault              two read SLVERRs, two write SLVERRs and a DECERR: FAULT with     pass
                       nothing outstanding, HALTED, IRQ FAULT, a later plain job runs,
                       a fenced job is ABORTED without AXI traffic
reset_traffic          reset during LLR reads, an APB read started in the cycle reset   pass
                       ends, reset values, then a new job
reset_first_write      an APB write in the first cycle after reset                      pass
registers              reset values, RO, unmapped, misaligned and partial-strobe        pass
                       accesses, THRESH order, RING_TAIL past the head
irq_coalesce           DONE after IRQ_COALESCE.COUNT records and after the age limit,   pass
                       W1C
irq_jobs               jobs read out from the interrupt instead of polling              pass
harq                   HARQ combine from stored regions with rv0, 2, 3 and 1, values    pass
                       near saturation, reads of the regions, write-back of the two
                       HARQ_STORE jobs compared with the model, and a failure when a
                       HARQ_STORE job makes no write-back command
harq_order             A (C = 1, HARQ_STORE) and B (rv2, combine and store) on one      pass
                       region, queued together with write responses 400 cycles late:
                       B's region equals the model's saturating sum and B reads only
                       after every earlier write in the region has its response. Two
                       combine jobs on distinct regions overlap (the later one reads
                       before the earlier one's last write response), two on one
                       region are ordered
harq_fault             two SLVERRs on one write-back burst of block 1 of a C = 3 store  pass
                       job: FAULT with HARQ_INCOMPLETE 1 and region 0 equal to the
                       model, the queued combine job ABORTED, a combine job pushed
                       before HALT_CLEAR ABORTED without AXI traffic, the same job OK
                       after HALT_CLEAR
dual                   dual-block mode with E0 and E1 in one pair, and C = 3            pass
watchdog               a stage stalled by memory latency: WATCHDOG log entries, FAULT   pass
                       within the bound, the next job runs
throughput             BG1 Zc 384, 46 layers, 8 iterations, latency 100, overlap on,    pass
                       random LLRs: each rate counts only if every block ended
                       unconverged after 8 iterations, status FAIL, no retry
throughput_steady      ten one-block jobs of the same shape, each rate taken from the   pass
                       posting of the second record to that of the tenth
throughput_store       the same with HARQ store (``+throughput_mode=2``)                pass
throughput_combine     the same with HARQ combine (``+throughput_mode=1``)              pass
iteration_cycles       cycles per iteration at Zc 384 for BG1 and BG2                   pass
seu                    upset campaign, see below (``+upsets=N``, 100 in the list)       pass
upset_readout          after the decoder wrote a converged block's hard decisions and   pass
                       before the check read them, one word is replaced by another
                       written word of the buffer (valid check bits, wrong data): the
                       block is decoded again, output equal to the model and to the
                       transmitted block, RETRIES 1
upset_tmr              six jobs, each run once without an upset to measure its own time pass
                       from push to posting and then again with one bit of one copy of
                       the job-control state flipped within the first 80 % of that
                       time. The upset must land before the record is written into the
                       ring, and the record and output must equal the model with
                       CORRECTED at least 1 and RETRIES 0
upset_queue            two bits flipped in the queue RAM word of the second of four     pass
                       queued descriptors: that push completes DESC_LOST with its
                       queue and sequence number, ECC_QUEUE counts it, the other three
                       run
upset_ring             two bits flipped in the second of four posted records: its ring  pass
                       read ends with PSLVERR, STATUS and IRQ_STATUS RECORD_LOST are
                       set, the other three records are read, so every sequence
                       number is seen or reported lost
upset_hold             job A (C = 1, a generated case) passes its check while AW and W  pass
                       ready are held low for 60,000 cycles, job B (C = 3) is queued
                       behind it: A's output equals the transmitted block
upset_reach            after one job, with the block held in reset, every flop          pass
                       variable of the generated list is flipped and flipped back in
                       one time step: each must hold both values after the release,
                       so the injector reaches every listed flop
upset_sched_double     BG2 Zc 96 on the noisiest channel of a few at which the model    pass
                       converges in three or more iterations. Two bits are flipped in
                       the first schedule word that is read twice within 2,000 cycles
                       (the decoder's stream). The job must end OK with the model's
                       output and record fields, RETRIES 1, CORRECTED 0 and
                       UNCORRECTABLE equal to the reads of the word before its
                       rewrite, the log must hold a SCHED and a DEC entry of
                       kind SCHED_ERR with the job's tag (the error and the aborted
                       decode), the RAM must be rewritten (16 or more writes) and the
                       word must be equal to the image again
upset_tmr_all          for every triplicated register of the flop list (any             pass
                       ``u_copyN.value_q``), one bit of one copy flipped during a BG2
                       Zc 16 job: record and output equal to the model, RETRIES as
                       expected. Whether CORRECTED, TMR_MISMATCH, an ECC count or
                       LOG_COUNT moved is printed for each register
upset_stream_pair      ``seu`` with 20 upsets in the flops of the two copies of the     pass
                       schedule stream (``+upset_prefix``), which are compared every
                       cycle: at least 99 % correct or retried
upset_sched_word       ``seu`` with 10 upsets in the held schedule read word and its    pass
                       parity: at least 99 % correct or retried
upset_wb_fifo          ``seu`` with 10 upsets in the pointers and count of the          pass
                       write-back piece queue of rate recovery: at least 99 % correct
                       or retried
upset_hd_fifo          ``seu`` with 10 upsets in the pointers and count of the          pass
                       decoder's read-out FIFO: at least 99 % correct or retried
upset_crc_fifo         ``seu`` with 10 upsets in the pointers and count of the output   pass
                       stage's output FIFO: at least 99 % correct or retried
upset_ratrec_tmr       ``seu`` with 20 upsets in the triplicated rate recovery state    pass
                       (load control, the two dividers, queue pointers): at least 99 %
                       correct or retried
upset_ratrec_data      ``seu`` with 20 upsets in the rate recovery registers that move  pass
                       data with parity (LLR, HARQ and write-back slices, buffer read
                       and write registers): at least 99 % correct or retried
upset_ratrec_dup       ``seu`` with 20 upsets in the stream engines, whose state is     pass
                       duplicated and compared and whose data carries parity: at least
                       99 % correct or retried
upset_dma_deliver      ``seu`` with 10 upsets in the DMA read delivery buffers and      pass
                       residue and in the write data buffer: at least 99 % correct or
                       retried
upset_xbits_ratrec     ``seu`` with 20 upsets in the stream engine registers that hold  pass
                       unknown bits in the campaign (``pend_q``, ``acc_data_q``,
                       ``u_run.queue_q`` and the two shadow copies), from a random
                       start state of ``mnc_top`` (seed 7), so that every bit is
                       known: at least 99 % correct or retried
upset_xbits_dma        the same for the DMA read output queue data and realign          pass
                       residue
upset_dec_lockstep     ``seu`` with 20 upsets in the two copies of the decoder's edge    pass
                       issue, write sequencer and iteration state, with
                       ``+expect_correct``: every upset ends correct
upset_dec_resync       ``seu`` (seed 5) with 12 upsets in both copies of the write      pass
                       sequencer's pop position (``pos_q``) and of the issue gate cycle
                       (``last_earliest_q``), with ``+expect_correct``: every upset
                       ends correct and no faulted job leaves the block wrong until
                       reset
upset_dec_look         ``seu`` with 20 upsets in the two copies of the decoder's        pass
                       scoreboard and in its record valid bits: at least 99 % correct
                       or retried
upset_dec_registers    ``seu`` with 20 upsets in the decoder registers that carry       pass
                       parity, a sum check or a second copy (read stages, forward
                       register, ``Q`` registers, held, running and normalized
                       records, both shifters and their checks, residue enables,
                       row parity, settled bits, largest message, read-out): at
                       least 99 % correct or retried
upset_dec_block        ``seu`` with 20 upsets in the decoder's triplicated block state  pass
                       and its check flag: at least 99 % correct or retried
upset_dec_shifter      one flip each in the decoder's read shifter data and control     pass
                       rank, row parity, settled bits and largest message, in the
                       cycle in which the decoder uses the register: every job ends
                       with the model's output and one retry more than the model's
upset_class_KEY        single upsets in one protected state class while a job runs,     see below
                       each checked against the rule of its class (see Directed
                       upsets)
upset_flops_UNIT       ``seu`` with 20 upsets in the flops of one unit (``regs``,       see below
                       ``dma``, ``ratrec``, ``sched``, ``dec``, ``crc``, ``fault``)
harq_slverr            one SLVERR on a write-back burst of block 1 of a C = 2 combine   pass
                       and store job (rv2): exactly two AW bursts cover the failing
                       beat, the job ends OK with RETRIES as the model's and
                       HARQ_INCOMPLETE 255, and every byte of both regions equals the
                       model's saturating sum
upset_rmw_word         one bit of the corrected bank word flipped at the write stage    pass
                       of a chunk while a BG2 Zc 20 combine and store job (C = 1, rv2)
                       loads: the load ends RETRY, the job ends OK with RETRIES 1, and
                       the region equals the model's sum
upset_wb_funnel        one bit of a write-back beat flipped before it leaves, in a BG2  pass
                       Zc 20 store job (C = 2, rv0): the write-back is sent again,
                       RETRIES 1, status as the model's, regions equal to the model
upset_split            in two BG1 Zc 24 jobs (C = 2): a split value flipped with its    pass
                       parity as the split register takes it, then one bit of the
                       split's checking copy while it waits for the engines; each job
                       ends OK with RETRIES 1 and the model's output
upset_tb_crc           in two BG1 Zc 24 jobs (C = 2): one bit of the shared CRC         pass
                       engines' next state flipped while they advance the TB CRC in
                       block 0's emit pass, then one bit of the checking copy's
                       register in an emit pass; each job ends OK with RETRIES 1 and
                       the model's output
upset_sched_repair     one bit flipped in schedule word 3 before a BG2 job, then the    pass
                       data of its repair flipped in the cycle of the write: the repair
                       is not written, the job ends OK with RETRIES 0, and the
                       scrubber writes the word back correctly within 30,000 cycles
upset_sched_state      ``seu`` with 20 upsets in the schedule unit's triplicated        pass
                       registers, the repair and read address registers and the
                       loader's staged word: at least 99 % correct or retried
upset_ratrec_rmw       ``seu`` with 20 upsets in the read-modify-write word, forwarded  pass
                       sum, stage flags, clear counter, activity flags, held events
                       and owed error counts of the channel buffer: at least 99 %
                       correct or retried
upset_wb_bytes         ``seu`` with 20 upsets in the write-back funnel bytes and their  pass
                       parity: at least 99 % correct or retried
upset_cfg              one bit flipped in each of the three copies of each              pass
                       configuration register while a job runs: the register reads
                       back unchanged, TMR_MISMATCH counts every flip, CFG_ERR and
                       STATUS.CFG_PARITY stay clear, nothing is logged and the job ends
                       as the model predicts; a staging word with one flipped bit sets
                       CFG_ERR.STAGE and STATUS.CFG_PARITY and refuses the push until
                       the word is written again
upset_desc_answer      four queued jobs, with one bit of the queue's answer register    pass
                       flipped while it is presented: a descriptor bit, the lost flag,
                       a parity bit and another descriptor bit; the first three jobs
                       complete as the model predicts; the fourth, whose queue RAM word
                       has one flipped bit, completes as DESC_LOST; ECC_QUEUE reads 4
                       corrected and 1 uncorrectable
upset_regs_tmr         one copy of each voted register class of the register unit       pass
                       flipped while a job runs: every flip is counted in TMR_MISMATCH
                       and the job ends as the model predicts
upset_log_forward      a fault log read that starts in the cycle in which the DESC_LOST pass
                       entry of a descriptor with two flipped bits in its queue RAM
                       word is written: the read
                       returns the new entry, also with one flipped bit of the
                       forwarded word at nine places (ECC_LOG counts one corrected) or
                       one flipped copy of the forward select (TMR_MISMATCH counts);
                       two flipped bits end with PSLVERR, zero data, RECORD_LOST and
                       one uncorrectable count; every entry then reads back from the
                       RAM
upset_output_retry     a BG1 Zc 24 job (C = 2) run six times, each with one upset in    pass
                       the output stage: a bit of the buffer input register flipped
                       while it is written into the hard-decision buffer (writes 1, 3
                       and 24), or a data bit of the output FIFO entry presented to the
                       DMA (beats 1, 4 and 7). Each flip must change the RAM write or
                       the presented beat, and the job must end with the model's output
                       and record and one retry or more
upset_wout_harq        a HARQ combine and store job (BG2 Zc 20, C = 2, rv2, Qm 4) run   pass
                       24 times, each with one flipped bit of the DMA W output queue
                       data (``u_dma.u_wr.u_wout.g_plain_data.storage_q``) in a cycle
                       of the upset-free run in which a W beat of a HARQ write-back
                       burst is presented, or the next such cycle. The bit is drawn
                       over the whole storage, and in every second run over the data
                       bits of the presented beat, found by its value. Each run must
                       end correct, or flagged and retried, a counted run must show
                       its burst sent again or a retry, and at least one run must be
                       counted. A clean combine job from another slot follows every
                       run and must equal the model. A wrong end or follow-up is
                       printed as a case, and the clean job is then run again after a
                       reset. Cycles in which the presented beat was held at the last
                       edge are left out (see the known issues).
                       ``codec_upset_wout_harq`` runs it in the codec build
upset_wout_harq_slverr ``upset_wout_harq`` with 8 runs (``+wout_slverr``) in which the  pass
                       first HARQ write burst takes one SLVERR and the flip is aimed at
                       the data of a presented beat of the burst sent again. The DMA
                       then ends the request with an error, so the job may end with
                       FAULT without a retry, but it must not end OK with wrong data or
                       write outside its regions, at least one run must end FAULT, and
                       every clean follow-up job must equal the model.
                       ``codec_upset_wout_harq_slverr`` runs it in the codec build
upset_judge_retried    a BG1 Zc 24 job (C = 2) under RETRY_LIMIT 0, run three times     pass
                       with one flipped bit of the output stage's buffer input
                       register at its first write into the hard-decision buffer:
                       each job must end FAULT with RETRIES 1 and a FAULT/RETRIES log
                       entry, which the upset judge must class as flagged and retried.
                       The follow-up job then runs as in the class tests
                       (``rerun_job``) and as in the campaign (``probe_job``), and the
                       end must stay flagged and retried. In the third run the memory
                       model answers a write of the follow-up job with DECERR, and the
                       judge must then call the end a lasting fault
fillers_qm             K' < K at every Qm (1, 2, 4, 6, 8) on both base graphs,          pass
                       repetition at Qm 1, 4 and 8, rv2 with a limited Ncb at Qm 2 and
                       6, and a C = 2 job at Qm 6 with unequal E
fillers_limit          fillers at the largest channel value beside saturated and        pending
                       noisy values, the cases of ``dv/tests/cases/limits`` (see
                       Limits of the decoder arithmetic)
harq_after_fail        a C = 2 store job whose random LLRs fail its CRCs, then an rv2   pass
                       combine and store job onto its regions, then an rv3 combine job
                       onto the sum: output and regions equal to the model
harq_zc384_qm8         BG1 Zc 384 at Qm 8: an rv0 store job, an rv2 combine and store   pass
                       job and an rv3 combine job on one region, queued together under
                       the memory's random latency and backpressure
dual_fail              dual-block jobs (BG2 Zc 64, C = 3) with random LLRs in block 0,  pass
                       1 or 2, and a BG1 Zc 48 pair whose second block fails: every job
                       has a failing block, output and records equal to the model
zmax96_bank_rmw        BG1 Zc 8 (K' 176, E 220) in the 96-lane build with clean LLRs    pass
                       (±20) of a py3gpp codeword: record, iteration count and output
                       equal to the model, output equal to the transmitted block
zmax96_harq_store      BG2 Zc 8 (K' 80, E 160) with HARQ_STORE in the 96-lane build:    pass
                       region equal to the model and to the combining rule worked out
                       in the test, so the 160 received positions hold ±20 and the rest
                       zero
zmax96_harq_combine    the same block combined onto a preloaded region near saturation  pass
                       and stored: region equal to the model's saturating sum and to
                       the combining rule worked out in the test
ncb_rv3_z384_wrap      BG1 Zc 384 store jobs whose second deinterleaver stream starts   pass
                       at k0 + E / Qm of 32768 or more (rv3 with Qm 2 and E 22544, rv3
                       with Qm 4, rv2 with Qm 2), clean LLRs: record, region and output
                       equal to the model, output equal to the transmitted block
ncb_fillers_wrap       store jobs with Ncb = K - 2 Zc, so that the fillers reach Ncb    pass
                       and k0 is a filler position: BG2 Zc 22 (K' 156, rv3, k0 132),
                       BG1 Zc 8 (K' 144, rv3, k0 128) and BG2 Zc 10 (K' 60, rv2, k0
                       40), each at Qm 8 and E 232 with clean LLRs of a py3gpp
                       codeword. The buffer holds no parity bit, so the blocks fail as
                       the model predicts. Descriptors accepted, records and regions
                       equal to the model, no assertion
ncb_fillers_zmax96     ``ncb_fillers_wrap`` in the 96-lane build                        pass
kprime_2zc             store jobs with K' = 2 Zc, so that the fillers start at position pass
                       0 and a stream that wraps at Ncb resumes at F: BG2 Zc 16 (K' 32,
                       F 128, Ncb 800) at rv0, Qm 2 and E 1600, the same block at rv2,
                       Qm 4 and E 1200 combined onto a staged region, and BG1 Zc 24 (K'
                       48, F 480) at rv3 with Ncb 1000 (k0 840), Qm 6 and E 1200, each
                       with clean LLRs of a py3gpp codeword. Records, regions and
                       outputs equal to the model, the rv0 and BG1 outputs equal to the
                       transmitted block
kprime_2zc_zmax96      ``kprime_2zc`` in the 96-lane build                              pass
zmax96_dual_pairing    dual-allowed jobs in the 96-lane build with CTRL.DUAL_EN set and pass
                       CTRL.OVERLAP clear, run one at a time: BG2 Zc 40 (C = 3), BG1 Zc
                       48 (C = 4) and BG1 Zc 24 must pair, and BG2 Zc 52, BG1 Zc 64,
                       BG2 Zc 96 (C = 3) and a Zc 40 job without DUAL_ALLOWED must not.
                       Block 1 and later blocks take E 6400, so a pair shows as the
                       last AR of block b + 1 before the first AW of the output of
                       block b, and a single block as the reverse. The model must pair
                       as ``Zc <= ZMax/2`` does, and records and outputs must equal the
                       model
zmax96_dual_harq       the same jobs with HARQ_STORE, the Zc 48 and Zc 52 jobs          pass
                       combining onto staged regions: pairing, records, outputs and
                       regions
zmax96_dual_boundary   the Zc 48 and Zc 52 jobs of ``zmax96_dual_harq`` alone, for CI   pass
zmax96_dual_overlap    the seven jobs pushed at once on three queues with CTRL.OVERLAP  pass
                       set, every other one storing: records, outputs and regions equal
                       to the model
harq_abort_reload      a BG1 Zc 16 store job (C = 3) faults on a DECERR of block 1's    pass
                       LLR read while block 0 is written back, as seen on the write
                       channel, and a BG2 job pushed behind it loads into the released
                       slot: FAULT with HARQ_INCOMPLETE 0, the second job equal to the
                       model, no assertion
harq_wb_overlap        store jobs under overlap whose write-backs meet decoder reads of pass
                       their own slot and of the other slot, as seen on the ports of
                       rate recovery: BG1 Zc 384 (C = 4, random LLRs) and BG1 Zc 208 (C
                       = 3, Ncb 12345) at full width, then BG1 Zc 192 (C = 4) and BG2
                       Zc 176 (C = 5, Ncb 7001) in dual mode, where the other half of
                       the slot also loads during a write-back. Records, outputs and
                       regions equal to the model
harq_wb_lengths        22 store jobs over Zc 2 to 384 (19 sizes that are not multiples  pass
                       of 32, on both sides of 192), every Qm and rv, fillers, limited
                       Ncb, most regions not a multiple of 16 bytes, repetition, and
                       dual pairs with a single last block: records, outputs and
                       regions equal to the model byte for byte, nothing written past
                       Ncb
harq_wb_stall          write-backs with AW ready at 35 %, W ready at 25 %, B valid at   pass
                       30 % and random stalls of up to 80 cycles on each: BG1 Zc 384 (C
                       = 3), BG2 Zc 96 in dual mode (C = 4), BG1 Zc 52 (Ncb 2345), BG2
                       Zc 7 in dual mode, and an rv3 job that combines onto the Zc 96
                       regions and stores the sum. Write-back beats must be held off,
                       and everything must equal the model
harq_wb_combine        store, combine and store, then combine onto the sum, each job    pass
                       pushed behind the one whose regions it reads: BG1 Zc 144 (C = 2,
                       F 44) with repetition and LLRs near saturation, and BG2 Zc 120
                       in dual mode (C = 3, F 30, Ncb 5003) with random LLRs. Combined
                       regions and outputs equal to the model
harq_wb_abort          a BG1 Zc 384 store job faulted by a DECERR in block 1's LLRs,    pass
                       and a BG2 Zc 48 dual store job faulted by two SLVERRs on the
                       last burst of region 0 under W ready at 30 %, each aborted
                       inside a region's write-back as seen on the ports of rate
                       recovery. A store job on the same regions is queued behind each,
                       and after HALT_CLEAR a job combines onto its regions and stores
                       the sum. FAULT with HARQ_INCOMPLETE at most the aborted block,
                       the regions below it and every later job equal to the model
harq_wb_quick          ``harq_wb_lengths`` with three rows (BG2 Zc 11 in dual mode with pass
                       Ncb 88, BG2 Zc 26 in dual mode, BG1 Zc 60 with Ncb 2777) under
                       AW ready at 50 %, W ready at 40 %, B valid at 50 % and stalls of
                       up to 20 cycles (``+wb_quick``), for CI
load_random_1          40 decode jobs in eight batches, drawn within the check table:   pass
                       both base graphs, Zc of every set up to 384, K' from 2 Zc to K,
                       Ncb of N, F + 1, K - 2 Zc, up to 2 Zc above it or between, Qm 1
                       to 8, rv 0 to 3, C up to 6 with E0 and E1 from below one column
                       to five passes of Ncb - F (at most 40,000 LLRs a job), dual
                       pairs, LLRs of a noisy zero codeword, random or saturating, the
                       input at any byte. About two thirds store their regions, and
                       combining jobs read regions near both limits or an earlier job's
                       stored regions of the same code. Each batch draws the read
                       latency (1 to 6, 1 to 128 or 40 to 400 cycles), AXI ready and R
                       valid, and switches dual mode and overlap. Records, outputs and
                       regions equal to the model
load_random_2          ``load_random_1`` with seed 2                                    pass
load_random_3          ``load_random_1`` with seed 3                                    pass
load_edge_fillers      store jobs where k0 and the fillers meet the buffer ends: k0     pass
                       among fillers that reach Ncb (BG2 Zc 22 rv3, BG1 Zc 384 rv3),
                       on the first filler of fillers that reach Ncb (BG1 Zc 16 rv2),
                       among fillers of a full buffer (BG1 Zc 12 rv1), on the first
                       position after the fillers (BG2 Zc 20 rv1), Ncb one above the
                       fillers' end (BG2 Zc 36), K' = 2 Zc at rv0, in a dual pair and
                       at Zc 384 with Ncb five above the fillers' end, and Ncb = F + 1
                       with K' = 2 Zc and 2 Zc + 1, so one position takes every value.
                       Several combine onto regions near both limits that hold -128.
                       Records, outputs and regions equal to the model
load_edge_lengths      store jobs with E of Ncb - 1, Ncb and Ncb + 1 without fillers,   pass
                       the same around Ncb and Ncb - F with fillers at Qm 1, Ncb - F
                       and one symbol either side at Qm 2, 4 and 6, Qm 8 with E / Qm
                       odd and a multiple of neither Zc nor 32 (E 808, 3400, 10184 at
                       Zc 52, 24008 at Zc 384, and a C = 2 job whose second block
                       starts mid-beat), repetition of four, three and a half and five
                       passes with saturating LLRs, and E of 200, 8 and 1, below one
                       column. Records, outputs and regions equal to the model
cover_sched_images     25 schedule images that each break one rule of the image check   pass
                       (header, layer and edge words), and DECERR on the header and on
                       the body: every load ends with SCHED_LOAD.ERROR and
                       SCHED_ERROR. A job pushed without a schedule waits for a good
                       load, a second SCHED_LOAD.START during a load ends with
                       PSLVERR, and a load during a decode waits for it
cover_sched_bg2_ranges a BG2 layer row of 44 and a BG2 edge column of 60, which lie     pass
                       inside the BG1 ranges: each load must fail
cover_checks           BG1 descriptors against the check table: K' + F != K (also       pass
                       where the sum wraps to K in 14 bits), Ncb just outside and at
                       its bounds, Zc 1 and 416, Qm 5, 7 and 15, bad E1 with E1_FIRST
                       below NUM_CB, E at Qm 8 and 1, and fields that a rule leaves
                       unread: INVALID with no access, or a record equal to the model
cover_halt             a fault halts dispatch: a fenced job behind it is aborted in     pass
                       flight, fenced and combining jobs are ABORTED at dispatch while
                       a plain one runs, HALT_CLEAR lets a fenced job run, a watchdog
                       trip under RETRY_LIMIT 0 faults, and a HARQ write DECERR faults
                       a store job and aborts the combining job queued behind it
cover_ring_wait        three running jobs meet a full ring with WDOG_LIMIT 0 and        pass
                       latency of 200 to 400 cycles: no record is lost, STATUS.BUSY
                       stays set, and all post once the ring is read
cover_unload_watchdog  output writes held for 1.5 WDOG_LIMIT: the job ends OK with a    pass
                       CRC/WATCHDOG entry and a retry. Held with RETRY_LIMIT 1, the
                       job faults with FAULT/RETRIES and posts without the output
                       stage's idle report, and a reset clears the block
cover_decode_retry     two bits of every P RAM word toggled every 50 cycles during      pass
                       decodes: a job faults with FAULT/RETRIES after its retries, and
                       a HARQ_STORE job faults
cover_channel_retry    two bits of every channel-buffer word toggled every 40 cycles:   pass
                       a BG1 job and a HARQ combine and store job each fault under
                       RETRY_LIMIT 1, and a later job ends OK
cover_withdraw_load    a BG2 Zc 16 job (C = 3) with input reads answered after 2,000    pass
                       cycles faults on its first load trip under WDOG_LIMIT 300 and
                       RETRY_LIMIT 0 while the load of block 1 waits, with a
                       RATREC/WATCHDOG and a FAULT/RETRIES entry, and a later job
                       ends OK
cover_withdraw_decode  the same with a BG1 Zc 64 job (C = 2) decoding 30 iterations     pass
                       against WDOG_LIMIT 2,000 while block 1 waits for the decoder:
                       FAULT, a DEC/WATCHDOG entry
cover_withdraw_wb      the same with a HARQ_STORE job (C = 3) whose writes are held,    pass
                       so that the write-back of a later block waits: FAULT, a
                       FAULT/RETRIES entry, and a reset clears the output stage
cover_withdraw_unload  the same with a C = 2 job whose output writes are held and a     pass
                       plain job queued behind: both FAULT, and the job behind has
                       its own CRC/WATCHDOG and FAULT/RETRIES entries
cover_hd_retry         four bits of every hard-decision buffer word, two in each        pass
                       half, toggled every 30 cycles: a BG2 Zc 256 job faults after
                       its retries under RETRY_LIMIT 1 with CRC/ECC_UNCORR and
                       FAULT/RETRIES entries, and a later job ends OK
cover_unload_encode    an encode job (BG1 Zc 384, C = 8) as the oldest job and a        pass
                       decode job behind it, every write held for 2.5 WDOG_LIMIT once
                       the decode unloads: the decode job has a CRC/WATCHDOG entry
                       and a retry, and both end OK (codec build)
error_charge           job A (BG1 Zc 24, C = 2) and job B (BG2 Zc 16) in flight         pass
                       together, A as job 0 and B as job 1, with write responses
                       3,000 cycles late so that A is posted after B has decoded.
                       As B's schedule stream opens, one bit is flipped in three words
                       of the BG2 layer table (found from the first reads of an earlier
                       BG2 stream), and 40 cycles later one copy of three triplicated
                       schedule registers is flipped in one cycle. Every flipped word
                       must first be read while B's stream is open, B's CORRECTED must
                       be exactly 6 and A's 0, both records otherwise as the model's
error_charge_banks     the same pair with B a BG2 Zc 192 job. Once B is loaded, one     pass
                       bit is flipped in column 5 of banks 0 to 3 of its channel-buffer
                       slot, so each decoder read of that column meets four corrected
                       words in one cycle. B's CORRECTED must be four per read of the
                       column seen at the rate recovery port, and A's 0
abort_idle             a job faults on two read SLVERRs of its input while the output     pass
                       stage's idle report is held low until the record: the record
                       within 8 + WDOG_LIMIT cycles of the abort (WDOG_LIMIT 1,000)
                       and a FAULT/WATCHDOG log entry
abort_idle_bound       the same fault twice. With the idle report held low the record   pass
                       must come 7 + WDOG_LIMIT to 8 + WDOG_LIMIT cycles after the
                       abort, with a FAULT/WATCHDOG entry. With the idle report
                       released 200 cycles after the abort the record must follow the
                       release, before the bound, without that entry
abort_idle_dma         as ``abort_idle_bound`` at WDOG_LIMIT 4,000, with the DMA's idle  pass
                       report held low on its net into job control instead, and a
                       third round held like the first: a BG1 Zc 44 job (C = 3,
                       HARQ_STORE, random LLRs) under write responses 300 cycles late
                       whose third block's input read meets two SLVERRs while the
                       second block decodes and writes back, so the DMA must report
                       work of the job at the abort. Every round must also log the
                       fault itself (RATREC, SLVERR, the block), the units must
                       report idle for the job once the record is read, and after
                       HALT_CLEAR a clean job must equal the model
abort_idle_ratrec      the same with the idle report of rate recovery                   pass
abort_idle_dec         the same with the idle report of the decoder                     pass
error_count_halves     a BG2 Zc 256 job whose first hard-decision buffer word takes one  pass
                       flipped bit in each half once written: CORRECTED must be two for
                       every read of the word by the output stage before it is written
                       again (both halves are corrected in one cycle).
                       ``error_count_halves_double`` flips two bits in each half:
                       UNCORRECTABLE two per read, CORRECTED 0, the block decoded again
                       and the record otherwise as the model's
reset_decode           four BG1 Zc 64 jobs (C = 2, random LLRs) under latency 100 to    pass
                       128, ready and valid at 50 % and write responses 300 cycles
                       late. Reset is asserted while a decode stream is open and reads
                       and writes are outstanding on AXI. The schedule load starts in
                       the first cycle after the block leaves reset and a new job is
                       pushed at once: its record, sequence number and output equal the
                       model's. ``reset_decode_random`` runs it from a random start
                       state
upset_fifo_readout     single flips in the count and pointers of the decoder's read-out pass
                       FIFO (``u_dec.u_ctl.u_readout.u_hd_fifo``, ``+fifo=readout``).
                       Count bit 1 is flipped in the idle block, and a BG1 Zc 24 job
                       (C = 2) follows. Four more jobs each take one flip while the
                       FIFO holds entries: count bits 1 and 0, bit 0 of the write
                       pointer and the read pointer's wrap bit, spread over the first
                       half of the cycles in which the upset-free run held entries. The
                       FIFO must raise ``error_o`` after each flip. Every job must end
                       correct, or flagged and retried with a correct clean job after
                       it (recovered rule). WDOG_LIMIT is 2,048 cycles
upset_fifo_crc_out     the same for the output FIFO of the CRC unit                     pass
                       (``u_crc.u_out_fifo``, ``+fifo=crc_out``) under the detected
                       rule, so at least one flip in a job must also be flagged or
                       retried
upset_fifo_sched       the same for the FIFOs of both copies of the decoder's schedule  pass
                       stream (``u_sched.u_stream.g_copy[0]`` and ``[1]``,
                       ``+fifo=sched``), detected rule
invalid_short_kprime   decode descriptors with C = 2 and K' of 24 or less (BG2 Zc 2 K'  pass
                       20, Zc 3 K' 24): INVALID with no AXI transfer and the record of
                       a MAX_ITER 0 descriptor of the same shape, which runs first. K'
                       25 at Zc 3 is accepted and equals the model
retry_limit_small      96-lane build, RETRY_LIMIT 2, WDOG_LIMIT 450, a BG2 Zc 6 job     pass
                       whose input read is answered after 3.5 WDOG_LIMIT: FAULT with
                       RETRIES 3, LOG_COUNT 4, the newest entry FAULT/RETRIES of block
                       0 and the others RATREC/WATCHDOG, then a job at normal limits
retry_limit_max        the same with RETRY_LIMIT 255 and the answer after 256.5         pass
                       WDOG_LIMIT: FAULT with RETRIES 255 after the 256th trip,
                       LOG_COUNT 257
dual_split             dual-block pairs at BG2 Zc 8, BG1 Zc 24 and BG2 Zc 48, E0 2000   pass
                       and E1 about 1,250, from noisy zero codewords whose mean is
                       raised until the model stops the two blocks in different
                       iterations: records and output equal to the model
macros_smoke_zmax96    ``smoke`` in the 96-lane build with the RAMs on the kit's SRAM   pass
                       models (``dv/tb/tb_macros_zmax96.f``)
macros_smoke           ``smoke`` in the 384-lane build with the SRAM models             pass
                       (``dv/tb/tb_macros.f``)
macros_dual            ``dual_split`` in the 384-lane build with the SRAM models        pass
apb_regfile            200 random register operations back to back and 200 with up to   pass
                       four idle cycles before each transfer, under the noise mode of
                       the APB host: writes of the read-write registers and staging
                       words, THRESH in and out of order, writes to read-only,
                       unmapped and unaligned addresses and with partial strobes, and
                       writes of the clear registers, each read back by the next
                       transfer and compared with the register map, then one BG2 Zc
                       16 job. Every read must return the map's value, every transfer
                       must end with PSLVERR exactly where the register chapter lists
                       it, ``irq_o`` must stay low, and the APB phase check must pass
apb_effects            two rounds, back to back and with gaps of up to three cycles,    pass
                       under the noise mode. With dispatch off, each DESC_PUSH
                       (including two in successive transfers) is followed by reads
                       of QUEUE_STATUS and QUEUE_SEQ, which must show the push, and of
                       STATUS.BUSY. A queue is filled to 16, and the 17th push must end
                       with PSLVERR and set OVERFLOW and IRQ_STATUS.QUEUE_OVERFLOW
                       without a push. Refused writes (partial strobe, unaligned
                       address, read-only register, THRESH out of order) must leave
                       the register and the queues as they were. RING_TAIL writes past
                       the head, with partial strobes and at unaligned addresses are
                       refused, and each accepted tail must read back at once. A job
                       faulted by a DECERR must set HALTED, IRQ_STATUS.FAULT and
                       LOG_COUNT, with its tag in the first log entry. The LOG_COUNT,
                       HALT_CLEAR and IRQ_STATUS clears must be refused with partial
                       strobes and at unaligned addresses, and each accepted clear must
                       be seen by the next read. QUEUE_OVERFLOW and FAULT are each
                       masked and enabled again in IRQ_ENABLE and then cleared, and
                       ``irq_o`` must change in the cycle after the first access cycle
                       of each of these writes. The phase check must pass, and the
                       records must follow the pushes in order per queue
apb_queue_fill         two jobs run with their writes held while dispatch is off and    pass
                       queue 2 is filled to 16 entries (four of them jobs that run),
                       each push checked by the reads of QUEUE_STATUS and QUEUE_SEQ
                       that follow it. The 17th push must be refused with OVERFLOW and
                       the interrupt. Dispatch is then enabled, and 300 more pushes go
                       to queue 2, past sequence number 255, with the ring read only
                       every 40 pushes and after a refused push, so the queue keeps
                       filling up. A push must be accepted when the QUEUE_STATUS read
                       before it showed fewer than 16 entries, and a refused push must
                       set OVERFLOW and leave QUEUE_SEQ unchanged. Every record must
                       match its push, and the sequence numbers of each queue must
                       follow each other. The host runs in the noise mode with gaps of
                       up to two cycles
====================== ================================================================ ======

The throughput and iteration tests fail when a figure misses its target
or was not taken (see Measured figures).

Limits of the decoder arithmetic
--------------------------------

Two tests drive the decoder's arithmetic to the limits given in the decoder
arithmetic chapter, bit-exact against the model: ``dec@limits`` in the
decoder unit testbench (``dv/unit/dec/tb.f``, ``+limits``) and
``fillers_limit`` at the top level (``+test=cases`` on the folder
``dv/tests/cases/limits``). The decoded values are compared through the hard
decisions, the iteration counts and the convergence flags. Each run of
``dec@limits`` prints the extremes that the model reached, and it fails when
a limit is not reached in both signs, so that a change of the stimulus or of
the arithmetic cannot leave the test passing without reaching the limits.

======================== ============================================================ =======
test                     what it checks                                               status
======================== ============================================================ =======
``dec@limits``, P        channel values of magnitude 127 with random signs (BG1 Zc    pending
                         384, BG2 Zc 52) and with one in six negative (BG1 Zc 64, BG2
                         Zc 384), 4 iterations, with the α code 15 in every class and
                         bin and with the reset codes. The model must hold ``P`` at
                         ``+V_max`` and at ``-V_max`` in some values from the end of
                         iteration 3 to the end of iteration 4
``dec@limits``, residue  BG2 replaced by nine layers with shift 0 on every edge, so   pending
                         that each row decodes a small graph of its own, and the α
                         code 15 in every class and bin. Layer 1 reads column 2 by
                         residue behind the write of layer 0. In iteration 2 the
                         message of layer 0 to column 2 turns from ``-L_max`` to
                         ``+L_max`` or back, because layers 4 to 6 have turned the
                         sign of column 3 after layer 0 read it, and column 2 is
                         saturated before layer 0 reads it, so the residue is ``±2
                         L_max`` and layer 1 writes ``±(V_max + 3 L_max)``. In two of
                         the four row patterns the residue decides the sign of the
                         written value. Zc 4, Zc 384 and a Zc 192 pair, each with 2
                         and 5 iterations. The residue and the sum are formed from
                         the model's records after iteration 1 and after iteration 2
                         and must reach the limits of the arithmetic chapter, ``±2
                         L_max`` and ``±(V_max + 3 L_max)``
``dec@limits``, α codes  every α code from 0 to 15 in every class and bin in turn,    pending
                         with pairs of BG2 Zc 16 and BG1 Zc 24 and a strong BG2 Zc 52
                         zero codeword with -127 in one lane of extension column 30.
                         Code 0 makes every message and the largest message zero, so
                         every extension lane is settled and the block must converge
                         in iteration 1 in the model. Each bit of the largest-message
                         register is sampled where an extension-parity column is
                         written after the layer's first write, and the run fails if
                         a bit holds the same value under every code
``fillers_limit``        BG2 Zc 20 (QPSK) and Zc 28 (256QAM, rv2, Ncb 1300) whose      pending
                         columns 6 to 9 hold fillers only, and BG1 Zc 48 (16QAM)
                         with 40 fillers, each received four to five times at high
                         SNR, so that every other channel value is at or near ±127
                         and ``P`` saturates in the first iteration. BG2 Zc 13 has
                         the same filler columns beside noisy values (Es/N0 -1 dB),
                         which take 8 to 10 iterations. Every filler reads as the
                         largest scaled channel value, ``127 · 2^f``
======================== ============================================================ =======

The row patterns of ``dec@limits`` were chosen with ``dv/gen/limit_lanes.py``,
which traces one row of the nine layers by the rules of the arithmetic
chapter, with the model's constants or others given as options, and prints
every residue read. The patterns reach both limits with two fractional bits
(``V_max`` 511, ``M`` 127, offset 5) and with one (255, 63, 2). With the
residue or the write sum held in one bit fewer than its range needs, the
traced rows end with a different sign in column 2, and with the narrow sum in
six other information columns too, so such a fault shows in the hard
decisions.

Codec build
-----------

The codec build of the testbench (file list ``dv/tb/tb_codec.f``) defines
``MNC_TB_CODEC``, which makes ``tb`` instantiate ``mnc_top`` with
``MncCfgCodec``. The build has its own generated flop list
(``dv/tb/mnc_tb_upset_flops_codec.svh``, written by ``make
upset-places-codec``, which ``make upset-places`` also runs), so its upsets
are drawn from flops, RAM places and triplicated registers as in the
decode-only build. The encode units are named ``enc``, ``ratmatch`` and
``crc_attach`` in it. The RAM table of the injector adds the two codeword
buffers of the encoder, the two banks of the rate matcher's packed buffer
and the buffer of the CRC attach stage. With ``MNC_TB_NO_FLOP_TABLE`` the
codec build leaves the list out and draws from RAM places and triplicated
registers only.

The expected output of an encode job comes from
``dv/gen/gen_codec_cases.py``, which writes one folder per case into
``dv/tests/cases/codec`` with these files:

============== =================================================================
file           content
============== =================================================================
``params.txt`` the descriptor fields, ``A``, the input offset and the byte counts
``tb.hex``     the transport block followed by its TB CRC (``A + L_TB`` bits).
               Its first ``A / 8`` bytes are the job's input, and all of it is
               the output of a decode job of the encoded stream
``out.hex``    the rate-matched stream of all blocks
============== =================================================================

The CRCs, the encoder and the rate matcher are py3gpp's, with the block
split and bit order of the interface chapter. ``codec_list.txt`` names the
17 directed cases and ``random_list.txt`` 12 random ones, drawn once with a
fixed seed from BG1 and BG2 at ``Zc`` up to 208, with ``C`` up to 3, every
``Qm``, every ``rv``, a limited ``Ncb`` in about half of them and an input
offset of 0 to 15 bytes.

For an encode job the scoreboard expects exactly ``ceil(B / 8)`` bytes at
OUT_ADDR, equal to the stream, and no write outside them. The record must
have status OK, op 1, TB_CRC_OK 1, FIRST_FAIL_CB and HARQ_INCOMPLETE 255,
and MAX_ITER_USED, TOTAL_ITER, CB_CRC_FAIL, UNCONVERGED, CORRECTED,
UNCORRECTABLE and RETRIES zero, unless the test injects an error.

=========================== ================================================================ ======
test                        what it checks                                                   status
=========================== ================================================================ ======
codec_smoke                 VERSION.ENCODER 1, one BG1 Zc 64 encode job with AXI traffic     pass
codec_cases                 the 17 directed cases queued on two queues: BG1 and BG2, Zc 2,   pass
                            3, 22, 24, 36, 40, 44, 52, 56, 64, 88, 104, 120 and 384 from all
                            eight lifting sets, fillers, limited Ncb with rv3 wrapping, Ncb
                            of ``K - 2 Zc`` with k0 among the fillers, rv 0 to 3, every Qm,
                            C of 2, 3 and 8 with E0 and E1, CRC16 and CRC24A, E not a
                            multiple of 8, input at byte offsets 1, 3 and 7. No read burst
                            of a job starts outside the beats of its transport block
codec_ncb_fillers_wrap      two encode jobs with Ncb of ``K - 2 Zc``, so that the fillers    pass
                            end the circular buffer, and k0 among them: BG2 Zc 22 with
                            ``F = 68``, rv3 and Qm 8 (``bg2_z22_ncb_fillers_rv3``), and BG1
                            Zc 24 with ``F = 240``, rv2 at the first filler and Qm 2
                            (``bg1_z24_ncb_fillers_rv2``). The output must equal py3gpp's
                            stream, whose selection starts at position 0 and wraps twice
                            through the ``Ncb - F`` selectable bits. The test stops with an
                            error if a case no longer meets that condition
codec_loopback              five encode jobs, each output mapped to LLRs of magnitude 20     pass
                            (bit 0 positive, some with up to ±10 of uniform noise) and
                            decoded by a decode job: record OK and the decoded block equal
                            to the transport block and its CRC
codec_mixed                 a BG1 Zc 384 decode job (no early termination) alone and with    pass
                            three encode jobs of eight BG1 Zc 384 blocks queued behind it,
                            at 4 and 36 iterations: the cycles per iteration, from the
                            difference of the two spans to the interrupt of the decode
                            record, may be at most one cycle above the figure alone, and
                            the encode jobs must still write after the decode ends
codec_invalid               19 common rules (all of ``invalid`` except OP, MAX_ITER and      pass
                            HARQ_ADDR, which an encode job does not check) and the encode
                            rules (HARQ_COMBINE, HARQ_STORE, CRC16 with C = 2, A not a
                            multiple of 8 with C = 1 and 3, A = 0, A < 0), each INVALID with
                            op 1, the record fields of a refused job and no AXI access. The
                            last one has Ncb equal to F, with CRC16 and C = 1 (BG2 Zc 16,
                            K' 32, F 128, Ncb 128). Then an encode job with MAX_ITER 0, an
                            unaligned HARQ_ADDR and DUAL_ALLOWED set and a BG1 Zc 52 encode
                            job with fillers must run OK
codec_slverr                two SLVERRs on one output burst (FAULT with the record written,  pass
                            RETRIES 0), one on an output burst and one on the
                            input read (sent again by the DMA, RETRIES 0), two on one input
                            burst (FAULT with FIRST_FAIL_CB 0 and RETRIES 0), two on the
                            first output burst of a job (FAULT with FIRST_FAIL_CB 0 and
                            RETRIES 0, halted, no access outstanding), a fenced encode job
                            while halted (ABORTED, no access), then an encode job after
                            HALT_CLEAR
codec_reset                 reset while two encode jobs write, an APB read started in the    pass
                            cycle reset ends, reset values, then an encode job
codec_reset_decode          ``reset_decode`` in the codec build, with an encode job (BG1 Zc  pass
                            44, C = 3) held by the encoder at the reset and an encode job
                            pushed after the new decode job
codec_watchdog              AXI latency 3,000 with WDOG_LIMIT 400 and RETRY_LIMIT 1: the     pass
                            encode job (C = 3) ends FAULT within the encode and abort
                            bounds of the job control chapter plus 200 cycles, with
                            RETRIES 2 and two WATCHDOG log entries of encode stages, and
                            the next encode job runs
codec_fence                 an encode job with FENCE queued behind a decode job with write   pass
                            responses delayed by 400 cycles: its first read follows the
                            decode job's last write response
codec_ncb_fillers_dec       ``ncb_fillers_wrap`` in the codec build                          pass
codec_back_to_back          ten encode jobs queued on one queue while dispatch is off, drawn pass
                            at random from the directed and random cases with the base graph
                            alternating and Zc and Qm changing from job to job: each job's
                            first read follows the previous job's last write response, and
                            the records post in push order
codec_priority              three encode jobs on queue 3, one on queue 2 and decode jobs on  pass
                            queues 1 and 0, queued while dispatch is off, post by queue.
                            Then a decode job of queue 0 pushed while an eight-block encode
                            job of queue 3 runs reads before the encode job's last write
                            response, and a decode job of queue 0 overtakes an encode job of
                            queue 3 pushed ahead of it
codec_abort                 three rounds of an eight-block BG1 Zc 384 encode job with two    pass
                            SLVERRs on one burst of a random block (1 to 6), twice on the
                            transport block read and once on the output: FAULT with
                            FIRST_FAIL_CB the block and RETRIES 0, no access for 2,000
                            cycles after the record, halted. Behind it either a fenced
                            encode job (ABORTED, no read) or a decode job without fence in
                            the other job context (exact against the model), and after
                            HALT_CLEAR the same encode job runs exact
codec_fence_encode          with write responses delayed by 400 cycles, a fenced encode job  pass
                            and a fenced decode job each behind an encode job: the first
                            read follows the encode job's last write response
codec_tbin_retry            with a fixed read latency of 100 cycles: two bits of a waiting   pass
                            beat of block 2 of an eight-block Zc 384 job flipped in the CRC
                            attach buffer (StageRetry, ECC_UNCORR), one bit of the word
                            register while block 2 waits for the encoder (StageRetry,
                            PARITY), one bit of the first CRC copy's block CRC while block 1
                            of a three-block job is read (StageRetry, SELF_CHECK): each job
                            OK with RETRIES 1, its output equal to py3gpp and a fault log
                            entry of unit CRC with the kind and block
codec_enc_retry             one bit of the encoder's core row sums flipped while the first   pass
                            pass adds the core rows of a BG1 Zc 384 block: OK with RETRIES
                            1, output equal to py3gpp and a fault log entry of unit ENC,
                            kind SELF_CHECK, block 0
codec_rm_refill             one bit of a rate matcher fill copy flipped while a block is     pass
                            filled: the driving copy's accumulator in block 2 of an
                            eight-block Zc 384 job, the checking copy's ``cols_done_q`` in
                            block 1 of a three-block job (the copy ends early) and the
                            driving copy's ``filled_q`` in block 0 of a BG2 job. Each job OK
                            with RETRIES 1, its output equal to py3gpp and a fault log entry
                            of unit RATMATCH, kind SELF_CHECK, with the block
codec_ring_full             the ring filled with 16 INVALID encode records, then two encode  pass
                            jobs: both outputs complete and equal to py3gpp while the ring
                            stays full, no RECORD_LOST, and both records post once the ring
                            is read
codec_upset_flops_encode    the codec campaign below with 30 flop upsets in the encode units pass
                            (enc, ratmatch, crc_attach) and encode jobs only
codec_upset                 40 encode jobs of four cases, each with one bit flipped in a     pass
                            codeword buffer, a packed buffer bank or the CRC attach buffer
                            (RAM uniform, then word and bit uniform) at a random cycle in
                            the first 90 % of the case's upset-free time: output equal to
                            py3gpp with status OK, or FAULT. Any other outcome or no record
                            fails
codec_random                14 jobs, about two thirds encode jobs of the random cases and    pass
                            one third decode jobs, on random queues with a random
                            CTRL.OVERLAP, from a random start state of ``mnc_enc`` (seed 3)
codec_random_top            the same from a random start state of ``mnc_top`` (seed 5)       pass
encode_invalid_decode_only  decode-only build: VERSION.ENCODER 0, encode descriptors with    pass
                            C = 1 and 3 end INVALID with no AXI access, a decode job runs
codec_stream_decode         decode-only build: the expected streams of the eight directed    pass
                            cases whose selection reaches the systematic bits, mapped to
                            LLRs of magnitude 20, each decode OK and equal to the transport
                            block, which checks the generator against the decoder and the
                            model
decode_parity_only          decode-only build: the stream of ``bg2_z40_qm1`` (BG2, rv1,      pass
                            extension parity bits only) must not end OK
upset_enc_fifo_idle         bit 1 of the count of the encoder's output FIFO                  pass
                            (``u_enc.u_out.u_fifo``) flipped in a decode job while the
                            encoder is idle, then two encode jobs of ``bg2_z104_ncb_rv3``
                            and one of ``bg1_z64_smoke``. The FIFO must raise ``error_o``,
                            and every job must end correct, or flagged and retried with a
                            correct clean job of its case after it
upset_enc_fifo_active       ``upset_fifo`` (see ``upset_fifo_readout``) on the encoder's     pass
                            output FIFO (``+fifo=enc_out``) with encode jobs of
                            ``bg2_z104_ncb_rv3``, recovered rule
codec_upset_fifo_readout    ``upset_fifo_readout`` in the codec build                        pass
codec_upset_fifo_crc_out    ``upset_fifo_crc_out`` in the codec build                        pass
codec_upset_fifo_sched      ``upset_fifo_sched`` in the codec build                          pass
codec_upset_fifo_enc_sched  ``upset_fifo`` on both copies of the encoder's schedule stream   pass
                            (``u_sched.g_enc.u_enc_stream``, ``+fifo=enc_sched``) with
                            encode jobs of ``bg2_z104_ncb_rv3``, detected rule
codec_upset_fifo_ratmatch   the same on the packer FIFO of both copies of the rate matcher's pass
                            stream (``u_ratmatch.u_stream.g_copy[0]`` and ``[1]``,
                            ``+fifo=ratmatch``)
=========================== ================================================================ ======

Every user of the shared FIFO takes its ``error_o`` as the loss of its
entries, and on that RTL every FIFO test passes (``make test`` on the
integration branch, seed 1, half size). Every flip raised ``error_o``, and every flip in an
idle block was followed by a correct job, ``upset_enc_fifo_idle``
included, the place of the codec campaign's miss on e72fb36. The four
flips in a job of each FIFO ended correct and counted: in the CRC unit's
output FIFO with RETRIES 1 (the emit pass repeated), in the decoder's
read-out FIFO with RETRIES 1 (the decode retried), in the encoder's
output FIFO with RETRIES 0 and CORRECTED 1 (the delivery restarted at
column 2), and in the schedule streams and packers with RETRIES 1 and
UNCORRECTABLE 1. The tests took 12 s to 101 s each (18 s to 147 s of
CPU) on a loaded machine.

``make test ONLY=codec_mixed`` measured 349.91 cycles per iteration for
BG1 Zc 384 alone and 349.72 with encode jobs. The spans contain the load,
decode and unload of the decode job. The decode stage (``dec_cmd`` to
``dec_done``) took 1,462 cycles at 4 iterations and 12,662 at 36, alone
and with encode jobs, in traced runs, which is exactly 350 cycles per
iteration. The figures move with the length of the load instead, which
depends on the order in which the memory returns the DMA bursts. Job
control holds the encode jobs' TB input during a decode's load, because
a shift of one cycle in the encode commands could otherwise lengthen that
load by 40 cycles at 36 iterations. A lower figure with encode jobs is
accepted.

``codec_tbin_retry`` and ``codec_enc_retry`` reach ``tbin_done`` and
``enc_done`` with ``StageRetry`` at the top, and ``codec_rm_refill`` reaches
``rm_done`` with ``StageFatal``, which the encoder's kept codeword turns
into a retry. The flipped places are named
by the generated flop list, and the beat buffer word is flipped only once
it has been written with the waiting block's beat. The tests assume that
block 2 of the Zc 384 job waits in the beat buffer while the encoder holds
blocks 0 and 1, which the retry count of the record confirms.

The seven directed cases with rv1 or rv2, and ``bg1_z384_c8`` (E below
K'), do not decode from their own stream and are left out of
``codec_stream_decode``. Three of them, of BG2 with a window of extension
parity bits only, end FAIL, because the decoder does not take an all-zero
core as converged when the received bits hold extension parity only
(decoder arithmetic chapter).

Under the present upset judge, the 51 tests of the list that use it
(``seu``, the ``upset_flops_UNIT`` and ``upset_class_KEY`` runs, the
other ``seu`` runs with a narrowed draw and ``codec_upset_flops_encode``,
without the ``_random`` copies) passed at full size on commit c9dd64e
(``make test`` with a list of those lines). Every one of their upsets
ended correct, none ended flagged and retried, and none left a lasting
fault. They were not run at the halved size of CI.

``upset_wout_harq``, ``codec_upset_wout_harq``, their ``_slverr`` lines and
``upset_judge_retried`` passed (seed 1, ``make test JOBS=2`` with a list of
those five lines). The first two gave the same draws and ends in both
builds. Of the 24 upsets of each, 15 were counted with CORRECTED 1, the burst
sent again (12 write bursts against 11) and the model's output, among them
all 10 aimed flips, and 13 of the 15 changed the presented beat. Bit 92
was counted in one of its four runs. The other 9 upsets ended correct
without a count. Every clean follow-up job equalled the model, no upset
met an unknown bit, and the runs took 439 s and 680 s (112 s and 301 s of
CPU) on a loaded machine. In ``upset_wout_harq_slverr`` and its codec
copy all 8 aimed flips changed the presented beat of the burst sent again
and ended the job with FAULT, CORRECTED 1, HARQ_INCOMPLETE 0 and 5 write
bursts, no retry and nothing written outside the job's regions. Every
clean follow-up job, which runs before the block is reset, equalled the
model. The runs took 45 s and 324 s (19 s and 176 s of CPU).

A single upset under the default RETRY_LIMIT of 2 is retried and then ends
correct, so the flagged and retried end needs a job that ends other than OK
after its retry. ``upset_judge_retried`` and
``upset_class_crc_input_limit0`` run under RETRY_LIMIT 0 for that reason.
They show that end and its follow-up jobs, and ``upset_judge_retried`` also
shows the lasting-fault end with a
follow-up job that the memory model makes fail. In ``upset_judge_retried``
each of the three jobs ended FAULT with RETRIES 1, UNCORRECTABLE 1 and a
FAULT/RETRIES log entry, and the judge gave flagged and retried after
``rerun_job`` and ``probe_job`` and a lasting fault after the follow-up
with the DECERR. It took 119 s (94 s of CPU).

Directed upsets
---------------

The ``upset_class`` test places single upsets in one protected state class
(``+upset_class=KEY``) while a job runs. It is listed once per class as
``upset_class_KEY``. The flops of a class are named by path prefixes in
``dv/tb/mnc_tb_upset.svh``, matched against the generated flop list, and a
flop belongs to the first class in the table below that names it. The
campaign uses the same table for its breakdown by class.

The job of the class is staged once and run without an upset. That run
records the cycles in which the trigger holds: the unit's ``idle_job_o``
shows work of the job, the AXI port has reads or writes outstanding or a W
beat presented, rate recovery takes an LLR beat, the CRC unit presents an
output beat, the decoder's schedule stream is open (``sched_stop`` low),
or, for ``job``, the record is not yet in the ring. The same
job, with the same input and HARQ bytes, then runs eight more times. Each
run takes one upset in a flop bit of the class, drawn with weight by bit
count, at one of the recorded cycles counted from the push, or at the
next cycle after it in which the trigger holds. An upset that meets an
unknown bit, or whose job posts its record before the trigger holds
again, changes nothing and is drawn again, unless the job went wrong.
WDOG_LIMIT is 8,192 cycles.

Each upset is first judged by the rule of the campaign (see Upset
campaign below). The clean follow-up of a flagged and retried run is the
same job from the same input and HARQ bytes, and when it is wrong the upset
is a lasting fault, which fails the class test. The block is reset after
every other end but correct. The upset must then meet the rule of its
class:

========= ================================================================
rule      every upset must end
========= ================================================================
counted   correct with RETRIES as the model predicts, and counted in the
          record's CORRECTED or UNCORRECTABLE, an ECC count, TMR_MISMATCH
          or LOG_COUNT
masked    correct with RETRIES as the model predicts
recovered correct, or flagged and retried
detected  correct, or flagged and retried, and at least one of the eight
          must be flagged or retried
live      as its unit requires, for each of eight upsets that a probe
          showed to be live (see below)
========= ================================================================

The live rule serves data that stay in a register for a few cycles, where
most random draws meet a value that is no longer used. Every run then
starts from reset, with the memory at a fixed latency of 24 cycles, in
order and without backpressure, so that two runs of the job see the same
states. The upset cycle is drawn from the cycles of the upset-free run
that lie within 2 cycles (boundary slices) or 8 cycles (stream engines)
of an LLR, HARQ or write-back beat of rate recovery, or, for the DMA read
delivery, from the cycles in which the DMA presents a read beat to a
client. In a probe run a known bit of the class is set to X at that
cycle, drawn again in the same cycle while the drawn bit is unknown, or
while it lies in the output queue of a DMA client that sees no valid beat
in that cycle, because such a queue is empty. The bit is live when an X
reaches an output of the unit or a channel-buffer write, or when the
probe's job ends other than clean. The outputs watched
in rate recovery are the done records, write-back data, error events,
handshakes and the lanes below Zc of a channel read. In the DMA they are
the read data valid bits, the data of a presented read beat, the error
event, the client handshakes and the AXI valid and ready signals that the
DMA drives. A second run from reset then flips the live bit at the same
cycle. A dead bit is drawn again, and so is a pair whose hash of the
unit's handshakes at the upset differs between the two runs. The run
fails when 48 draws per required upset give too few live ones.

A live upset in rate recovery must end flagged and retried, or correct and
counted. A live upset in the DMA read delivery must end correct, or flagged
and retried. Where it lies in a word under
SECDED (an entry of a client output queue, or the realign residue with its
parity and check bits) it must also be counted or retried, because the DMA
chapter requires such an upset to be corrected and counted. At least one
of the eight must be counted or flagged. A live upset in the W output
queue must end correct, or flagged and retried, be counted, and show either more AW
bursts than the upset-free run (the burst sent again, as the DMA chapter
requires for a spoilt W beat) or a retry in its record. The voted copies
of the delivery state and of the queue pointers leave no trace by design,
so an X there is normally outvoted. The probe of such a copy ends as dead once the
copy has read as known at three checks 8 cycles apart with no X at the
outputs, which saves running the rest of the job.

The rules follow the upset tables of the unit chapters. Voted state that a
chapter reports as a corrected event is counted, and voted state without
an event is masked. State under parity, duplication or lockstep is
detected, because an upset in a value that is no longer used changes
nothing and only one of the eight upsets has to meet live data. Decoder
state is recovered, because the decoder chapter relies on the CRC and a
second decode, and so is the DMA control state that the DMA chapter lists
as unprotected. The job is BG1 Zc 24 with C = 2 (plain) or BG2 Zc 20 with
C = 2, HARQ combine and store, rv2 and Qm 4 (HARQ), as in the campaign.
Flop paths are given below ``u_dut``.

==================== ================== ============================================ ===== ======== ========= ======
KEY                  class              flops under ``u_dut``                        job   trigger  rule      status
==================== ================== ============================================ ===== ======== ========= ======
``fault_state``      job-control state  every copy under ``u_fault``                 plain job      counted   pass
``err_events``       registered error   the two-copy event registers ``u_err_reg``   plain job      detected  pass
                     events             of the DMA and its engines, rate recovery,
                                        the schedule unit and the CRC stage
``regs_cfg``         configuration      the copies of ``u_regs.u_cfg.u_value``       plain job      counted   pass
                     registers
``regs_pointers``    queue, ring and    the copies of ``u_queue.u_push_count``,      plain job      counted   pass
                     log pointers       ``u_queue.u_pop_state``,
                                        ``u_ring.u_pointers``, ``u_log.u_pointers``
``dma_deliver``      DMA read delivery  ``u_dma.u_rd.u_deliver``                     plain DMA beat live      pass
``dma_read``         DMA read slots and the rest of ``u_dma.u_rd``                   plain reads    recovered pass
                     bursts
``dma_wout``         DMA W output queue ``u_dma.u_wr.u_wout``                        plain W beat   live      pass
``dma_write``        DMA write slots    the rest of ``u_dma.u_wr``                   plain writes   recovered pass
                     and bursts
``ratrec_load``      rate-recovery load ``u_ratrec.u_load``                          plain RATREC   masked    pass
                     control
``ratrec_engines``   rate-recovery      ``u_ratrec.u_engines``                       plain beat     live      pass
                     stream engines
``ratrec_slices``    rate-recovery      ``u_llr_skid``, ``u_harq_skid``,             HARQ  beat     live      pass
                     boundary slices    ``u_wb_skid``, ``split_q``,
                                        ``u_split_valid`` of ``u_ratrec``
``ratrec_wb``        rate-recovery      ``u_ratrec.u_wb``                            HARQ  RATREC   detected  pass 
                     write-back
``sched_streams``    schedule streams   ``u_sched.u_stream``                         plain stream   detected  pass
``sched_held``       schedule held      ``u_sched.u_held``                           plain stream   counted   pass 
                     state
``dec_scoreboard``   decoder scoreboard ``u_dec.u_ctl.u_look.u_sb``,                 plain DEC      recovered pass
                                        ``u_look.g_sb``, ``u_look.res_*``
``dec_record_valid`` decoder record     ``u_dec.u_ctl.u_look.u_tables.rec_valid_q``  plain DEC      recovered pass
                     valid bits
``dec_offsets``      decoder offset     the rest of ``u_look.u_tables``              plain DEC      recovered pass
                     tables
``dec_iteration``    decoder iteration  ``u_dec.u_ctl.u_iter``, or ``u_iter`` of     plain DEC      recovered pass
                     state              each copy in ``u_dec.u_ctl.u_lockstep``
``dec_sequencer``    decoder sequencer  ``u_dec.u_ctl.u_wseq``, the position, edge,  plain DEC      recovered pass
                                        issue address, cycle, state and gate
                                        registers of ``u_dec.u_ctl``, the rest of
                                        ``u_ctl.u_lockstep``, ``u_ctl.u_block``
``crc_tmr``          CRC block state    the copies of the seven ``mnc_tmr_reg``      plain CRC      counted   pass
                                        instances of ``u_crc``
``crc_input``        CRC hard-decision  ``u_crc.u_hd_buf.wr_bits_q`` and             plain hd write detected  pass
                     input              ``wr_parity_q``
``crc_check``        CRC block check    ``u_crc.block_crc_q``, ``u_check_shadow``    plain CRC      detected  pass
``crc_emit``         CRC emit path      ``u_crc.u_extract``, ``u_out_fifo``,         plain out beat detected  pass
                                        ``out_parity_q``
==================== ================== ============================================ ===== ======== ========= ======

In the runs of the two live classes of rate recovery (``make test
ONLY=upset_class_ratrec_engines`` and ``ONLY=upset_class_ratrec_slices``),
the stream engines flagged all 8 live upsets after 11 dead draws, and the
boundary slices all 8 after 50 dead draws, each live upset with a load or
write-back retry and the model's output. No pair diverged from its probe.
The two runs took 459 s and 457 s on a loaded machine.

``upset_class_dma_deliver`` runs under the live rule, because under the
detected rule none of its eight draws met a word that was read again. It
was run with ``make test ONLY=upset_class_dma_deliver`` with seed 1, and
the same line with seeds 2 and 3 was run by hand. All three passed, with 45, 116 and 100 dead draws, of
which 39, 96 and 78 were outvoted copies. Every one of the 24 live upsets
lay in an entry of client 0's output queue, showed an X at the read data
in its probe, and ended with the model's output and one corrected event
in the record. No pair diverged from its probe. The runs took 567 s,
846 s and 567 s (265 s, 265 s and 414 s of CPU) on a loaded machine.

``upset_class_dma_wout`` runs under the live rule, because under the
detected rule a half-size run could draw only entries that held no beat.
Under the live rule (``make test ONLY=upset_class_dma_wout``, seed 1) it
passed with 8 live upsets after 21 dead draws, 2 of them outvoted pointer
copies. Every live upset showed an X at the presented W beat in its probe,
and its flip ended with the model's output, CORRECTED 1 and three AW
bursts against two in the upset-free run. The run took 326 s (206 s of
CPU) on a loaded machine.

``upset_class_ratrec_wb`` runs 16 draws, all of them in CI (``whole``),
because the first eight draws of seed 1 meet only places that end correct
without a count (three entries of the pieces FIFO, three copies of the
voted control and two bits of the current word ``cur_q``), and the
detected rule then fails, at full and at half size. Of the 16 draws one
was counted and the other 15 ended correct.

On the branch that added them, ``upset_class_crc_input`` flagged 2 of 8
upsets (the rest hit the unused upper half of the register at Zc 24) and
``upset_class_err_events`` 3 of 8.

``upset_class_crc_input_limit0`` runs the ``crc_input`` class under
RETRY_LIMIT 0. The campaigns and the class runs take ``+retry_limit=N``,
which sets the register after each reset of the block. A flagged upset
then ends its job with FAULT and RETRIES 1, which the judge classes as
flagged and retried, and the class test runs its clean follow-up job. In its run (``make test
ONLY=upset_class_crc_input_limit0``, seed 1) 3 of 8 upsets ended flagged
and retried with UNCORRECTABLE 1, each followed by a correct clean job, and
5 ended correct without a count. The run took 120 s (115 s of CPU).

Upset campaign
--------------

The ``seu`` test runs a stream of jobs, one at a time, and injects exactly
one single-bit upset into each job at a random cycle within the first 90 %
of that job kind's upset-free duration. Five job kinds take turns: BG2 Zc 16
(C = 1), BG1 Zc 24 (C = 2), BG2 Zc 20 (C = 2, HARQ combine, rv2, Qm 4), BG2
Zc 192 (C = 1) and BG2 Zc 96 (C = 2, dual-block). Each kind first runs once
without an upset and must match the model exactly. WDOG_LIMIT is 8,192
cycles.

The upset is placed with weight by bit count over every RAM bit and every
flop bit of ``mnc_top``. With the present flop list these are
1,414,920 bits in the 36 RAM models and 143,938 flop bits in 1,856 flop
variables and array elements, so about one upset in eleven lands in a
flop. A flop-only campaign (``make seu-flops``) therefore runs beside the
full one. Within a RAM the
word and the bit are uniform, within a flop variable the bit. The copies of
the triplicated registers are flops of the list and are drawn like any
other flop. Four plusargs narrow the draw:

======================= =========================================================
plusarg                 draws only from
======================= =========================================================
``+upset_unit=UNIT``    one unit, by its instance name without ``u_`` (``regs``,
                        ``dma``, ``ratrec``, ``sched``, ``dec``, ``crc``,
                        ``fault``, ``rst_sync``)
``+upset_kind=KIND``    ``ram`` or ``flop``
``+upset_place=NAME``   one RAM group (``schedule RAM``) or one flop variable, by
                        the path that the campaign prints
``+upset_prefix=PATHS`` the flop variables whose path starts with one of the
                        comma-separated ``PATHS``
======================= =========================================================

The flop list ``dv/tb/mnc_tb_upset_flops.svh`` is generated by
``dv/gen/gen_upset_places.py`` (``make upset-places``). The script
elaborates the decode-only file list in Yosys (``read_slang`` with the
hierarchy kept, then ``proc``) and names every flop bit by the variable that
holds it. Where a port or wire shares the bit, the name ending in ``_q`` is
taken, and otherwise a name that is not a port. An unpacked array is split
into its elements, whose dimensions are read from the AST that slang writes,
because one force takes one element. The arrays inside the RAM models are
left to the RAM places and only counted, and the testbench stops when that
count differs from its own table of RAM models. The include must be written
again after every RTL change that adds, removes or renames a flop, because
the testbench does not build while it names a variable that is gone.
``upset_reach`` fails for a listed name that does not hold a flipped value,
which is the case for a wire that shares a flop's bits.

An upset meets the target when its job ends correct, or flagged and
retried with a correct clean job after it. Every other end is a miss. The
rule is the same in the decode and codec campaigns, the ``upset_flops_*``
runs and the class tests, and "correct or retried" in the test list
above names these two ends:

=================== ==========================================================
end                 condition
=================== ==========================================================
correct             output and HARQ bytes equal to the model, nothing written
                    outside the job's output and HARQ regions, and every
                    record field but CORRECTED, UNCORRECTABLE and RETRIES
                    equal to the model, so a job that was retried and then
                    delivered the model's result is correct
flagged and retried the record names the job and shows the upset (a status
                    other than the model's, or a nonzero CORRECTED or
                    UNCORRECTABLE), its status is not OK, its RETRIES is
                    above the model's (at least one), nothing was written
                    outside the job's regions, and the clean follow-up job
                    below is correct
wrong data          a miss: status OK with a wrong output byte or record
                    field, a write outside the job's regions, a record that
                    names another job, or a wrong result with the model's
                    status and nothing in the record
flagged without a   a miss: the record shows the upset but RETRIES is not
retry               above the model's (FAULT or DESC_LOST without a retry,
                    FAIL without a retry), or a ring read with PSLVERR and
                    RECORD_LOST, whose RETRIES cannot be read
lasting fault       a miss: flagged and retried, but the clean follow-up job
                    is wrong
hang                a miss: no record within twice the job's watchdog bound
=================== ==========================================================

Every job that ends other than correct or hung is followed by one clean
job of its kind, after HALT_CLEAR when the job faulted. The block is reset
after every miss and hang, so that one lasting fault is counted once and
not in every later job. A job that ends correct gets no follow-up job, so a
lasting fault that it left shows in the next job, and every miss line
therefore also names the previous upset. The block is not reset between
upsets otherwise, so damage that outlasts a job (a FIFO pointer, for
example) is seen by later jobs. When the follow-up job of a miss is wrong
as well, the miss line says so, because the cause may be this upset or an
earlier one.

Every upset prints one line with its place, word, bit and copy, its cycle,
the job and its end. A miss prints its end, its place, bit and cycle, the
job kind, the previous upset and the reason, with the record, the number of
wrong output and stray bytes and the record fields that differ.

A flip of a flop bit that holds an unknown value leaves it unknown and
changes nothing in the simulation. Such an upset is not counted when its
job ends correct or flagged and retried, and another upset is drawn in
the next job until the requested number has landed on known bits. Its line says "not
counted and drawn again". Its job gets no follow-up. When its job ends in
a miss or a hang, which an earlier upset must have caused, it counts with
that end. The campaign
fails when it needs more than four times the requested number of jobs
and 40 more.
The assertions inside ``mnc_top`` are turned off once the upset-free runs
are over, because an upset can break a handshake rule that an assertion
checks, and the outcome is judged by the record and the memory alone.
The test fails when fewer than 99 % of the upsets end correct or flagged
and retried. With ``+expect_correct`` it also fails when any upset ends
other than correct. It ends with one line per unit and per class with four
counts (correct, flagged and retried, miss and hang), one line per miss and
hang, one line with the number of upsets of each end, the number of
upsets that met an unknown bit, and the figure. A class is a RAM group, a protected flop class of the table
under Directed upsets, or the other flops of one unit.

``make seu`` runs the campaign outside the regression: 2,000 upsets
(``SEU_UPSETS``) split into two runs (``SEU_RUNS``) on the fixed seeds 1
and 2 (from ``SEU_SEED`` up), of which ``SEU_JOBS`` (by default all) run
side by side. ``make seu-flops``
runs 300 upsets in flops only (``+upset_kind=flop``) in the same way.
``scripts/seu_summary.py`` adds the runs up and prints the breakdown by
unit, by class and by end, every miss and hang with its place, bit, cycle
and reason, the upsets that met an unknown bit, the target (99 % of 2,000)
and the figure. It fails when a run has no final tally or end line, when a
line of the campaign is not understood, when the unit, class or end lines
do not add up to the totals, when fewer upsets were counted than requested, and when the
figure is below the target. The make target also fails when a run failed
or was stopped at its time-out of 21,600 s, after the summary is printed.

``make seu-codec`` runs the campaign of the codec build (test
``codec_seu``) in the same way, 2,000 upsets in two runs
(``SEU_CODEC_UPSETS``, ``SEU_CODEC_RUNS``, ``SEU_CODEC_JOBS``), and ``make seu-codec-flops``
runs 300 flop upsets. Its jobs alternate between the five decode kinds
above and four encode cases (``bg1_z64_smoke``, ``bg2_z56_c2``,
``bg1_z44_c3`` and ``bg2_z104_ncb_rv3``), one job at a time. An encode job
is correct when its output equals py3gpp's stream, nothing is written
outside it and its record is the OK record of an encode job. Otherwise it
is judged like a decode job. ``+seu_jobs=encode`` or ``+seu_jobs=decode``
runs one kind of job only. The summary is the one of ``make seu``.

``dv/tests.list`` runs every test but the two measurements, ``seu``,
``upset_reach``, ``upset_sched_double`` and ``harq_slverr`` once more
from a random initial state of ``mnc_top`` (name suffix ``_random``,
seed 7), with the same results as above. ``seu`` runs there with 100
upsets.

Measured figures
----------------

========================================================= =================== ==============
figure                                                    measured            target
========================================================= =================== ==============
BG1 Zc 384, two jobs of 4 unconverged blocks, first       3,141.2 cycles a    160 Mb/s
push to last record, ``throughput``                       block, 171.6 Mb/s
the same, second record after the first, ``throughput``   2,865.0 cycles a    160 Mb/s
                                                          block, 188.2 Mb/s
BG1 Zc 384, ten one-block jobs, unconverged, second to    2,864.0 cycles a    160 Mb/s
tenth record, ``throughput_steady``                       block, 188.2 Mb/s
the same with HARQ store, ``throughput_store``            3,144.2 cycles a    none
                                                          block, 171.5 Mb/s
the same with HARQ combine, ``throughput_combine``        3,604.6 cycles a    none
                                                          block, 149.6 Mb/s
cycles per iteration, BG1 Zc 384, job spans,              350.0               395
``iteration_cycles``
cycles per iteration, BG2 Zc 384, job spans,              227.5               246
``iteration_cycles``
cycles per iteration, BG1 Zc 384, worst decoder count,    350                 395
``dec_paths`` and ``dec@paths``
cycles per iteration, BG2 Zc 384, worst decoder count,    222                 246
``dec_paths`` and ``dec@paths``
DMA read rate at latency 100, ``dma_rate@1``              0.996 alone, 0.988  1 beat a cycle
                                                          with writes
rate recovery input at Zc 16 and above,                   15.83 LLRs a cycle  16 LLRs a cycle
``ratrec_rate@1``                                         at Zc 36 and Qm 1,
                                                          16.00 in 19 cases
single upsets ending correct, or flagged and retried,     2,000 of 2,000,     99 %
``make seu SEU_RUNS=4 SEU_JOBS=4`` (seeds 1 to 4, 500     100.00 %
each)
the same, ``seu`` as listed (100 upsets, seed 1)          100 of 100,         99 %
                                                          100.00 %
single flop upsets ending correct, or flagged and         300 of 300,         99 %
retried, ``make seu-flops SEU_RUNS=2`` (seeds 1 and 2,    100.00 %
150 each)
single upsets of the codec build ending correct, or       2,000 of 2,000,     99 %
flagged and retried, ``make seu-codec SEU_CODEC_RUNS=4``  100.00 %
(seeds 1 to 4, 500 each)
single flop upsets of the codec build ending correct, or  300 of 300,         99 %
flagged and retried,                                      100.00 %
``make seu-codec-flops SEU_CODEC_RUNS=2`` (seeds 1 and 2,
150 each)
========================================================= =================== ==============

``throughput``, ``throughput_steady``, ``iteration_cycles``,
``dec_paths``, ``dec@paths``, ``dma_rate@1`` and ``ratrec_rate@1`` print
each figure beside its target with the verdict ``met`` or ``MISSED``, and
fail when a target is missed or no figure was taken, for example when a
job posted no record. ``dec@1`` and ``dec@2`` judge the cycles per
iteration of their own Zc 384 decodes in the same way. The throughput and
iteration tests stage random LLRs, and a figure counts only when every
block of the measured jobs ended unconverged after the iterations of its
limit, with status FAIL and no retry, so that every layer of every
iteration ran.
``dma_rate@1`` and ``ratrec_rate@1`` miss their targets and are marked
``known`` in ``dv/tests.list``. The throughput, iteration, DMA and rate
recovery figures above were measured in the simulator on the RTL of
commit b92e41d.

The upset campaigns and the 100-upset ``seu`` test of the list ran on
commit b92e41d. Their breakdown is given in the fault-tolerance chapter
under Upset campaign. The ``seu`` test gave 100 of 100 correct, 19 of them
counted, and its upsets were the first 100 of seed 1 of ``make seu``.

One flip of the write pointer of rate recovery's write-back FIFO
(``u_ratrec.u_wb.u_pieces.wr_ptr_q``) leaves a lasting fault, in which
every later HARQ store job writes a wrong region with status OK until the
block is reset. It was met by a campaign that did not reset the block
after a miss, and is listed under known issues.

``iteration_cycles`` takes cycles per iteration as the difference of two
jobs with 4 and 12 iterations, early termination off, divided by 8. The
ring is polled every 32 cycles, so that figure is within about 8 cycles.
``dec_paths`` and ``dec@paths`` take the decoder's own count of each of
four iterations at Zc 384 and judge the largest. The DMA figure counts
read beats at the client over a 256 KB stream, and the rate recovery
figure counts the cycles from the fourth to the last input beat of a
block, each with no gaps and no backpressure.

Cover points
------------

The functional cover points are covergroups of the top-level testbench
(``dv/tb/mnc_tb_cover.svh``), built into each of its builds. A monitor in
``tb`` samples them from the APB transfers as the host sees them complete
and from ``irq_o``, so every test samples them, whatever task staged the
descriptor or read the record. It keeps its own copy of the staging words,
of CTRL.DUAL_EN, IRQ_ENABLE, IRQ_COALESCE and RING_TAIL from accepted
writes, of RING_HEAD from reads, and of the queue and sequence number of
every accepted push, and clears them on reset as the block clears its
registers. Field meanings are those of the descriptor, completion record
and register tables.

=================== =============================================================================
covergroup          sampled
=================== =============================================================================
decode_job_cover    on each DESC_PUSH without PSLVERR whose staged decode descriptor passes every
                    dispatch check of job control
encode_job_cover    the same for an encode descriptor, in the codec build only
record_cover        on each record, once all four of its words have been read without PSLVERR
                    from a slot between RING_TAIL and the last RING_HEAD read, once per posting
encode_record_cover on each record of an encode descriptor, in the codec build only
queue_cover         on each DESC_PUSH, and on each QUEUE_STATUS read for every queue whose LEVEL
                    is 16
ring_cover          on each RING_HEAD read
interrupt_cover     on each rise of ``irq_o`` while IRQ_ENABLE holds DONE alone
=================== =============================================================================

The bins are:

====================================== ==========================================================
cover point                            bins
====================================== ==========================================================
``*_job_cover.base_graph``             BG1, BG2
``*_job_cover.lifting_set``            ``ls0`` to ``ls7``, the set index of ``Zc`` in TS 38.212
                                       table 5.3.2-1 (``Zc = a 2^j`` with ``a`` 2, 3, 5, 7, 9,
                                       11, 13 and 15)
``*_job_cover.modulation``             Qm 1, 2, 4, 6 and 8
``*_job_cover.redundancy_version``     rv 0 to 3
``*_job_cover.graph_x_set``            base graph crossed with lifting set, 16 bins
``*_job_cover.qm_x_rv``                Qm crossed with rv, 20 bins
``decode_job_cover.filler_bits``       FILLER zero, or above zero
``decode_job_cover.circular_buffer``   NCB equal to ``N``, or limited below it
``decode_job_cover.harq_mode``         none, HARQ_COMBINE alone, HARQ_STORE alone, both
``decode_job_cover.block_mode``        single, or dual: CTRL.DUAL_EN last written as 1,
                                       DUAL_ALLOWED, ``Zc <= ZMax/2`` and NUM_CB of 2 or more
``record_cover.record_status``         OK, FAIL, INVALID, FAULT, ABORTED, DESC_LOST
``record_cover.retry_count``           RETRIES 0, 1, 2 or more
``record_cover.corrected_count``       CORRECTED zero, above zero
``record_cover.uncorrectable_count``   UNCORRECTABLE zero, above zero
``record_cover.iterations``            early (MAX_ITER_USED below MAX_ITER) or limit (equal), for
                                       OK and FAIL records of decode descriptors
``record_cover.block_mode``            the block mode of the descriptor, for the same records
``record_cover.mode_x_iterations``     block mode crossed with iterations, 4 bins
``encode_record_cover.record_status``  OK, INVALID, FAULT, ABORTED
``encode_record_cover.ring_state``     ``full``, the last RING_HEAD read before the record showed
                                       16 records
``queue_cover.priority_level``         queue 0 to 3 of the push
``queue_cover.queue_state``            ``full``, a refused push or a LEVEL of 16
``ring_cover.ring_fill``               ``(RING_HEAD - RING_TAIL) mod 32`` of 0, 1 to 15, or 16
``interrupt_cover.coalescing``         by count or by time
====================================== ==========================================================

The monitor reads the cause of a completion interrupt from the ring
pointers, because the port shows no count. It takes the interrupt as set
by the count when COUNT is 1 (or 0) or AGE is 0. Otherwise the interrupt is
set by the time when fewer than COUNT records can have been posted since
the previous completion interrupt, counted from the last RING_HEAD read
before that interrupt to the first one after this. An interrupt that these
reads do not decide is not sampled. The block mode of a descriptor takes
CTRL.DUAL_EN as written before the push, which equals its value at
dispatch in every test that changes it only while the queues are empty.
A refused push is counted as a full queue, although a staging word with a
parity error is refused as well. Only the flop upset tests, which CI does
not run, can make such a word.

The directed tests below were added for bins that the rest of the list
misses. They run in both ``make test`` and ``make coverage-ci``:

======================= ===============================================================
test                    what it checks
======================= ===============================================================
cover_bins_decode       20 decode jobs of a noisy all-zero codeword: job ``j`` takes
                        base graph and lifting set ``j mod 16`` (``Zc`` 8, 6, 10, 7,
                        9, 11, 13, 15), Qm ``j / 4`` and rv ``j mod 4``, fillers in
                        every other job, a limited Ncb in every third, on queue
                        ``j mod 4``. Then C = 2 jobs with HARQ_COMBINE, HARQ_STORE and
                        both, dual pairs with and without early termination, a single
                        block run to MAX_ITER and a job of random LLRs
cover_bins_encode       the same 20 shapes as encode jobs of random transport blocks
                        with ``K'`` cut to whole bytes, each checked by decoding its
                        output at LLR magnitude 20 with the model and comparing the
                        decoded bytes with the transport block (codec build)
cover_bins_encode_ring  17 encode jobs of ``bg2_z3_crc16`` and one INVALID encode
                        descriptor (HARQ_COMBINE set) pushed with the ring unread,
                        which is read once RING_HEAD shows 16 records (codec build)
======================= ===============================================================

CI results
^^^^^^^^^^

The coverage step of ``.ci/run`` on commit 4fbee9b (``make coverage-ci``
over the 48 tests of ``dv/coverage_ci.list`` in the codec build and
``sched@2`` of the schedule unit testbench, on two cores) passed with
96.3 % of the lines and 93.7 % of the branches. Of the 220 user cover
points, the 156 covergroup bins below were all hit, and 46 of the 64 cover
properties of the RTL. The other 18 cover properties are waived by the 17
rules of ``dv/coverage_waivers.txt``, each with its reason. ``make
coverage-points COV_DIR=build/cov-ci`` prints every point with its count
and the tests that hit it. The tables below were taken from the CI run on
commit d81490c, and their counts were not compared with the run on
4fbee9b, in which ``u_fault.c_record_held`` was reached by
``codec_ring_full`` alone (1,545 times) and
``u_ratrec.c_slot_write_held_preload`` by ``harq_zc384_qm8`` (4 times).
The first table gives, for each covergroup, the bins that three tests or
fewer hit in that run.

==================================== ======== ==================================================
cover point                          bins hit bins hit by three tests or fewer
==================================== ======== ==================================================
decode_job_cover.base_graph          2 of 2   none
decode_job_cover.block_mode          2 of 2   none
decode_job_cover.circular_buffer     2 of 2   limited: codec_stream_decode, cover_bins_decode,
                                              cover_bins_encode
decode_job_cover.filler_bits         2 of 2   none
decode_job_cover.graph_x_set         16 of 16 bg1_x_ls2: cover_bins_decode, cover_bins_encode.
                                              bg1_x_ls3: cover_bins_decode, cover_bins_encode.
                                              bg1_x_ls4: cover_bins_decode, cover_bins_encode.
                                              bg1_x_ls5: codec_stream_decode, cover_bins_decode,
                                              cover_bins_encode. bg1_x_ls6: cover_bins_decode,
                                              cover_bins_encode. bg1_x_ls7: codec_stream_decode,
                                              cover_bins_decode, cover_bins_encode. bg2_x_ls3:
                                              codec_stream_decode, cover_bins_decode,
                                              cover_bins_encode. bg2_x_ls4: codec_stream_decode,
                                              cover_bins_decode, cover_bins_encode. bg2_x_ls5:
                                              cover_bins_decode, cover_bins_encode. bg2_x_ls7:
                                              cover_bins_decode, cover_bins_encode, dual_early
decode_job_cover.harq_mode           4 of 4   combine: cover_bins_decode, harq_fault,
                                              harq_zc384_qm8
decode_job_cover.lifting_set         8 of 8   ls3: codec_stream_decode, cover_bins_decode,
                                              cover_bins_encode. ls4: codec_stream_decode,
                                              cover_bins_decode, cover_bins_encode. ls5:
                                              codec_stream_decode, cover_bins_decode,
                                              cover_bins_encode
decode_job_cover.modulation          5 of 5   qm1: cover_bins_decode, cover_bins_encode. qm6:
                                              codec_stream_decode, cover_bins_decode,
                                              cover_bins_encode
decode_job_cover.qm_x_rv             20 of 20 qm1_x_rv0: cover_bins_decode, cover_bins_encode.
                                              qm1_x_rv1: cover_bins_decode, cover_bins_encode.
                                              qm1_x_rv2: cover_bins_decode, cover_bins_encode.
                                              qm1_x_rv3: cover_bins_decode, cover_bins_encode.
                                              qm2_x_rv1: cover_bins_decode, cover_bins_encode.
                                              qm2_x_rv3: codec_stream_decode, cover_bins_decode,
                                              cover_bins_encode. qm4_x_rv0: cover_bins_decode,
                                              cover_bins_encode, dual_fail. qm4_x_rv1:
                                              cover_bins_decode, cover_bins_encode. qm4_x_rv2:
                                              cover_bins_decode, cover_bins_encode,
                                              cover_dual_sizes. qm4_x_rv3: codec_stream_decode,
                                              cover_bins_decode, cover_bins_encode. qm6_x_rv0:
                                              cover_bins_decode, cover_bins_encode. qm6_x_rv1:
                                              cover_bins_decode, cover_bins_encode. qm6_x_rv2:
                                              cover_bins_decode, cover_bins_encode. qm6_x_rv3:
                                              codec_stream_decode, cover_bins_decode,
                                              cover_bins_encode. qm8_x_rv1: cover_bins_decode,
                                              cover_bins_encode. qm8_x_rv2: cover_bins_decode,
                                              cover_bins_encode, harq_zc384_qm8. qm8_x_rv3:
                                              cover_bins_decode, cover_bins_encode,
                                              harq_zc384_qm8
decode_job_cover.redundancy_version  4 of 4   rv1: cover_bins_decode, cover_bins_encode
encode_job_cover.base_graph          2 of 2   none
encode_job_cover.graph_x_set         16 of 16 bg1_x_ls2: cover_bins_encode. bg1_x_ls3:
                                              codec_random, codec_random_top, cover_bins_encode.
                                              bg1_x_ls4: cover_bins_encode. bg1_x_ls7:
                                              cover_bins_encode. bg2_x_ls0: codec_random_top,
                                              cover_bins_encode. bg2_x_ls1: codec_random_top,
                                              cover_bins_encode, cover_bins_encode_ring.
                                              bg2_x_ls2: codec_random, codec_slverr,
                                              cover_bins_encode. bg2_x_ls4: codec_abort,
                                              codec_slverr, cover_bins_encode. bg2_x_ls5:
                                              codec_random, codec_random_top, cover_bins_encode.
                                              bg2_x_ls6: codec_upset, cover_bins_encode.
                                              bg2_x_ls7: codec_random, cover_bins_encode
encode_job_cover.lifting_set         8 of 8   ls2: codec_random, codec_slverr,
                                              cover_bins_encode. ls4: codec_abort, codec_slverr,
                                              cover_bins_encode. ls7: codec_random,
                                              cover_bins_encode
encode_job_cover.modulation          5 of 5   qm6: codec_random, codec_random_top,
                                              cover_bins_encode
encode_job_cover.qm_x_rv             20 of 20 qm1_x_rv0: codec_random, cover_bins_encode.
                                              qm1_x_rv2: cover_bins_encode. qm1_x_rv3:
                                              codec_random, codec_random_top, cover_bins_encode.
                                              qm2_x_rv1: codec_slverr, cover_bins_encode.
                                              qm2_x_rv2: cover_bins_encode. qm2_x_rv3:
                                              codec_abort, codec_slverr, cover_bins_encode.
                                              qm4_x_rv0: codec_random, cover_bins_encode.
                                              qm4_x_rv1: codec_slverr, cover_bins_encode.
                                              qm4_x_rv3: codec_upset, cover_bins_encode.
                                              qm6_x_rv0: codec_random, cover_bins_encode.
                                              qm6_x_rv1: codec_random, codec_random_top,
                                              cover_bins_encode. qm6_x_rv2: codec_random,
                                              codec_random_top, cover_bins_encode. qm6_x_rv3:
                                              cover_bins_encode. qm8_x_rv1: cover_bins_encode.
                                              qm8_x_rv2: codec_random, cover_bins_encode.
                                              qm8_x_rv3: codec_random_top, cover_bins_encode
encode_job_cover.redundancy_version  4 of 4   none
encode_record_cover.record_status    4 of 4   aborted: codec_abort, codec_slverr. invalid:
                                              cover_bins_encode_ring
encode_record_cover.ring_state       1 of 1   full: cover_bins_encode_ring
interrupt_cover.coalescing           2 of 2   by_count: irq_coalesce. by_time: irq_coalesce
queue_cover.priority_level           4 of 4   none
queue_cover.queue_state              1 of 1   full: queue_full
record_cover.block_mode              2 of 2   none
record_cover.corrected_count         2 of 2   none
record_cover.iterations              2 of 2   none
record_cover.mode_x_iterations       4 of 4   dual_x_early: cover_bins_decode, cover_dual_sizes
record_cover.record_status           6 of 6   desc_lost: upset_queue_random
record_cover.retry_count             3 of 3   none
record_cover.uncorrectable_count     2 of 2   none
ring_cover.ring_fill                 3 of 3   full: cover_bins_encode_ring
==================================== ======== ==================================================

The bins that only the ``cover_bins_*`` tests hit were missed by the rest
of the list. In the dual pair of ``dual_early`` one block stops early, but
MAX_ITER_USED is the largest count of the two, so its record counts as
``limit``.

The decode-only and 96-lane builds sample the same covergroups, without
the encode ones, in ``make test``, whose simulator reports no counts, and
they are not run with coverage.

Directed scenarios
^^^^^^^^^^^^^^^^^^

The scenarios below have no covergroup. They are reached by the tests
named, which pass in ``make test``.

================================= ===============================================
scenario                          test
================================= ===============================================
repetition with saturation        repetition
C = 1 CRC24A and CRC16, C > 1     crc_single, multi_cb, cases
E0 and E1 in one job              multi_cb, dual
unaligned LLR start               multi_cb
every validation rule             invalid, cover_checks
read and write SLVERR, DECERR     slverr_single, bus_fault
watchdog trip                     watchdog
reset under traffic               reset_traffic
APB access right after reset      reset_traffic, reset_first_write
overlap on and off                back_to_back
upset in every RAM and every flop seu, upset_reach
double-bit schedule word in a     upset_sched_double
decode, reload and retry
single SLVERR on HARQ write-back  harq_slverr
converged block re-decoded after  upset_readout
a read-out upset
masked job-control upset          upset_tmr, upset_class_fault_state, seu
upset in each protected state     upset_class_KEY
class
DESC_LOST, RECORD_LOST            upset_queue, upset_ring
HARQ write-back against the model harq, harq_order
HARQ read ordered behind a store  harq_order
write-back fault, HARQ_INCOMPLETE harq_fault
write path held by the memory     upset_hold
================================= ===============================================

The cover properties of the RTL count the decoder's read classes and the
handshakes between units that a consumer can hold off (decoder, schedule,
rate recovery, DMA, CRC, job control and encode chapters). The table gives
each one's count in the CI coverage step on the present RTL and the tests of
that step that hit it, as ``make coverage-points`` prints them. Every
point with a count of zero has its reason in ``dv/coverage_waivers.txt``.

====================================================== ======== ====================================================================
cover property                                         count    tests of the CI step
====================================================== ======== ====================================================================
``u_sched.c_edge_held`` in the unit testbench          255      sched@2
``u_sched.c_edge_held_err`` in the unit testbench      51       sched@2
``u_sched.c_enc_edge_held`` in the unit testbench      3617     sched@2
``u_sched.c_enc_edge_held_err`` in the unit testbench  0        none, waived
``g_codec.u_crc_attach.c_first_held``                  34141    codec_abort codec_random codec_slverr and 2 more
``g_codec.u_enc.u_out.c_held_draining``                312      codec_abort codec_random codec_random_top and 2 more
``g_codec.u_enc.u_out.c_held_reading``                 5488     codec_abort codec_random codec_random_top and 2 more
``g_codec.u_ratmatch.c_beat_held``                     0        none, waived
``g_codec.u_ratmatch.c_zero_beat_held``                0        none, waived
``u_crc.c_filler_held``                                0        none, waived
``u_crc.c_request_held``                               0        none, waived
``u_crc.c_word_held``                                  3025     codec_stream_decode cover_withdraw_wb error_count_halves and 3 more
``u_crc.c_word_held_full``                             2237     harq_zc384_qm8 throughput_steady
``u_dec.u_ctl.c_forward_held_bg1``                     391      codec_abort codec_random codec_random_top and 7 more
``u_dec.u_ctl.c_forward_held_bg1_dual``                5        dual_fail
``u_dec.u_ctl.c_forward_held_bg2``                     1671     bus_fault_random codec_random codec_random_top and 27 more
``u_dec.u_ctl.c_forward_held_bg2_dual``                319      cover_bins_decode cover_dual_sizes dual and 2 more
``u_dec.u_ctl.c_forward_now_bg1``                      2732     codec_abort codec_random codec_random_top and 9 more
``u_dec.u_ctl.c_forward_now_bg1_dual``                 102      dual dual_early dual_fail
``u_dec.u_ctl.c_forward_now_bg2``                      858      bus_fault_random codec_random codec_random_top and 25 more
``u_dec.u_ctl.c_forward_now_bg2_dual``                 140      cover_bins_decode cover_dual_sizes dual and 2 more
``u_dec.u_ctl.c_forward_one_half``                     36       dual dual_early
``u_dec.u_ctl.c_fresh_bg1``                            132881   codec_abort codec_random codec_random_top and 10 more
``u_dec.u_ctl.c_fresh_bg1_dual``                       4326     dual dual_early dual_fail
``u_dec.u_ctl.c_fresh_bg2``                            32560    bus_fault_random codec_random codec_random_top and 27 more
``u_dec.u_ctl.c_fresh_bg2_dual``                       7296     cover_bins_decode cover_dual_sizes dual and 2 more
``u_dec.u_ctl.c_fresh_landed``                         7515     bus_fault_random codec_abort codec_random and 35 more
``u_dec.u_ctl.c_residue_bg1``                          6260     codec_abort codec_random codec_random_top and 10 more
``u_dec.u_ctl.c_residue_bg1_dual``                     261      dual dual_early dual_fail
``u_dec.u_ctl.c_residue_bg2``                          1836     bus_fault_random codec_random codec_random_top and 27 more
``u_dec.u_ctl.c_residue_bg2_dual``                     440      cover_bins_decode cover_dual_sizes dual and 2 more
``u_dec.u_ctl.c_residue_limit``                        23766    bus_fault_random codec_abort codec_random and 35 more
``u_dec.u_ctl.c_stall_bg1``                            0        none, waived
``u_dec.u_ctl.c_stall_bg1_dual``                       0        none, waived
``u_dec.u_ctl.c_stall_bg2``                            0        none, waived
``u_dec.u_ctl.c_stall_bg2_dual``                       24       dual dual_early
``u_dec.u_ctl.u_block.c_sched_cmd_held``               3089     cover_sched_images cover_sched_ram_table upset_sched_double
``u_dma.c_harq_request_and_response``                  0        none, waived
``u_dma.c_tb_request_and_response``                    0        none, waived
``u_dma.u_rd.u_deliver.c_harq_held``                   63       cover_bins_decode cover_channel_retry harq_fault and 2 more
``u_dma.u_rd.u_deliver.c_harq_held_full``              111      cover_bins_decode cover_channel_retry harq_fault and 2 more
``u_dma.u_rd.u_deliver.c_llr_held``                    743      bus_fault_random codec_abort codec_random and 23 more
``u_dma.u_rd.u_deliver.c_llr_held_full``               1142     bus_fault_random codec_abort codec_random and 22 more
``u_dma.u_wr.c_harq_resp_held``                        0        none, waived
``u_fault.c_dec_held``                                 37677    codec_abort codec_stream_decode cover_bins_decode and 10 more
``u_fault.c_load_held``                                18525    codec_abort codec_stream_decode cover_bins_decode and 11 more
``u_fault.c_record_held``                              11       queue_full
``u_fault.c_unload_held``                              1000     codec_stream_decode cover_bins_decode cover_dual_sizes and 4 more
``u_fault.c_wb_and_done``                              0        none, waived
``u_fault.c_wb_held``                                  10758    throughput_store
``u_fault.g_enc.u_enc.c_enc_and_done``                 0        none, waived
``u_fault.g_enc.u_enc.c_enc_held``                     0        none, waived
``u_fault.g_enc.u_enc.c_rm_held``                      0        none, waived
``u_fault.g_enc.u_enc.c_tbin_held``                    0        none, waived
``u_ratrec.c_slot_write_held_load``                    49       codec_abort codec_random codec_random_top and 8 more
``u_ratrec.c_slot_write_held_preload``                 0        none, waived
``u_ratrec.c_wb_data_held``                            21068    cover_bins_decode cover_dec_channel cover_withdraw_wb and 4 more
``u_ratrec.u_wb.c_data_held``                          19364    cover_withdraw_wb harq_fault harq_zc384_qm8 and 1 more
``u_ratrec.u_wb.c_data_held_aborted``                  1696     cover_dec_channel cover_withdraw_wb
``u_ratrec.u_wb.c_rd_held``                            178      cover_bins_decode cover_dec_channel cover_decode_retry and 6 more
``u_sched.c_edge_held``                                23790    bus_fault_random codec_abort codec_random and 35 more
``u_sched.c_edge_held_err``                            0        none, waived
``u_sched.c_enc_edge_held``                            1666     codec_abort codec_random codec_random_top and 9 more
``u_sched.c_enc_edge_held_err``                        0        none, waived
====================================================== ======== ====================================================================

CI share
--------

``make ci`` runs a share of ``dv/tests.list`` that fits its time on two
cores. Two flags of the list set it: ``noci`` leaves a test out, and
``ci:N`` runs a campaign with N upsets. Every other campaign runs with half
of its upsets, rounded up, unless it is marked ``whole``. ``make test`` and
``make campaigns`` run every test at full size. The runner refuses a CI
share that lacks the test that catches a mutant of ``dv/mutants.tsv``.

================================= ========================================== ==========================================
group                             in ``make ci``                             only outside ``make ci``
================================= ========================================== ==========================================
unit testbenches, model check,    every test and seed                        none
``formal/sim/common.f``
top-level directed tests of the   every test, the corner cases of the        ``smoke``, ``queue_full``,
three builds                      requirements (``fillers``, ``ncb_rv3``,    ``queue_full_dispatch``, ``priority``,
                                  ``dual_early``, ``upset_sched_double``,    ``back_to_back``, ``reset_traffic``,
                                  ``harq_slverr``) and the measurements of   ``irq_jobs`` and ``dual``, each of which
                                  targets included                           runs in CI as its ``@sva`` copy
``@sva`` copies                   every test                                 none
HARQ write-back tests             ``harq_wb_quick``                          ``harq_wb_overlap``, ``harq_wb_lengths``,
                                                                             ``harq_wb_stall``, ``harq_wb_combine``,
                                                                             ``harq_wb_abort``
dual pairing in the 96-lane build ``zmax96_dual_boundary``                   ``zmax96_dual_pairing``,
                                                                             ``zmax96_dual_harq``,
                                                                             ``zmax96_dual_overlap``
random start state                the unit testbenches' tests, the 96-lane   ``cases``, ``lift_sizes``,
                                  smoke test, ``codec_random_top`` and 22    ``crc_single``, ``multi_cb``,
                                  ``_random`` copies of the decode-only      ``back_to_back``, ``priority``,
                                  build, among them reset under traffic,     ``priority_late``, ``harq``, ``dual``,
                                  the first access after reset, bus errors,  ``upset_tmr`` and ``upset_hold``
                                  the watchdog, the queue and ring limits    (``_random``), ``codec_random`` (the
                                  and the corner cases                       test of ``codec_random_top`` at seed 3),
                                                                             ``upset_xbits_ratrec``,
                                                                             ``upset_xbits_dma``
``seu`` and the codec campaign    ``seu`` 20 of 100 upsets, ``codec_upset``  none
                                  8 of 40, ``codec_upset_flops_encode`` 6
                                  of 30
flop upsets by unit               ``upset_flops_UNIT``, 4 of 20 upsets each  none
campaigns on named places         ``upset_rst_sync`` 3 of 6,                 ``upset_stream_pair``, ``upset_wb_fifo``,
                                  ``upset_sched_word`` 4 of 10,              ``upset_wb_bytes``, ``upset_hd_fifo``,
                                  ``upset_dec_resync`` 4 of 12,              ``upset_crc_fifo``, ``upset_ratrec_tmr``,
                                  ``upset_sched_state``,                     ``upset_ratrec_dup``,
                                  ``upset_ratrec_data``,                     ``upset_dma_deliver``, ``upset_dma_tmr``,
                                  ``upset_ratrec_rmw``,                      ``upset_dec_look``, ``upset_dec_block``
                                  ``upset_dec_lockstep`` and
                                  ``upset_dec_registers`` 4 of 20 each
protected classes                 every ``upset_class_KEY``, 4 of 8 draws,   ``upset_class_crc_input_limit0``
                                  the live classes ``ratrec_engines``,
                                  ``ratrec_slices``, ``dma_deliver`` and
                                  ``dma_wout`` 2, ``ratrec_wb`` all 16
other upset and cover tests       every test of the decode-only build and    the codec copies ``codec_upset_wout_harq``,
                                  the codec build's own tests                ``codec_upset_wout_harq_slverr``,
                                                                             ``codec_upset_fifo_readout``,
                                                                             ``codec_upset_fifo_crc_out`` and
                                                                             ``codec_upset_fifo_sched``
================================= ========================================== ==========================================

A test is left out only where a CI test runs the same stimulus, the same
test at another seed, or upsets in the same protected class, except for
the HARQ write-back tests and the pairing tests of the 96-lane build. The
HARQ write-back tests take one to three minutes of CPU time each and are
left out for time, and ``harq_wb_quick`` runs three rows of
``harq_wb_lengths`` under a stalled write channel in their place. The
pairing tests take 20 to 30 CPU seconds each, and ``zmax96_dual_boundary``
runs their two jobs on either side of ``ZMax/2`` in their place. An
``@sva`` copy is the same test with the formal checkers bound in, a
``_random`` copy is its directed test from another start state, a codec
copy is its decode-only test in the build that adds the encode units, and
every campaign on named places that is left out draws from places of a
class whose class test runs in CI. The flop-upset tests keep a test for
every unit and every protected class, with fewer draws. This choice was
made from the file lists, the class table and the test descriptions, not
from coverage data, because no coverage run on the present RTL has ranked
the tests (``make coverage-rank``).

Held to two cores that other runs shared (``taskset -c 0,1 make test
CI_SHARE=1 UPSETS_DIVIDE=2 JOBS=2`` from an empty build folder), the 226
tests of the share passed in 2,031 CPU seconds, the builds of the
testbenches included, and 2,974 s of wall time. The upset tests took 971
of those CPU seconds, and the longest test was ``upset_tmr_all`` with 66
CPU seconds.


Known issues
------------

``cover_sched_bg2_ranges`` is marked ``known`` in ``dv/tests.list``,
because the schedule load accepts a BG2 layer row and a BG2 edge column
that only the BG1 ranges allow (known issues list).

The following are known limits of the testbench:

* Random-LLR jobs are only useful where the selected positions reach the
  systematic columns. The scoreboard prints a note for every job that is
  predicted to fail with an all-zero output, because such a job does not
  exercise the output packing.
* The cycles-per-iteration figure is taken from the ring polled every 32
  cycles.
* The per-job bound is counted from the later of the push and the previous
  record, which can be earlier than the moment the job becomes the oldest,
  so the check is looser than the stated bound.
* The jobs of the campaign use Zc 16 to 192, so many upsets in the
  decoder RAMs, the channel buffers and the 384-lane decoder flops land in
  lanes or words that the job does not use and end correct without any
  effect. The figure is therefore not a failure rate per bit of the chip.
* An upset that hits a flop bit holding an unknown value changes nothing in
  the simulation. The campaign draws another one in its place (see Upset
  campaign), so the figure holds only upsets on known bits. Bits that stay
  unknown during a job (the data of client queues that the job never uses,
  for example) are therefore not sampled.
* In ``upset_hold`` job B decodes only its first block during the hold (10
  hard-decision words into each buffer), because the block keeps A's buffer
  until A's output has left. The case where B's blocks decode into A's
  buffer while A's data is still held does not arise, and the test checks
  A's output only.
* The flop-upset tests, the class runs, ``upset_cfg``,
  ``upset_desc_answer`` and ``upset_regs_tmr`` need the generated flop
  table, which the coverage build leaves out, so they run in the simulator
  only (coverage chapter).
* The injector names instance paths inside ``mnc_top``: the RAM table in
  ``mnc_tb_upset.svh`` by hand, the flops through the generated include.
  A renamed RAM or flop breaks the testbench build until the table is
  updated or the include is generated again.
