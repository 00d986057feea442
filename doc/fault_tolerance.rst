Fault tolerance
===============

A single upset anywhere in the block must end in one of three outcomes:
it is masked, it is flagged and the affected block or stage is done again
from retained input, or it is flagged and the job ends with FAULT. A job
never reports OK with wrong data because of one upset, and it completes or
reports a fault within its watchdog bound. The block uses five kinds of
protection, chosen per class of state by its width and by what can be
rebuilt:

================== ==================================================================
protection         use
================== ==================================================================
SECDED             every RAM word, and a few wide registers that hold RAM words
                   (corrected on read, an uncorrectable read is flagged)
voting             control state in ``mnc_tmr_reg``: three copies, voted every cycle,
                   each copy reloaded from the vote, a mismatch counted where the unit
                   has a count
parity             registers that only move data between checked stages, checked
                   where the data leave them
two copies         transforming logic and wide controllers built twice and compared
                   every cycle (adders, CRC engines, the decoder's sequencer)
retry              a flagged block is loaded, decoded, encoded or written again from
                   its slot, its held information columns or its saved stream state
================== ==================================================================

The CRCs are a last check of decoded data, but no class relies on them
alone. Masked upsets are counted in the record of the job they hit where
the unit reports them, and in the TMR_MISMATCH counter of the register
unit. The unit chapters give the exact rules. This chapter lists the
classes.

State classes
-------------

================= ======================================== =================== ================================= ==========================================
unit              state class                              protection          effect of one upset               test
================= ======================================== =================== ================================= ==========================================
every unit        RAM words                                SECDED              corrected, or flagged and retried ``seu``, ``upset_reach``, unit tests
every unit        FIFO count and pointers (``mnc_fifo``)   count against       FIFO emptied, its entries         ``common_blocks``, ``upset_fifo_KEY``,
                                                           pointer distance    counted lost (see below)          ``upset_enc_fifo_idle``
``mnc_top``       reset synchronizer                       three chains,       masked                            ``upset_rst_sync``
                                                           voted release
``mnc_regs``      configuration registers                  voting              masked, counted                   ``upset_cfg``, ``upset_class_regs_cfg``
                                                                                                                 ``upset_flops_regs``
``mnc_regs``      staging words                            parity              push refused with PSLVERR         ``upset_cfg``
``mnc_regs``      queue head register                      parity, RAM read    answer from the second read,      ``upset_desc_answer``
                                                           again               counted
``mnc_regs``      status, pulses, coalescing, counters,    voting              masked, counted                   ``upset_regs_tmr``, ``upset_flops_regs``
                  APB request, phase and read state
``mnc_regs``      record forwarded to a ring read in its   SECDED, voting      corrected or masked, counted      none (known issues)
                  post cycle
``mnc_regs``      log entry forwarded to a read in its     SECDED, voting      corrected or masked, counted;     ``upset_log_forward``
                  write cycle                                                  two wrong bits give PSLVERR
``mnc_fault``     job contexts, dispatch, watchdogs,       voting              masked, counted                   ``upset_tmr_all``, ``upset_flops_fault``
                  statistics, log, encode sequencer
``mnc_dma``       slot tables, counters, splitters, order  voting              masked, not counted               ``dma@1``, ``upset_dma_tmr``
                  queues, stage registers, queue pointers,
                  arbiter pointers, pending event counts,
                  first-cycle ready
``mnc_dma``       read output queues and realign residue   SECDED              corrected                         ``dma@1``, ``upset_dma_deliver``,
                                                                                                                 ``upset_class_dma_deliver``
``mnc_dma``       W output queue data                      parity, slot voted  burst sent again from its slot    ``dma@1``, ``upset_dma_deliver``,
                                                                                                                 ``upset_class_dma_wout``,
                                                                                                                 ``upset_wout_harq``
``mnc_ratrec``    stream engines and load control          voting, two copies  masked, or load retried           ``upset_ratrec_tmr``, ``upset_ratrec_dup``
``mnc_ratrec``    read-modify-write word and sum           parity per lane     load retried                      ``upset_rmw_word``, ``upset_ratrec_rmw``
``mnc_ratrec``    HARQ combining adder                     two copies          load retried                      ``ratrec@1``
``mnc_ratrec``    split (ingress saturation and gather)    two copies          load retried                      ``ratrec@1``, ``upset_split``
``mnc_ratrec``    write-back read word                     two copies          write-back retried                ``ratrec@1``
``mnc_ratrec``    decoder read words (``dec_word_q``)      SECDED of the word  corrected                         ``seu``
``mnc_ratrec``    write-back funnel                        parity per byte     write-back retried                ``upset_wb_funnel``
``mnc_sched``     edge streams                             lockstep pair       block retried                     ``upset_stream_pair``
``mnc_sched``     loader, scrubber, read owners, pair      voting              masked, counted                   ``upset_sched_state``
                  state
``mnc_sched``     repair address and data, read address    parity              repair dropped, word scrubbed     ``upset_sched_repair``
                                                                               later
``mnc_sched``     schedule words                           SECDED, scrubber    corrected, or block aborted,      ``upset_sched_double``,
                                                                               image reloaded and block retried  ``upset_sched_word``
``mnc_dec``       sequencer, scoreboard, write sequencer,  two copies          decode retried                    ``dec@upsets``, ``upset_dec_lockstep``,
                  iteration state                                                                                ``upset_dec_look``,
                                                                                                                 ``upset_dec_resync``
``mnc_dec``       read stages, record valid bits, ``Q``    parity or RAM       decode retried                    ``dec@upsets``, ``upset_dec_registers``
                  registers, check-node registers,         check bits, ``|Q|``
                  forward register, held record, read-out  compared
``mnc_dec``       read and residue shifters                lane-sum check,     decode retried                    ``dec@upsets``, ``upset_dec_shifter``
                                                           control check bit
``mnc_dec``       row parity, settled bits                 two copies          decode retried                    ``dec@upsets``, ``upset_dec_shifter``
``mnc_dec``       largest message of each half             parity              decode retried                    ``dec@upsets``, ``upset_dec_shifter``
``mnc_dec``       block state and done record              voting              masked, counted                   ``upset_dec_block``
``mnc_crc``       check and emit passes, TB CRC            two copies, parity, block decoded again, emit pass    ``upset_flops_crc``, ``upset_tb_crc``
                                                           voting              repeated, or job fault
``mnc_crc``       hard-decision input register             parity per half     block decoded again               ``crc@upset``, ``upset_output_retry``,
                                                                                                                 ``upset_class_crc_input``
``mnc_crc``       output FIFO ``last`` flag                formed from a voted masked                            ``upset_class_crc_tmr``
                                                           beat count
``mnc_crc``       encode input stage (CRC attach)          voting, two CRC     block read again                  ``crcattach@upset``, ``codec_upset``,
                                                           copies, parity                                        ``codec_tbin_retry``
``mnc_enc``       codeword buffers, buffer table           SECDED, voting      corrected or masked               ``enc@retry_upset``, ``codec_upset``
``mnc_enc``       buffer selects, done record, read        voting              masked, counted                   ``enc@reg_upset``
                  enables, abort and wake-up registers
``mnc_enc``       accumulators and parity solve            H·c check           block encoded again               ``make enc-selfcheck``, ``codec_enc_retry``
``mnc_enc``       output stage control                     voting              masked, counted                   ``enc@out_upset``, ``enc_chain@out_upset``
``mnc_enc``       output FIFO entries                      parity per segment  header: block sent again from     ``enc@out_upset``, ``enc_chain@out_upset``
                                                           and over the header column 2; bits: column marked,
                                                                               block encoded again
``mnc_ratmatch``  parameters, stream state, sequencing     voting              masked, counted                   ``ratmatch@upset_state``
``mnc_ratmatch``  fill, divider, stream reader, packer     two copies          block written again, or filled    ``ratmatch@upset_state``,
                                                                               again from the encoder for the    ``codec_rm_refill``
                                                                               fill
DMA, rate         registered error event (``err_o``)       two copies          one uncorrectable ``FaultParity`` ``crc@upset``, ``upset_class_err_events``
recovery,                                                                      event, logged
schedule, rate
matcher, both
CRC stages
================= ======================================== =================== ================================= ==========================================

Unprotected state
-----------------

Every state class of the table above has a check. The shared FIFO
(``mnc_fifo``) keeps a wrap bit in each pointer, so its count must equal
the distance of the pointers. One flipped bit of the count or of a pointer
breaks this, and the FIFO then takes and gives nothing in that cycle,
raises ``error_o`` and empties itself. Each user treats this as the loss
of the entries it held:

================================ ===================================================
FIFO                             reaction to ``error_o``
================================ ===================================================
encoder output                   the block's delivery starts again at column 2
decoder read-out                 in the read-out the decode ends with a retry,
                                 elsewhere the FIFO held nothing
CRC output stage                 the emit pass is completed with filler beats and
                                 repeated
schedule streams, rate matcher   none needed, because the copy compare sees the lost
packers                          or late entry and the block is retried
================================ ===================================================

An error of an empty FIFO loses nothing and is masked. The entries of
these FIFOs are covered by the checks of their unit: entry parity in the
read-out and the encoder output, emit parity in the CRC output stage and
the copy compare in the schedule streams and packers. The known issues
list gives the weaknesses of the checks themselves, for example the voted
control inputs that both copies of the rate-recovery split share.

Upset campaign
--------------

``make seu`` draws 2,000 places with weight by bit count over every flop
of the generated flop list and every RAM bit of the decode-only build, at
random cycles while jobs run, from a fixed seed. An upset meets the
target when its job ends correct (output and record equal to the model's,
a retry included), or when its record shows the upset with a status other
than OK and RETRIES of at least one, and the clean job of the same kind
that follows it is correct. Every other end is a miss and is printed with
its place, bit, cycle and reason: wrong data delivered as OK or written
outside the job, a flag without a retry, a lasting fault seen by the clean
follow-up job, or a hang. The test plan gives the full rule, which the
class tests also apply. The target is 99 %. The per-unit runs
``upset_flops_UNIT`` of the test list draw 20 flop upsets each in one unit.
``make seu-codec`` runs the same campaign on the codec build, whose flop
list is generated by ``make upset-places-codec``, with encode and decode
jobs in turn. An encode job counts as correct when its output equals
py3gpp's stream and its record is the OK record of the interface chapter.
``codec_upset`` places single upsets in the encode path's RAMs only, and
it takes FAULT as a pass.

The first section of this chapter allows an upset to end flagged with the
job ending FAULT. The campaign counts that end as a miss when the job was
not retried, because the target asks for a retried job. Four
single-upset sites that would end a job that way are retried or masked,
as the encoder, output stage and register chapters describe: the
rate matcher's fill (``codec_rm_refill``), a transient in the output
stage's shared CRC engines while they advance the TB CRC
(``upset_tb_crc``), the register unit's queue answer register
(``upset_desc_answer``) and the configuration registers (``upset_cfg``).
A job ends with FAULT and no retry where two upsets meet in one word
whose data cannot be read again
(an information column of the encoder, a hard-decision buffer word in the
emit pass, or a queue word corrected on its first read whose answer
register is then upset).

The campaigns below ran under this rule, with the flop lists generated
from the RTL they ran on: the flop-only run of 2,000 draws on commit
b92e41d, and the others on commit e789fe2, whose RTL differs from b92e41d
in rate recovery, the rate matcher and the descriptor check. Counted upsets are correct ones that left a
retry, a corrected error, a log entry or a TMR mismatch. An upset that hits
a flop bit holding an unknown value in the simulator is not counted and is
drawn again (column ``again``). The last row is ``make seu`` with flop
upsets only and the full 2,000 draws (``make seu SEU_UPSETS=2000
SEU_RUNS=4 SEU_ARGS=+upset_kind=flop SEU_DIR=build/seu_flops2k``).

===================================================== ====== ======= ======= ======= ====== ==== =====
campaign                                              upsets correct counted retried missed hung again
===================================================== ====== ======= ======= ======= ====== ==== =====
``make seu SEU_RUNS=4 SEU_JOBS=4``, seeds 1 to 4      2,000  2,000   385     0       0      0    13
``make seu-flops SEU_RUNS=2``, seeds 1 and 2          300    300     102     0       0      0    24
``make seu-codec SEU_CODEC_RUNS=4``, seeds 1 to 4     2,000  2,000   245     0       0      0    12
``make seu-codec-flops SEU_CODEC_RUNS=2``, seeds 1, 2 300    300     67      0       0      0    19
flop upsets only, 2,000 draws, seeds 1 to 4           2,000  2,000   584     0       0      0    156
===================================================== ====== ======= ======= ======= ====== ==== =====

``make seu`` meets the target with 2,000 of 2,000 (100.00 %). 177 of its
upsets landed in flops and 1,823 in RAM bits. By unit the decoder took
1,197 upsets, rate recovery 542, the schedule unit 131, the DMA 62, the
register unit 32, the output stage 24 and job control 12. The four runs
took 3,862,031 cycles and 12 minutes side by side. The flop-only run of
2,000 draws gave 2,000 of 2,000. By unit the decoder took 1,120 of its
upsets, rate recovery 352, the DMA 205, job control 128, the schedule unit
96, the output stage 54 and the register unit 45. ``make seu-flops`` gave
300 of 300.

``make seu-codec`` meets the target with 2,000 of 2,000 (100.00 %). 1,002
of its upsets met encode jobs, 200 landed in flops and 1,800 in RAM bits.
By unit the decoder took 1,117 upsets, rate recovery 494, the schedule unit
117, the encoder 79, the DMA 54, the rate matcher 46, the register unit 36,
the output stage 23, the CRC attach stage 20 and job control 14. The four
runs took 3,752,217 cycles and 9 minutes side by side. ``make
seu-codec-flops`` gave 300 of 300, 150 of them in encode jobs.

No campaign retried a job. The counted upsets were corrected or masked
within their job, and the others left no trace in the job's output, record
or counters. The directed tests of the test plan force the
flagged-and-retried end.
