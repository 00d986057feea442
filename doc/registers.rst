Registers
=========

The block has one APB4 subordinate with 32-bit data and a 4 KB window.
Every register is 32 bits wide and word aligned. Registers hold the
configuration, stage descriptors into four priority queues, expose the
completion ring and the fault log, and control the single interrupt line
``irq_o``. The C header ``sw/mnc_regs.h`` gives the same offsets, masks and
shifts.

Transfers
---------

Every transfer takes one wait state. PADDR, PWRITE, PWDATA and PSTRB are
registered in the setup cycle, in a triplicated register, and every
decode, PSLVERR decision and write works from that register. The master
must therefore hold them from the setup cycle to the end of the access, as
APB requires. PREADY is low in the first access cycle, in which the
response and the read data are registered, and high in the second, which
returns them. A write takes effect in its first access cycle, and PSLVERR
of the second cycle tells whether it was accepted. PREADY, PRDATA and
PSLVERR are driven from registers, so no combinational path runs from
``apb_req_i`` to ``apb_resp_o``. PRDATA and PSLVERR are zero outside the
second access cycle.

====================== ============ ========================
transfer               wait states  access cycles
====================== ============ ========================
write                  1            2
read                   1            2
====================== ============ ========================

Reads of the completion ring and of the fault log start the RAM read in the
setup cycle, from PADDR on the bus, and decode the SECDED word in the first
access cycle. The ECC
counters and STATUS.RECORD_LOST count such a read once, in its second
access cycle. PPROT is ignored.

A transfer completes with PSLVERR in these cases, and a write that ends
with PSLVERR changes no state:

* the address is not in the map below, or PADDR[1:0] is not zero,
* a write to a read-only register (access RO),
* a write whose PSTRB is not 4'b1111,
* a push to a full queue, or while a staging word has a parity error,
* a write of RING_TAIL that the completion ring refuses (see below),
* a write of THRESH unless ``T0 <= T1 <= T2``,
* a write of 1 to SCHED_LOAD.START while a load is running,
* a ring or log read that meets an uncorrectable error. That read also
  sets STATUS.RECORD_LOST and IRQ_STATUS.RECORD_LOST, and returns zero.

Reads of the write-only registers (HALT_CLEAR and DESC_PUSH) return zero
without error.

Register map
------------

Access types: RO is read-only, RW read-write, W1C write 1 to clear, WO
write-only and WC cleared by any write. Reserved bits read as zero and
ignore writes.

====== ================ ====== ============ ==========================================
offset name             access reset        description
====== ================ ====== ============ ==========================================
0x000  ID               RO     0x4D4E434C   block identifier
0x004  VERSION          RO     build        revision and build options
0x008  CTRL             RW     0x00000000   enable, overlap and dual-block mode
0x00C  STATUS           RO/W1C 0x00000000   busy, halted, record lost, staging parity
0x010  IRQ_STATUS       W1C    0x00000000   pending interrupt causes
0x014  IRQ_ENABLE       RW     0x00000000   interrupt cause enables
0x018  IRQ_COALESCE     RW     0x00000001   completion interrupt coalescing
0x01C  HALT_CLEAR       WO     0x00000000   clears the halt after a job fault
0x020  RETRY_LIMIT      RW     0x00000002   retries allowed per code block
0x024  WDOG_LIMIT       RW     0x00100000   stage watchdog limit in cycles
0x028  SCHED_BASE_LO    RW     0x00000000   schedule image address, bits 31:0
0x02C  SCHED_BASE_HI    RW     0x00000000   schedule image address, bits 39:32
0x030  SCHED_LOAD       RW     0x00000000   schedule load start and state
0x034  CFG_ERR          RO     0x00000000   descriptor staging words with a parity error
0x040  ALPHA0           RW     0xCDEEDEFF   normalization codes, degree classes 0 and 1
0x044  ALPHA1           RW     0xDEFFDEFF   normalization codes, degree classes 2 and 3
0x050  THRESH           RW     0x00602008   normalization bin thresholds
0x060  ECC_QUEUE        WC     0x00000000   descriptor queue RAM error counts
0x064  ECC_RING         WC     0x00000000   completion ring RAM error counts
0x068  ECC_LOG          WC     0x00000000   fault log RAM error counts
0x06C  TMR_MISMATCH     WC     0x00000000   corrected triplicated register upsets
0x080  DESC_STAGE0      RW     0x00000000   descriptor word 0
...    ...              ...    ...          ...
0x0A4  DESC_STAGE9      RW     0x00000000   descriptor word 9
0x0B0  DESC_PUSH        WO     0x00000000   pushes the staged descriptor
0x0B4  QUEUE_STATUS     RO/W1C 0x00000000   queue fill levels and overflow flags
0x0B8  QUEUE_SEQ        RO     0x00000000   next sequence number of each queue
0x0C0  RING_HEAD        RO     0x00000000   completion ring head
0x0C4  RING_TAIL        RW     0x00000000   completion ring tail
0x0C8  LOG_COUNT        WC     0x00000000   fault log count and next index
0x100  RING_RECORD      RO     none         16 records of 4 words, 0x100 + 16 i + 4 w
0x200  LOG_ENTRY        RO     none         16 entries of 1 word, 0x200 + 4 i
====== ================ ====== ============ ==========================================

Fields
------

==================== ======= ================ =======================================================
register             bits    field            description
==================== ======= ================ =======================================================
VERSION              7:0     MINOR            minor revision, 0
VERSION              15:8    MAJOR            major revision, 1
VERSION              24:16   ZMAX             ``Cfg.ZMax`` of the build
VERSION              31      ENCODER          1 in the codec build, 0 in the decode-only build
CTRL                 0       ENABLE           dispatch descriptors from the queues
CTRL                 1       OVERLAP          run load, decode and unload on consecutive blocks at once
CTRL                 2       DUAL_EN          allow dual-block decoding
STATUS               0       BUSY             a job has not yet posted its record, or a descriptor
                                              is queued (RO)
STATUS               1       HALTED           a job has faulted and the halt is not cleared (RO)
STATUS               2       RECORD_LOST      a ring or log read met an uncorrectable error (W1C)
STATUS               3       CFG_PARITY       a descriptor staging word has a parity error (RO)
IRQ_STATUS           0       DONE             completion records are waiting (coalesced)
IRQ_STATUS           1       FAULT            a fault log entry was written
IRQ_STATUS           2       QUEUE_OVERFLOW   a push was refused by a full queue
IRQ_STATUS           3       RECORD_LOST      a ring or log read met an uncorrectable error
IRQ_STATUS           4       SCHED_LOADED     a schedule load has finished without error
IRQ_STATUS           5       SCHED_ERROR      a schedule load has failed
IRQ_ENABLE           5:0     (as IRQ_STATUS)  1 lets the cause drive ``irq_o``
IRQ_COALESCE         4:0     COUNT            records per completion interrupt, 0 acts as 1 and above 16 as 16
IRQ_COALESCE         31:16   AGE              age limit in units of 64 cycles, 0 turns the timer off
HALT_CLEAR           0       CLEAR            1 clears the halt of job control
RETRY_LIMIT          7:0     LIMIT            retries allowed per code block
WDOG_LIMIT           23:0    LIMIT            cycles a stage may go without progress, 0 turns it off
SCHED_BASE_HI        7:0     ADDR             address bits 39:32
SCHED_LOAD           0       START            write 1 to load the schedule image, reads as BUSY
SCHED_LOAD           1       READY            a valid schedule is loaded (RO)
SCHED_LOAD           2       ERROR            the last load failed (RO)
CFG_ERR              9:0     (reserved)       read as zero
CFG_ERR              10      STAGE            a descriptor staging word has a parity error
ALPHA0, ALPHA1       31:0    CODE             4-bit code ``a[d][b]``, meaning ``a/16``, at bit
                                              ``4 (4 d + b)`` of the pair ALPHA1:ALPHA0
THRESH               7:0     T0               lowest bin threshold in units of 1/256
THRESH               15:8    T1               middle bin threshold
THRESH               23:16   T2               highest bin threshold
ECC_QUEUE, _RING,    15:0    CORRECTED        reads that corrected a single-bit error, saturating
_LOG                 31:16   UNCORRECTABLE    reads that met an uncorrectable error, saturating
TMR_MISMATCH         15:0    COUNT            cycles in which a copy of a triplicated register
                                              of the unit disagreed, saturating
DESC_PUSH            1:0     QUEUE            queue that receives the staged descriptor
QUEUE_STATUS         8q+4:8q LEVEL            entries in queue ``q``, the one presented to
                                              job control included (RO)
QUEUE_STATUS         8q+7    OVERFLOW         a push to queue ``q`` was refused (W1C)
QUEUE_SEQ            8q+7:8q SEQ              sequence number of the next push to queue ``q``
RING_HEAD            4:0     HEAD             records posted, modulo 32
RING_TAIL            4:0     TAIL             records freed by software, modulo 32
LOG_COUNT            15:0    COUNT            entries written since the last clear, saturating
LOG_COUNT            19:16   NEXT             index of the next entry to be written
==================== ======= ================ =======================================================

Configuration registers
-----------------------

Every register that job control, the decoder, the schedule unit or the
interrupt logic reads is a configuration register: CTRL, IRQ_ENABLE,
IRQ_COALESCE, RETRY_LIMIT, WDOG_LIMIT, SCHED_BASE_LO, SCHED_BASE_HI, ALPHA0,
ALPHA1 and THRESH. They are triplicated like the other voted state of the
unit. The three copies are voted bit by bit every cycle, each copy reloads
from the vote, and a write loads all three. An upset of one copy is
therefore outvoted before any unit sees it, lasts one cycle and is counted
in TMR_MISMATCH. A job in flight keeps running on the written values, and
software has nothing to repair.

Dispatch is never held for the configuration registers. CFG_ERR bits 9:0
read as zero and no fault log entry of kind CFG_PARITY is written, because
a bitwise vote leaves no disagreement that it cannot mask.

The reset values of ALPHA0 and ALPHA1 hold the codes chosen by the
error-rate study of the performance chapter, by degree class (rows) and
bin (columns):

============ ===== ===== ===== =====
degree class bin 0 bin 1 bin 2 bin 3
============ ===== ===== ===== =====
0            15    15    14    13
1            14    14    13    12
2            15    15    14    13
3            15    15    14    13
============ ===== ===== ===== =====

The reset thresholds are 8, 32 and 96 in units of 1/256.

Descriptors
-----------

A descriptor is ten words, staged in DESC_STAGE0 to DESC_STAGE9, with
the layout of the descriptor table in the interface chapter. Word 0 holds
the least significant bits of ``mnc_pkg::mnc_desc_t``. Job control checks
the fields at dispatch, as the job control chapter describes.

To submit a job, software writes the ten staging words and then writes the
queue number to DESC_PUSH. The push copies the staging words into the tail
of the queue and leaves the staging words unchanged, so a second push
enqueues the same descriptor again. Queue 0 has the highest priority. Each
queue holds 16 descriptors in SECDED RAM. The entry takes the queue's
sequence number, which QUEUE_SEQ shows before the push and which the
completion record returns. Sequence numbers count pushes per queue modulo
256 and are kept in triplicated registers, so a gap in the sequence numbers
of the records means that a record was lost.

A push to a queue that holds 16 entries ends with PSLVERR, sets the queue's
OVERFLOW bit and IRQ_STATUS.QUEUE_OVERFLOW, and does not change the queue.
Each staging word keeps a parity bit, and a push while any staging word has
a parity error ends with PSLVERR. CFG_ERR.STAGE and STATUS.CFG_PARITY are
set until that word is rewritten. The staging words need no vote, because a
refused push is seen by software before any job exists.

The register that presents the head of a queue to job control keeps a
parity bit per 32-bit word. The queue RAM reads the entry a second time in
the cycle after the first read, so that the second copy is on the RAM
output while the answer is presented. When a word of the answer register
fails its parity check, the answer is taken from that second read instead,
in the same cycle, and ECC_QUEUE.CORRECTED counts it. Job control still
receives the answer two cycles after its request. The second read is not
passed through the SECDED decoder, because the decoder would not fit in
that cycle. It is therefore used only when the first read of the word was
clean. An entry whose first read was uncorrectable completes as DESC_LOST,
with its queue and sequence number, and ECC_QUEUE.UNCORRECTABLE counts it.
So does an entry whose first read was corrected and whose answer register
then fails its parity check. ECC_QUEUE counts a queue read one cycle after
the read.

The slot of the entry is reserved for the cycle of the second read. A push
to the same queue in that cycle sees the queue as full, as it was before
the entry was read, and ends with PSLVERR and OVERFLOW.

Completion ring
---------------

Job control posts one record of four words per job, in dispatch order, into
a ring of 16 records in SECDED RAM. RING_HEAD counts posted records and
RING_TAIL counts records freed by software, both modulo 32. The ring holds
``(RING_HEAD - RING_TAIL) mod 32`` records, the oldest at index
``RING_TAIL mod 16``. Record ``i`` word ``w`` is read at ``0x100 + 16 i +
4 w``, with the layout of the completion record table in the interface
chapter. Word 0 holds the least significant bits of
``mnc_pkg::mnc_record_t``.

To read records, software reads RING_HEAD, reads the records from the
tail up to the head, and then writes the new tail to RING_TAIL. A
RING_TAIL write is accepted when ``(new - old) mod 32`` is at most
``(RING_HEAD - old) mod 32``, and otherwise ends with PSLVERR. While the
ring holds 16 records, job control waits to post and drops nothing.

A record becomes readable in the cycle after RING_HEAD counts it. A post
never waits for a read. A read whose setup cycle is the cycle in which its
entry is posted returns the new record, which is forwarded with its check
bits and decoded like a RAM word.

Fault log
---------

Every fault writes one entry into a log of 16 words in SECDED RAM, at
index LOG_COUNT.NEXT, which then advances modulo 16, so the newest 16
entries are kept. A write of LOG_COUNT clears the count and NEXT. An entry
logged in the same cycle as that write counts after the clear.

==== ======= ====== ==========================================================
word bits    field  description
==== ======= ====== ==========================================================
0    3:0     KIND   fault kind, ``mnc_pkg::mnc_fault_e``
0    7:4     UNIT   unit that reported it, ``mnc_pkg::mnc_unit_e``
0    15:8    CB     code block index, 255 when the fault belongs to no block
0    31:16   TAG    tag of the job, zero when the fault belongs to no job
==== ======= ====== ==========================================================

A log read of the entry that is written in the same cycle returns the new
entry.

Interrupts
----------

``irq_o`` is high while any bit of IRQ_STATUS is set together with its
IRQ_ENABLE bit. Software clears a cause by writing 1 to its IRQ_STATUS bit.
A cause that is raised in the same cycle as its clear stays set.

The completion interrupt is coalesced. Each posted record counts as
unsignalled. IRQ_STATUS.DONE is set, and the unsignalled count returns to
zero, when the count reaches IRQ_COALESCE.COUNT, or when the timer reaches
64 times IRQ_COALESCE.AGE cycles. The timer runs while the count is
nonzero and restarts when the count returns to zero. After reset every
record sets DONE.

Upset protection
----------------

Every flop of the register unit is covered by one of the checks below.
Triplicated registers are voted every cycle and each copy reloads from the
vote, so a single upset is corrected within a cycle and counted in
TMR_MISMATCH.

=================================== ============================== ==========================================
state                               protection                     effect of one upset
=================================== ============================== ==========================================
configuration registers             triplicated                    corrected, TMR_MISMATCH
descriptor staging words            parity per word                push refused with PSLVERR,
                                                                   CFG_ERR.STAGE and STATUS.CFG_PARITY
                                                                   until the word is rewritten
queue head register                 parity per word, second RAM    answer taken from the second read,
                                    read                           counted in ECC_QUEUE.CORRECTED
queue, ring and log RAMs            SECDED                         corrected and counted, or DESC_LOST,
                                                                   or PSLVERR and RECORD_LOST on a read
queue push and pop state, ring and  triplicated                    corrected, TMR_MISMATCH
log pointers
log entry forwarded to a read       SECDED, as a RAM word          corrected and counted in ECC_LOG, or
                                                                   PSLVERR and RECORD_LOST
record forwarded to a ring read     SECDED, as a RAM word          corrected and counted in ECC_RING, or
in its post cycle                                                  PSLVERR and RECORD_LOST
forward select of the log and ring  triplicated                    corrected, TMR_MISMATCH
reads
APB request, transfer phase, read   triplicated                    corrected, TMR_MISMATCH
response and wait state
interrupt causes, RECORD_LOST,      triplicated                    corrected, TMR_MISMATCH
overflow flags, schedule status
edges, SCHED_LOAD and HALT_CLEAR
pulses
coalescing count and timer          triplicated                    corrected, TMR_MISMATCH
ECC and TMR_MISMATCH counters       triplicated                    corrected, TMR_MISMATCH
=================================== ============================== ==========================================

An upset of a staging word is the only one that needs software, which
writes the staging words again before it repeats the refused push.

Halt
----

STATUS.HALTED is set by a job fault and cleared by writing 1 to
HALT_CLEAR.CLEAR. The job control chapter gives its effect on later jobs.

Schedule load
-------------

Writing 1 to SCHED_LOAD.START makes the schedule unit load the image at
SCHED_BASE. SCHED_LOAD.START reads as 1 until the load ends.
IRQ_STATUS.SCHED_LOADED is set when READY rises and
IRQ_STATUS.SCHED_ERROR when ERROR rises.

Cover points
------------

The register unit has no cover property on its stream to job control.
The descriptor answer has no ready, because job control must take it, and
it follows its request by exactly two cycles, with no further request in
between, so a request and an answer never share a cycle. ``desc_valid`` is
a register that the reset clears, so no answer leaves in the first cycle
after reset. The completion records that job control sends are counted
there (``c_record_held``).

Timing
------

A synthesis of the unit alone at the slow corner
(``make synth SYNTH_TOP=mnc_regs SYNTH_KEEP=``, commit 014b9d7) meets
15.625 ns with 2.41 ns of slack at worst, with ideal clocks and before
repair, on the read of the queue RAM into the parity of the queue answer.
Every decode, PSLVERR decision and write strobe starts at the registered
request, so the only paths from ``apb_req_i`` are the ring and log RAM
reads that a read starts in its setup cycle, with 3.67 ns of slack.
LOG_COUNT is cleared by any full aligned write, because it refuses none,
and the configuration registers and the staging words are written on a
full aligned write to their address alone, THRESH only with its
thresholds in the order given above. These are exactly the writes that
PSLVERR accepts at those addresses, and the assertions
``a_cfg_strobe_accepted``, ``a_cfg_strobe_taken`` and
``a_stage_strobe_taken`` check it in simulation.
