Job control
===========

Job control (``mnc_fault``) takes descriptors from the queues, checks them,
derives the block parameters, and sends every code block through three
stages: load (rate recovery into a channel-buffer slot), decode, and
unload (CRC check and output). A block of a job with HARQ_STORE also
passes HARQ write-back, which copies its slot into its HARQ region while
the block decodes. Job control retries failed stages, runs a watchdog
on each stage, writes the fault log and posts one completion record per
job. All of its control state is held in triplicated registers that are
voted every cycle, and each copy is reloaded from the vote, so a single
upset is masked and counted.

Job control is built from small controllers, each with its own
triplicated state register.

======================== ==================================================
module                   function
======================== ==================================================
``mnc_fault_dispatch``   descriptor request, answer, checks and job setup
``mnc_fault``            job contexts, slots, block sequencing and aborts
``mnc_fault_events``     the stage reports of a cycle (combinational)
``mnc_fault_issue``      slot allocation and command issue (combinational)
``mnc_fault_ports``      registers for the stage reports and the command
                         handshakes at the unit boundary
``mnc_fault_wdog``       the four stage watchdogs
``mnc_fault_enc``        encode jobs in the codec build, with their three
                         stage watchdogs
``mnc_fault_stats``      the counts and results of each job for its record
``mnc_fault_log``        one waiting fault log entry per event source
======================== ==================================================

Dispatch
--------

Dispatch runs as a short pipeline of eight cycles. Job control requests a
descriptor in cycle ``t`` when, in cycle ``t - 1``, CTRL.ENABLE was set,
the register unit reported its configuration good (``cfg_ok``), a schedule
was loaded
(SCHED_LOAD.READY), a queue held an entry, the next job context was free and
no earlier request was still in the pipeline. The register unit pops the
head of the highest-priority queue in cycle ``t``, with queue 0 the
highest, and answers in cycle ``t + 2``. The answer is registered and checked
in cycle ``t + 3``, the end of its HARQ store range is formed in cycles
``t + 4`` to ``t + 6``, and the job is dispatched in cycle ``t + 7``. A descriptor whose
DESC_PUSH has its first access cycle in cycle ``t - 1`` or earlier
therefore takes part in the choice of cycle ``t``, and a descriptor pushed
in cycle ``t`` or later waits for the next request. Jobs take the job numbers 0 and 1 in turn.

CTRL.OVERLAP, CTRL.DUAL_EN, RETRY_LIMIT and WDOG_LIMIT are sampled per job
in cycle ``t + 3``. Changing them affects only later jobs. When
``cfg_ok`` is low in cycle ``t + 3``, the descriptor is held, and the four
settings are sampled again in the first cycle with ``cfg_ok`` high, which
is then cycle ``t + 3`` for the rest of the pipeline. The register unit of
this block votes its configuration registers and drives ``cfg_ok`` high,
so the hold is kept for a register unit that checks its configuration
instead.

At dispatch each descriptor gets exactly one of these outcomes, in this
order of precedence:

============================================= ==========================
condition                                     record status
============================================= ==========================
the queue entry was read uncorrectable        DESC_LOST
STATUS.HALTED is set and the descriptor has   ABORTED
HARQ_COMBINE or FENCE
a check of the table below fails              INVALID
otherwise                                     the job runs
============================================= ==========================

A DESC_LOST, ABORTED or INVALID job sends no command to any stage and
makes no memory access. Its record is posted in dispatch order like any
other. A DESC_LOST record has tag 0 and the queue and sequence number of
the lost entry.

Checks
------

``K`` is ``22 Zc`` for BG1 and ``10 Zc`` for BG2, ``N`` is ``66 Zc`` for
BG1 and ``50 Zc`` for BG2.

================================= ================================================
field                             rule
================================= ================================================
OP                                decode, or encode in the codec build only
ZC                                of the form ``a 2^j`` of TS 38.212 table
                                  5.3.2-1, and at most ``Cfg.ZMax``
KPRIME, FILLER                    ``K' + F = K``
KPRIME                            above 24 when NUM_CB is above 1, otherwise
                                  above 0, and at least ``2 Zc``
NCB                               ``K - 2 Zc <= Ncb <= N``, and above F
QM                                1, 2, 4, 6 or 8
E0                                a multiple of ``Qm``, and at least ``Qm``
E1                                the same, when E1_FIRST is below NUM_CB
NUM_CB                            1 to 254
MAX_ITER                          not zero
OUT_ADDR, HARQ_ADDR               multiples of 16
IN_ADDR, OUT_ADDR, HARQ_ADDR      below ``2^Cfg.AddrWidth``
================================= ================================================

An encode job is checked by the same table, except that MAX_ITER and
HARQ_ADDR are not checked, and by these rules:

================================= ================================================
field                             rule
================================= ================================================
HARQ_COMBINE, HARQ_STORE          zero
CRC16                             set only when NUM_CB is 1
KPRIME, NUM_CB, CRC16             ``A = NUM_CB (K' - L_CB) - L_TB`` (interface
                                  chapter, encode jobs) is above zero and a
                                  multiple of 8
================================= ================================================

Block parameters
----------------

The lifting set index follows from ``Zc`` (``mnc_pkg::zc_lift_set``). The
start position ``k0`` of the rate recovery chapter is computed after
dispatch by restoring division, one quotient bit a cycle over six cycles,
before the job's first load. The divisor of the first step is formed in
the dispatch pipeline and halved after each step. Block ``r``
reads its LLRs from the input address plus ``E_0 + ... + E_(r-1)`` and
uses HARQ region ``r``, at the HARQ address plus ``r`` times ``Ncb``
rounded up to a multiple of 16.

Block sequencing
----------------

Job control owns two channel-buffer slots and two hard-decision buffers.
Blocks are loaded, decoded and unloaded in block order, and the blocks of
an earlier job always precede those of a later job.

=========== ===================================== ======================================
stage       starts when                           ends with
=========== ===================================== ======================================
load        a slot is free, every earlier block   ``load_done`` of every block in the slot
            has its load command, and the HARQ
            ordering below allows the preload
write-back  the block is loaded, the job has      ``wb_done`` of the block
            HARQ_STORE, every earlier block has
            its write-back command, and the HARQ
            ordering below allows the write
decode      the slot is loaded, every earlier     ``dec_done``
            slot has been decoded, and a
            hard-decision buffer is free
unload      the slot is decoded and every         ``verdict``, then ``commit``, then
            earlier block is committed            ``unload_done``
=========== ===================================== ======================================

A slot is released when every block in it has a final commit and, for a
job with HARQ_STORE, its ``wb_done`` with status OK. The write-back
command (``wb_cmd``) carries the block's slot, half and region address
(``harq_addr``) together with the job's code parameters, and it is sent
once the block's ``load_done`` has arrived, so write-back and decoding
share the slot. A hard-decision buffer is released when every block
decoded into it has its ``unload_done``, or was discarded. Only one block
is between its unload command and its commit at any time. A slot whose
blocks are all committed but still wait for their write-back does not hold
up the unload of the next slot.

Every stage report (``load_done``, ``wb_done``, ``dec_done``, the verdict
and ``unload_done``) and every handshake of a command, a commit or a
record is registered at the boundary of job control before the sequencing
state sees it, so no path runs from another unit into that state. A report
is therefore taken one cycle after it is received. A command, commit or
record is taken from the port in the cycle of its handshake, and in the
next cycle its valid is held low while the sequencing state still holds
it, so it is never transferred twice. A verdict is accepted into a
register of its own, and ``verdict_ready`` is low while that register is
full. Each stage thus takes at most one command every two cycles.

Slot release, slot allocation and the choice of the next command of each
stage are made on the voted state, so a stage report takes effect on the
commands one cycle after it is taken. A choice is applied only if the
reports of the same cycle leave it valid (the block still waits for that
command, the slot is still in the same phase), and otherwise it is made
again in the next cycle. This keeps the command search out of the path
from the stage reports to the state register.

The HARQ ordering checks of the load and write-back commands (see below)
are registered. They are worked out for every block in the slots from the
voted state, and the load and write-back choices read them in the next
cycle. Only a newly allocated block can start to overlap a region that was
clear, so every block counts as waiting on the ordering in the cycle after
a slot allocation. The load and write-back choices read the voted slots,
and the load command of a new block is therefore presented three cycles
after its allocation at the earliest. The addresses of the next one or two
blocks of both jobs are computed before the job is chosen. The input
addresses are summed from the voted state in two cycles, the lower half of
each sum first, and held until the job's next allocation, so a job takes a
slot at most every third cycle.

A job finishes one cycle after the voted state shows every block
committed, every write-back answered, its output done and its slots
released. Its record is presented from the cycle after that. The job
statistics count the retries and final commits of a cycle in the next
cycle, so a record also waits until none of these is left to count for the
job. Only a watchdog trip of the unload stage can be charged to a job in
the cycle before its record, and the record then follows one cycle later.

With CTRL.OVERLAP set, the stages run at once on consecutive blocks: the
next block is loaded into the free slot while the other slot decodes, and
a block is unloaded while the next one decodes into the other
hard-decision buffer. With CTRL.OVERLAP clear, the next block (or pair of
blocks) is loaded only after the previous one has its ``unload_done``.

Up to two jobs are in flight. The later job starts its loads once every
load of the earlier job is done, so its first blocks fill the slots that
the earlier job releases.

Encode jobs
-----------

An encode job sends every block through three stages of its own, in block
order: TB input (``tbin_cmd`` to the CRC attach stage, which reads the
block's part of the transport block, attaches the CRCs and fillers and
passes the information columns to the encoder), encode (``enc_cmd``) and
rate matching (``rm_cmd``). The commands and done records are those of the
internal interfaces chapter. ``tbin_cmd`` carries the job's IN_ADDR in
``llr_addr`` and ``rm_cmd`` carries OUT_ADDR in ``out_addr``, ``k0`` and
``e`` of the block. A block's ``rm_cmd`` is sent no later than its
``enc_cmd``, because the rate matcher must hold the command before the
encoder delivers the columns.

The encode stages are separate from the decode stages, so an encode job in
one job context runs while a decode job runs in the other. Only the
schedule read port and the DMA are shared, and the decoder's schedule reads
come first. The ``tbin_cmd`` of an encode block is not presented while a
decode block is between its slot allocation and its ``load_done``, so the
decoder's load does not share the DMA reads with the TB input. A TB input
that was already presented or under way when the load began is finished.
A second encode job waits until every block of the first has its
``rm_done``. Records are posted in dispatch order.

A done record with ``StageRetry`` sends the same command again and counts a
retry, except that ``StageRetry`` with kind ``FaultSlvErr`` from
``tbin_done`` or ``rm_done`` faults the job, because the DMA has already
retried the burst once. For ``enc_done`` the encoder encodes again from the information it
holds, for ``rm_done`` the rate matcher writes the block again from its
saved stream state, and for ``tbin_done`` the CRC attach stage reads the
block again from its checkpoint. An ``rm_done`` with ``StageFatal`` means
that the rate matcher has lost the block. It is also counted as a retry,
and both the block's ``rm_cmd`` and its ``enc_cmd`` are sent again, in that
order, so that the encoder delivers the codeword that it keeps until its
next command. An ``enc_done`` of the first delivery that arrives after
that ``rm_done`` is dropped. Past RETRY_LIMIT retries of the job, or after
a ``StageFatal`` in ``tbin_done`` or ``enc_done``, the job ends with FAULT:
the encode stages are aborted for the job and the record is posted after
they report idle.
Each encode stage has its own watchdog under WDOG_LIMIT, as the decode
stages have.

The encode sequencer (``mnc_fault_enc``) takes one encode job at a time,
the oldest running one first, and a job with FENCE only once the earlier
job in flight has its record ready to post. Each stage has at most one
command presented or outstanding, and a stage's next block waits for the
``StageOk`` done record of its previous block:

=========== ================================================================
command     presented when
=========== ================================================================
``tbin``    the previous block has its ``tbin_done``
``rm``      the previous block has its ``rm_done`` and the block's ``tbin``
            command has been accepted
``enc``     the previous block has its ``enc_done``, the block has its
            ``tbin_done`` and the block's ``rm`` command has been accepted
=========== ================================================================

A job is finished when every block has all three done records, and its
record is then posted in dispatch order. Retries of an encode job are
counted per job, not per block. A done record with ``StageRetry``, an
``rm_done`` with ``StageFatal`` and a watchdog trip each count one, and the
job faults when the count passes
RETRY_LIMIT. A trip leaves the command with the stage. When a job faults or
is aborted, the sequencer drops its commands one cycle after
``abort_job_o`` rises, like the decode stages, and job control waits for
``idle_job_i`` of every unit, the three encode units included, before it
posts the record. FIRST_FAIL_CB names the block of the stage report that
ended the job, and for the retry limit the block of the last retry.

The sequencer's reports to job control (a finished or faulted job, its
retries, FIRST_FAIL_CB and its fault log entries) leave through a
triplicated register, so job control takes each of them one cycle after the
stage report or trip that caused it. The retry sums and the RETRY_LIMIT
compare thus end in the sequencer. A job whose finish waits in that register
is not taken by the sequencer again.

The watchdog of an encode stage runs while the stage has a command
presented or outstanding and restarts on every handshake of the stage. It
uses the WDOG_LIMIT of the running encode job. A trip is counted in the
cycle after the timer reaches WDOG_LIMIT, and only if the stage still has
its command presented or outstanding. That cycle restarts all three
timers, and when several stages trip in one cycle only the first of
``tbin``, ``enc`` and ``rm`` is counted and logged. The stages of a block
wait on one another (a slow transport block read also holds the encoder
and the rate matcher), so one stall counts one retry per WDOG_LIMIT
rather than one per stage. Decode and encode stages have separate timers,
so the watchdog bound of a decode job does not count the cycles of an
encode job in the other job context, and an unload-stage trip is never
charged to an encode job.

While the sequencer holds a job, at least one encode stage has a command
presented or outstanding, so no more than WDOG_LIMIT + 1 cycles pass
without a handshake or a counted trip. A block takes six handshakes, a retry from a done
record adds two, and the retry that passes RETRY_LIMIT faults the job. An
encode job with ``C`` blocks therefore finishes or faults within

    T_enc = (6 C + 3 RETRY_LIMIT + 1) (WDOG_LIMIT + 1)

cycles of the cycle in which the sequencer takes it, and a fault posts the
record within the abort bound given below. The test ``codec_watchdog``
checks this bound for one stalled job of three blocks.

The encode sequencer alone, synthesized at the slow corner with
``make synth SYNTH_TOP=mnc_fault_enc SYNTH_KEEP= FILELIST=rtl/mnc_codec.f``
on commit 4c72428, has 5,064 cells and a worst slack of +3.99 ns, on a path
from its state to the rate matcher's command (``rm_cmd_o``), with the ports'
6 ns budget of the SDC. Job control of the decode-only build alone (``make
synth SYNTH_TOP=mnc_fault SYNTH_KEEP=``) has 56,858 cells, 11,409 of them
registers, and meets the clock with a worst slack of +3.06 ns on the same
commit, from the voted slot phases into the decode choice. The worst paths
into the dispatch state, the fault log and the statistics lag register have
+5.08 ns, +4.03 ns and +4.79 ns. The structure that keeps these paths short
is given in the implementation chapter. Job control of the codec build has
not been synthesized alone.

Dual-block mode
---------------

A slot takes two consecutive blocks of a job when the job's CTRL.DUAL_EN
was set at dispatch, the descriptor has DUAL_ALLOWED, ``Zc <= ZMax/2`` and
at least two blocks of the job are left to load. Job control then sends two
load commands to the same slot with ``half`` 0 and 1, one decode command
with ``dual`` set and ``cb`` naming the lower block, and one unload command
per block. A job with an odd number of blocks ends with a single block.

Verdicts and commits
--------------------

Each verdict is answered with one commit. A block is emitted only after a
commit without ``discard``.

============================================= ============================================
verdict                                       action
============================================= ============================================
status OK, CRC passed                         commit, the block is final
status OK, CRC failed, the decode converged,  commit with discard and decode the block
block not yet decoded again for this reason   again from its slot, counted as a retry
status OK, CRC failed, otherwise              commit, the block is final and failed
status RETRY                                  commit with discard and decode the block
                                              again from its slot, counted as a retry
status FATAL                                  fault the job, no commit
============================================= ============================================

A converged block that fails its CRC points at an upset in the read-out
path, so it is decoded once more. A block that converges to a codeword
whose CRC fails again is committed as failed, because decoding the same
slot gives the same result. A discarded block gets no ``unload_done``. The
decoder rewrites the hard decisions into a free buffer, and in dual mode
both halves are decoded again while only the blocks without a final commit
are unloaded.

Retries
-------

====================================== ==========================================
event                                  action
====================================== ==========================================
``load_done`` RETRY                    load the block again into the same slot
``wb_done`` RETRY                      send the block's write-back again
``dec_done`` RETRY, kind ECC_UNCORR    load the slot again, then decode it
``dec_done`` RETRY, other kinds        decode the slot again
verdict RETRY or read-out upset        decode again as above
``unload_done`` RETRY                  none, the output stage repeats the block
                                       from its checkpoint and reports again
watchdog trip                          none, the stage keeps its command
any FATAL status                       fault the job
====================================== ==========================================

Every row except FATAL counts one retry of the block (for a decode, of
every block in the slot) and of the job. The block's count beyond
RETRY_LIMIT, or the job's count of unload-stage retries beyond
RETRY_LIMIT, faults the job. These counts are compared before they
saturate, so a RETRY_LIMIT of 255 faults the job at the 256th retry,
while the record's RETRIES stops at 255.

A slot is not loaded again while a write-back reads it, and a combining
job must not add its LLRs twice to a region that it has already written.
A ``dec_done`` RETRY of kind ECC_UNCORR therefore faults the job instead,
when the job has HARQ_STORE and a block in the slot has its write-back
command presented or sent without ``wb_done``, or the job also has
HARQ_COMBINE and the block's write-back is done. A block of a job without
HARQ_COMBINE whose write-back is done is loaded again and keeps its
``wb_done``, because its region already holds the same values.

Watchdog
--------

Each stage (load, decode, unload, write-back) has one timer. It runs while
the stage has a command presented or outstanding, or, for the unload
stage, while a committed block waits for its ``unload_done``. It restarts
on every handshake of the stage. When it reaches WDOG_LIMIT, it trips: a
retry is counted on the oldest block waiting in the load, decode or
write-back stage, or on the oldest running job for the unload stage, and
a fault log entry with kind WATCHDOG is written. The block is found in the
voted state. A trip needs a cycle without a report or handshake of its
stage, and only such a report ends the wait of a block, so the block is
still waiting after the reports of that cycle. The stage keeps its
command. A WDOG_LIMIT of 0 turns the watchdog off. The oldest running
job's WDOG_LIMIT applies. A load that waits on the HARQ ordering has no
command presented and runs no timer, but the earlier job's write-back
that it waits for does.

A normal block takes eight handshakes (load command and done, decode
command and done, unload command, verdict, commit and ``unload_done``),
ten with HARQ_STORE (write-back command and done), and each retry adds at
most seven. While a job is the oldest in flight, one of its stages or a
stage of the next job always has work, and no more than WDOG_LIMIT cycles
pass between two handshakes of these stages without a trip, which counts
a retry. A job with ``C`` blocks, followed by a job with ``C'`` blocks (0
when there is none), therefore either posts its record or writes a fault
log entry within

    T = (C + C' + 1) (H + 7 RETRY_LIMIT) WDOG_LIMIT + 8 cycles

of the cycle in which it becomes the oldest job in flight, where ``H`` is
10 when either job has HARQ_STORE and 8 otherwise. The bound does
not include cycles in which the ring is full. A job that faults or is
aborted posts its record at most ``8 + WDOG_LIMIT`` cycles after its
abort begins (see below).

Faults and halt
---------------

A job faults on a FATAL stage status or when it exceeds its retries. The
fault takes effect in the cycle after the event that caused it, and the
job cannot finish in between. The retry counts of the blocks are compared
with RETRY_LIMIT in the voted state, so a block's retry that passes the
limit is the event in the cycle after the retry, and the block's slot is
not released meanwhile. The retries of a cycle are held in a register of
their own and added to the block counts in the next cycle, and the compare
takes the count together with the retries that wait. The job's count of unload-stage retries is
compared as it is counted. A descriptor with HARQ_COMBINE or FENCE
dispatched in that cycle already counts as dispatched while halted. Job
control then:

1. sets STATUS.HALTED and writes the fault log entry,
2. raises ``abort_job_o`` for the job and, one cycle later, withdraws
   every command of the job that is presented but not accepted, together
   with a pending commit,
3. releases the job's slots and hard-decision buffers and ignores any
   later done record of the job,
4. holds ``abort_job_o`` for at least eight cycles and until
   ``idle_job_i`` is high for the job, and then posts the record with
   status FAULT.

The wait in step 4 is bounded by the job's WDOG_LIMIT ``L``. If
``abort_job_o`` rises in cycle ``a`` and ``idle_job_i`` is still low for
the job in cycle ``a + 7 + L``, job control drops ``abort_job_o``, writes a
fault log entry with unit FAULT and kind WATCHDOG, and posts the record
anyway. The record is therefore presented to the ring by cycle

    a + 8 + L

when ``L`` is not zero. With ``L = 0`` the wait has no bound. A unit that
missed the bound may still hold work or outstanding accesses of the job
when the job number is reused, so software should treat this log entry
like a fatal error of the block and reset it.

An earlier job in flight continues. A later job in flight that has
HARQ_COMBINE or FENCE is aborted in the same cycle, because it may be
waiting on a region that the faulted job left incomplete. It runs steps 2
to 4 like the faulted job, writes no fault log entry, and posts status
ABORTED. If it had no load command accepted yet, it has made no memory
access. A later job in flight without these flags continues. While
STATUS.HALTED is set, every later descriptor with HARQ_COMBINE or FENCE
completes as ABORTED at dispatch. A write of HALT_CLEAR clears the halt
for descriptors dispatched from the next cycle on. A fault in the same
cycle as the clear leaves the halt set.

Records
-------

Records are posted in dispatch order. Status OK requires that every block
converged, that every CB CRC passed and that the TB CRC passed
(``tb_crc_ok`` of the last ``unload_done``). Otherwise a job that ran to
the end has status FAIL. The counts are taken from the final decode of
each block. FIRST_FAIL_CB is the first block that failed its CRC or did not
converge. The counts and FIRST_FAIL_CB of a decode job that ends FAULT,
or ABORTED in flight, cover the blocks committed before it ended.
FIRST_FAIL_CB is 255 when none of them failed, and TB_CRC_OK is 0 unless
the last block was unloaded. For a job that completes as INVALID, DESC_LOST or
ABORTED at dispatch, the counts and TB_CRC_OK are zero and FIRST_FAIL_CB
is 255.

CORRECTED and UNCORRECTABLE count the memory errors that the ``err_i``
events name for the job. An event carries one error of a kind in
``corrected`` or ``uncorrectable`` and the further errors of that cycle in
``more_corrected`` and ``more_uncorrectable``, and every source is counted
in the same cycle, so the counts are exact up to saturation. CORRECTED also
counts masked upsets of the job-control state while the job is the oldest
in flight, one per cycle with a mismatch.

HARQ_INCOMPLETE names the first block of a job with HARQ_STORE that has
no ``wb_done`` with status OK when the record is posted. It is 255 when
every block has one, for a job without HARQ_STORE, and for a job that
completes as INVALID, DESC_LOST or ABORTED at dispatch. A job that faults,
or is aborted in flight, names its first unwritten block, also when that
block was never loaded. Blocks below it are completely written, and the
regions from it on may be partly written or unchanged.

Fault log
---------

========================================= ============ =================== ==========
event                                     unit         kind                block
========================================= ============ =================== ==========
``load_done`` RETRY or FATAL              RATREC       from the record     the block
``wb_done`` RETRY or FATAL                RATREC       from the record     the block
``dec_done`` RETRY or FATAL               DEC          from the record     lower block
verdict or ``unload_done`` RETRY or FATAL CRC          from the record     the block
watchdog trip, load or write-back         RATREC       WATCHDOG            the block
watchdog trip, decode                     DEC          WATCHDOG            the block
watchdog trip, unload                     CRC          WATCHDOG            255
retry limit exceeded                      FAULT        RETRIES             the block
uncorrectable ``err_i`` event             the source   from the event      255
lost descriptor                           REGS         DESC_LOST           255
masked upset of job-control state         FAULT        TMR                 255
no idle report within the abort bound     FAULT        WATCHDOG            255
``tbin_done`` RETRY or FATAL              CRC          from the record     the block
``enc_done`` RETRY or FATAL               ENC          from the record     the block
``rm_done`` RETRY or FATAL                RATMATCH     from the record     the block
watchdog trip, ``tbin``, ``enc``, ``rm``  CRC, ENC,    WATCHDOG            the block
                                          RATMATCH
========================================= ============ =================== ==========

A bus error is logged with kind SLVERR, whether the response was SLVERR or
DECERR.

Events wait in one entry per stage (load, decode, unload and write-back),
one for the job events (retry limit, lost descriptor and upsets), one
per error source and, in the codec build, one per encode stage (``tbin``,
``enc``, ``rm``), and one entry is written per cycle in that order. The
error sources are, in order, the DMA, rate recovery, the schedule unit,
the decoder and the CRC unit, followed in the codec build by the encoder,
the rate matcher and the CRC attach stage, whose entries name unit CRC. An event
that finds its entry still waiting is counted in the record but not
logged.

HARQ ordering
-------------

A job with HARQ_STORE reserves its whole store range, from its HARQ
address to that address plus ``C`` times the region stride (``Ncb``
rounded up to 16 bytes), at dispatch. The stride is kept in the job
context in units of 16 bytes. The length is computed in the
dispatch pipeline and added to the address there in two halves, so the
range is complete when the job is dispatched. The reservation is released block
by block from the bottom. Its held part starts at the region of the
lowest block of the job that has no ``wb_done`` with status OK, or at the
end of the range when every block has one. A block counts as unwritten
from dispatch until its ``wb_done``, whether or not it has been loaded.
The held part follows a ``wb_done`` two cycles later, and a command that
waits on it sees the change one cycle after that. When a job faults or
is aborted, its held part stays where it is until every unit reports idle
for the job, which includes every write response, and the reservation
ends when the record is ready to post.

An access of a later job to the region of one of its blocks, from the
region address to the address plus the region stride, waits while it
overlaps the held part of the earlier job in flight. This applies to the
HARQ preload, which is part of the block's load command, and to the
block's write-back command. The command is then not presented, and the
later job's later blocks wait behind it, because loads and write-backs
are sent in block order. A job without overlap waits for nothing. The
earlier job is always the oldest job in flight and never waits on the
later one.

A write-back of a later job also waits while its region overlaps the
region of a block of an earlier job with HARQ_COMBINE that still holds a
slot, because a ``dec_done`` RETRY of kind ECC_UNCORR loads that block
again, and its preload must read the region as before. Apart from such a
reload, a later job cannot write a region before the earlier job has read
it, because the later job loads only after every load of the earlier job
is done, and a block's write-back follows its load.

A job with FENCE starts its first load only after the earlier job in
flight has its record ready to post, which means that every write of that
job, output and HARQ write-back, has its response.

Where requests meet
-------------------

The queue, ring and register cases are given in the interface and
register chapters. Inside job control:

========================================== ===========================================
case                                       outcome
========================================== ===========================================
fault and HALT_CLEAR in one cycle          the halt stays set
done record of an aborted job              accepted and ignored
several stages report in one cycle         all reports are taken in that cycle
verdict while a commit is waiting          the verdict waits in its register, with
                                           ``verdict_ready`` low
HARQ preload or write-back of a later job  the command is not presented until the
overlapping the held store range of the    earlier job's ``wb_done`` for the
earlier job                                overlapped block has moved the held part
                                           past the region
write-back of a later job overlapping a    the command is not presented until that
region of an earlier combining job's       slot is released
block in a slot
``wb_done`` and the block's commit in one  both are taken, and the slot is released
cycle                                      in that cycle
``wb_done`` of a block whose commit is     the slot is held until its last
still outstanding, or the reverse          ``wb_done`` and last commit
fault of the earlier job while a later     the later job is aborted and posts
combining or fenced job waits on it        ABORTED after the faulted job's record
ring full                                  the record waits with every block of the
                                           job done, and the next job runs up to its
                                           own record
========================================== ===========================================

Cover points
------------

The cover properties at the end of ``mnc_fault`` and ``mnc_fault_enc``
count commands and records held by the unit that receives them, and a
command taken in the cycle of its stage's report on an earlier one.

=================== =====================================================================
cover point         what it counts
=================== =====================================================================
``c_load_held``     a load command held by rate recovery
``c_wb_held``       a write-back command held by rate recovery
``c_dec_held``      a decode command held by the decoder
``c_unload_held``   an unload command held by the CRC unit
``c_record_held``   a completion record held by the register unit (ring full)
``c_tbin_held``     a TB input command held by the CRC attach stage
``c_enc_held``      an encode command held by the encoder
``c_rm_held``       a rate matching command held by the rate matcher
``c_wb_and_done``   a write-back command taken in the cycle of a ``wb_done``
``c_enc_and_done``  an encode command taken in the cycle of an ``enc_done``
=================== =====================================================================

A commit is never held. The CRC unit enters its commit state in the
cycle in which job control takes the verdict, and the commit is formed
from the verdict register after that. The fault log stream has no ready, and
the descriptor request is answered without one.

Rate recovery's load engine, the decoder and the CRC unit take a command
only when idle and report from a done state, so their commands and reports
never share a cycle. The write-back engine can take the next command while
its report waits. Each encode stage gets its next command only after the
done record of its previous one, with one exception. After an ``rm_done``
with ``StageFatal`` the encode command is sent again without waiting for
the encoder's report on the first delivery, which can then meet the
command. Every command and record valid comes from the voted state, which
the reset clears, so nothing is transferred in the first cycle after
reset.
