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

Dispatch
--------

A descriptor is dispatched when CTRL.ENABLE is set, no configuration
register has a parity error, a schedule is loaded (SCHED_LOAD.READY) and
one of the two job contexts is free. Queue 0 has the highest priority. The
register unit presents one entry ahead, which stays counted in its queue
until it is dispatched, so an entry that is already presented is
dispatched before a higher-priority entry pushed after it. Jobs take the
job numbers 0 and 1 in turn.

CTRL.OVERLAP, CTRL.DUAL_EN, RETRY_LIMIT and WDOG_LIMIT are sampled per job
at dispatch. Changing them affects only later jobs.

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
NCB                               ``K - 2 Zc <= Ncb <= N``
QM                                1, 2, 4, 6 or 8
E0                                a multiple of ``Qm``, and at least ``Qm``
E1                                the same, when E1_FIRST is below NUM_CB
NUM_CB                            1 to 254
MAX_ITER                          not zero
OUT_ADDR, HARQ_ADDR               multiples of 16
IN_ADDR, OUT_ADDR, HARQ_ADDR      below ``2^Cfg.AddrWidth``
================================= ================================================

Block parameters
----------------

The lifting set index follows from ``Zc`` (``mnc_pkg::zc_lift_set``). The
start position ``k0`` of the rate recovery chapter is computed after
dispatch by restoring division, one quotient bit a cycle over six cycles,
before the job's first load. Block ``r``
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

With CTRL.OVERLAP set, the stages run at once on consecutive blocks: the
next block is loaded into the free slot while the other slot decodes, and
a block is unloaded while the next one decodes into the other
hard-decision buffer. With CTRL.OVERLAP clear, the next block (or pair of
blocks) is loaded only after the previous one has its ``unload_done``.

Up to two jobs are in flight. The later job starts its loads once every
load of the earlier job is done, so its first blocks fill the slots that
the earlier job releases.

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
RETRY_LIMIT, faults the job.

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
a fault log entry with kind WATCHDOG is written. The stage keeps its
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
not include cycles in which the ring is full, nor the wait after an abort
until every unit reports idle for the job.

Faults and halt
---------------

A job faults on a FATAL stage status or when it exceeds its retries. Job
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
each block. CORRECTED and UNCORRECTABLE count the ``err_i`` events that
name the job, and CORRECTED also counts masked upsets of the job-control
state while the job is the oldest in flight. FIRST_FAIL_CB is the first
block that failed its CRC or did not converge.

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
uncorrectable ``err_i`` event             DMA to CRC   from the event      255
lost descriptor                           REGS         DESC_LOST           255
masked upset of job-control state         FAULT        TMR                 255
========================================= ============ =================== ==========

Events wait in one entry per stage (load, decode, unload and write-back),
one for the job events (retry limit, lost descriptor and upsets) and one
per error source, and one entry is written per cycle in that order. An event
that finds its entry still waiting is counted in the record but not
logged.

HARQ ordering
-------------

A job with HARQ_STORE reserves its whole store range, from its HARQ
address to that address plus ``C`` times the region stride (``Ncb``
rounded up to 16 bytes), at dispatch. The reservation is released block
by block from the bottom. Its held part starts at the region of the
lowest block of the job that has no ``wb_done`` with status OK, or at the
end of the range when every block has one. A block counts as unwritten
from dispatch until its ``wb_done``, whether or not it has been loaded.
The held part follows a ``wb_done`` one cycle later. When a job faults or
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
verdict while a commit is waiting          the verdict waits, with ``verdict_ready``
                                           low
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
