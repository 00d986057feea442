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
``mnc_top``       reset synchronizer                       three chains,       masked                            ``upset_rst_sync``
                                                           voted release
``mnc_regs``      configuration registers                  voting              masked, counted                   ``upset_cfg``, ``upset_class_regs_cfg``
                                                                                                                 ``upset_flops_regs``
``mnc_regs``      staging words                            parity              push refused with PSLVERR         ``upset_cfg``
``mnc_regs``      queue head register                      parity, RAM read    answer from the second read,      ``upset_desc_answer``
                                                           again               counted
``mnc_regs``      status, pulses, coalescing, counters,    voting              masked, counted                   ``upset_regs_tmr``
                  APB read state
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
``mnc_dma``       W output queue data                      parity, slot voted  burst sent again from its slot    ``dma@1``, ``upset_dma_deliver``
``mnc_ratrec``    stream engines and load control          voting, two copies  masked, or load retried           ``upset_ratrec_tmr``, ``upset_ratrec_dup``
``mnc_ratrec``    read-modify-write word and sum           parity per lane     load retried                      ``upset_rmw_word``, ``upset_ratrec_rmw``
``mnc_ratrec``    HARQ combining adder                     two copies          load retried                      ``ratrec@1``
``mnc_ratrec``    split (ingress saturation and gather)    two copies          load retried                      ``ratrec@1``, ``upset_split``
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
``mnc_dec``       residue shifter                          lane-sum check      decode retried                    ``dec@upsets``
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
``mnc_enc``       accumulators and parity solve            H·c check           block encoded again               ``make enc-selfcheck``, ``codec_enc_retry``
``mnc_ratmatch``  parameters, stream state, sequencing     voting              masked, counted                   ``ratmatch@upset_state``
``mnc_ratmatch``  fill, divider, stream reader, packer     two copies          block written again, or job fault ``ratmatch@upset_state``
                                                                               for the fill
DMA, rate         registered error event (``err_o``)       two copies          one uncorrectable ``FaultParity`` ``crc@upset``, ``upset_class_err_events``
recovery,                                                                      event, logged
schedule, rate
matcher, both
CRC stages
================= ======================================== =================== ================================= ==========================================

Unprotected state
-----------------

These classes have no check. The known issues list gives the effect of
each:

* the decoder's read shifter, row parity, settled bits and largest message

Upset campaign
--------------

``make seu`` draws 2,000 places with weight by bit count over every flop
of the generated flop list and every RAM bit of the decode-only build, at
random cycles while jobs run, from a fixed seed. An upset counts as correct
when the job's output and record equal the model's, a retry included. It
counts as flagged when the job ends with FAULT or DESC_LOST, or when a
count or log entry shows it and the status is FAIL or the output is right
(the test plan gives the full rule). The target is 99 %. The per-unit runs
``upset_flops_UNIT`` of the test list draw 20 flop upsets each in one unit.
``make seu-codec`` runs the same campaign on the codec build, whose flop
list is generated by ``make upset-places-codec``, with encode and decode
jobs in turn. An encode job counts as correct when its output equals
py3gpp's stream and its record is the OK record of the interface chapter.
``codec_upset`` places single upsets in the encode path's RAMs only.

``make seu SEU_RUNS=2`` (seeds 1 and 2, 1,000 upsets each) gave 2,000 of
2,000 upsets correct on this release's RTL. 403 of them left a count (a
retry, a corrected error, a log entry or a TMR mismatch), and none was
flagged, missed or hung. 191 upsets landed in flops and 1,809 in RAM bits.
``make seu-flops`` (seeds 1 and 2, 150 upsets each) gave 300 of 300
correct, 85 of them counted, and none flagged, missed or hung. On the RTL
of the previous release the one miss of ``make seu`` was a flip of the
output stage's hard-decision input register (``u_crc.u_hd_buf.wr_bits_q``),
which was then written into the buffer with good check bits. That register
now carries a parity bit per half (see the output stage chapter).

On the previous release's RTL, ``make seu-codec`` (seeds 1 and 2, 1,000
upsets each) gave 2,000 of 2,000 upsets correct or flagged (100.00 %),
1,001 of them in encode jobs. 197
upsets landed in flops and 1,803 in RAM bits, and 64 hit an encode unit
while an encode job ran. The one flagged upset was a flip of the checking
copy of the rate matcher's fill (``u_ratmatch.g_fill[1].u_fill.acc_q``),
which ended the job with FAULT although its data were right.

On that RTL, ``make seu-codec-flops`` (300 flop upsets, seeds 1 and 2) gave
300 of 300 correct or flagged. After one of its two flagged upsets, a flip
of the DMA's W output queue data (``u_dma.u_wr.u_wout.g_plain_data.storage_q``)
that ended a HARQ combine job with FAULT, the next job of the same kind
without an upset was also wrong, and the block was reset.

On this release's RTL, before the change to the decoder's lockstep copies
described below, the codec campaigns gave the figures below. Seed 2
of ``make seu-codec`` was stopped after 178 upsets for lack of time, so
the campaign has 1,000 of its 2,000 upsets and fails its count. The flop
campaign ran as one run of 300 upsets on seed 1.

====================================== ====== ======= ======= ====== ====
campaign                               upsets correct flagged missed hung
====================================== ====== ======= ======= ====== ====
``make seu-codec``, seed 1             1,000  1,000   0       0      0
``make seu-codec``, seed 2, stopped    178    178     0       0      0
``make seu-codec-flops``, one run      300    298     2       0      0
====================================== ====== ======= ======= ====== ====

In seed 1 of ``make seu-codec``, 500 upsets met encode jobs, 100 landed
in flops and 900 in RAM bits, and 118 of the correct ones were counted.
By unit, the decoder took 509 upsets, rate recovery 298, the schedule unit
64, the encoder 36, the DMA 34, the rate matcher 18, the register unit 18,
the output stage 10, job control 7 and the CRC attach stage 6. In the flop
campaign the decoder took 136, rate recovery 64, the DMA 33, the schedule
unit 19, the rate matcher 14, job control 13, the encoder 9, the output
stage 6, and the CRC attach stage and the register unit 3 each. Its two
flagged upsets were flips in one lockstep copy of the decoder control
(``u_wseq.pos_q`` and ``u_issue.last_earliest_q``), each of which left the
decoder wrong until a reset. The registers that those flips left apart
(the write sequencer's pop position and the issue copy's edge position) are
now cleared at block start, as the decoder chapter describes.

After that change ``make seu-codec-flops SEU_CODEC_RUNS=1`` was run again:
300 of 300 upsets ended correct, 55 of them counted, with none flagged and
no faulted job. Upset 213, the same flip of ``u_wseq.pos_q`` bit 3 at cycle
398,830, ended correct with its retry counted. The draws after it differ
from the earlier run, so the flip of ``u_issue.last_earliest_q`` was not
drawn again. ``make seu-codec`` was not run again after the change.
The summary accounted for every upset of the finished runs, and each run
that was not stopped ended by itself.

