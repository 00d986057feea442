DMA engine
==========

``mnc_dma`` moves every byte between the codec and memory through one AXI4
manager port of 128 bits. A read engine serves four read clients and a
write engine serves three write clients. Both split client requests into
INCR bursts of at most 16 beats of 16 bytes (AxSIZE 4). The first burst of
a request ends at the next 256-byte boundary and every later burst covers
one aligned 256-byte block, so no burst crosses a 4 KB boundary. Reads may
start at any byte. Writes start on a 16-byte boundary.

Ports
-----

The port list is fixed by the ``u_dma`` instance in ``mnc_top``. The AXI
request and response structs are type parameters with the field names of
``mnc_axi_req_t`` and ``mnc_axi_resp_t``. The ID width is
``Cfg.AxiIdWidth`` (at least 3) and the address width ``Cfg.AddrWidth``.

=================== ====== ================================================
port                dir    meaning
=================== ====== ================================================
``axi_req_o``       out    AR, AW and W channels, R and B ready
``axi_resp_i``      in     AR, AW and W ready, R and B channels
``rd_req_*``        in     read request stream per client (``mnc_dma_req_t``)
``rd_data_*``       out    read data stream per client (``mnc_dma_rdata_t``)
``wr_req_*``        in     write request stream per client
``wr_data_*``       in     write data stream per client (``mnc_dma_wdata_t``)
``wr_resp_*``       out    write response stream per client (``mnc_dma_wresp_t``)
``abort_job_i[j]``  in     drop the work of job ``j`` (level)
``idle_job_o[j]``   out    job ``j`` holds no state in the DMA
``err_o``           out    buffer error events (``mnc_err_t``)
=================== ====== ================================================

Client indices are ``RdClientLlr``, ``RdClientHarq``, ``RdClientSched`` and
``RdClientTb`` for reads, and ``WrClientTb``, ``WrClientHarq`` and
``WrClientEnc`` for writes. A request carries a byte address, a byte length
from 1 to 2^24 - 1 and a job bit. Request ready is low during reset and in
the first cycle after it. Other AXI attributes are fixed: AxBURST INCR,
AxCACHE, AxLOCK, AxPROT and AxQOS zero.

Read engine
-----------

Each read client has a two-entry request queue and a splitter that turns
the current request into bursts. A burst needs one of eight reassembly
slots of 16 beats. Clients are served round-robin, one burst a cycle, and a
burst takes the lowest free slot. Its ARID is the slot number, so AXI keeps
the beats of one slot in order while responses of different slots may
return in any order and interleaved at beat level. At most eight reads are
outstanding because a slot holds one burst at a time. RREADY is always
high, because every burst owns its slot before its address is sent.

The reassembly buffer holds 8 x 16 words of 144 bits, the 16 data bytes and
one even parity bit per byte. Each slot counts the beats it has received
and the leading beats that arrived without error.

Delivery follows request order per client. Every client has an order queue
of 16 entries that names its bursts in stream order. The head entry of each
queue is also held in the client's delivery state and is reloaded in the
cycle in which the client moves on, is rewound or has a burst pushed into its
empty queue. A single arbiter
picks, each cycle, one client whose head burst has its next beat in the
buffer and whose four-beat output queue has room for it and for the beats
of the client still in the pipeline, and reads that beat. The buffer word is
registered at the end of the next cycle (the read stage) and checked and
realigned in the cycle after that (the check stage). A beat that fails its
parity check rewinds its client to that beat. A read of the same client in
the read stage is then dropped, and the client is not picked in that cycle.
A client that waits for a
slot, or whose output queue is full, is skipped, so one stream never blocks
the data of another. There is no limit on the slots a single stream may
hold. This is safe because every client consumes each stream it requested
without waiting for another DMA stream (Internal interfaces, section DMA
client ports). A slot is released when its last beat has
passed the parity check, and a new burst can take it in the same cycle.

Stream byte ``i`` leaves in lane ``i mod 16`` of beat ``i / 16``. With a
start offset ``o = addr mod 16`` different from zero, output beat ``k`` is
bytes ``o`` to 15 of memory beat ``k`` followed by bytes 0 to ``o - 1`` of
memory beat ``k + 1``, so the first memory beat of the stream produces no
output and is held. When the stream's last output beat lies entirely in the
last memory beat (``o + ((len - 1) mod 16) < 16``), that beat is sent from
the held data in one extra cycle. ``last`` is set on the final beat and
bytes past the length are undefined.

Write engine
------------

Each write client has a table of four requests, answered in order. The
splitter of a client claims a buffer slot for its next burst when the
client has no slot being filled, so a client fills one burst at a time.
The client's data beats are written into the slot, one beat a cycle across
all clients in round-robin order, with SECDED check bits (137-bit words).
There are six slots of 16 beats, so two can fill while four are
outstanding.

A burst is sent only after all its data is in the buffer. Its AW is issued
when fewer than four writes are outstanding, and its W beats follow once
the AW handshake is done, in AW order. A W beat therefore never precedes its
AW, and a client that stalls its data stream holds only the slot it fills,
never the W channel. On the final beat of a request, WSTRB covers only the
bytes below the request length. The burst's data stays in its slot until
its BRESP. BREADY is always high. A request gets its response once every
burst of it has its final BRESP.

Ordering
--------

======================================= ===========================================
case                                    order
======================================= ===========================================
streams of one read client              delivered in request order
responses of one write client           in request order
bursts on AR or AW                      free across clients and across slots
read data of different slots            any order, interleaved at beat level
W beats                                 AW order, each burst after its AW handshake
a read and a write to the same address  not ordered by the DMA
======================================= ===========================================

Overlapping reads and writes are ordered by job control, which waits for
write responses before it reads an address that was written.

Errors and retries
------------------

A burst's response is OKAY when every beat (or the BRESP) is OKAY or EXOKAY.

============================================ =========================================================
event                                        action
============================================ =========================================================
read SLVERR, first time for the burst        the burst is sent again once its last beat has arrived
read SLVERR, second time                     the stream ends with a beat that has ``err`` and ``last``
read DECERR                                  the stream ends with ``err`` and ``last``, no retry
parity error on delivery                     the burst is sent again, beats already delivered stay
fourth parity error in one burst             the stream ends with ``err`` and ``last``
write SLVERR, first time for the burst       AW and all W beats of the burst are sent again
W beat spoilt in the W output queue          the same as a first SLVERR, once the BRESP is in
write SLVERR twice, or DECERR                the request's response has ``err`` set
SECDED single error on a W beat              corrected, the beat is written
SECDED double error on a W beat              the beat is sent with WSTRB zero, the response has ``err``
============================================ =========================================================

A stream that ends early delivers every output beat formed from memory
beats that arrived without error before the failure, then the error beat. Its remaining bursts are
received and dropped, and bursts not yet issued are never issued. The
client's later streams continue normally.

``err_o`` carries one event a cycle from two four-entry queues, one per
engine, served in turn. The read engine can see a parity error on delivery
and errors at the client output queues in one cycle. Output-queue
errors wait, counted per job, and join the next event of their job, which
carries them in ``more_corrected`` and ``more_uncorrectable``. A parity
error that leads to a re-issue is reported as corrected, and the fourth one
of a burst as uncorrectable, both with kind ``FaultParity``. A corrected
word of an output queue or of the realign residue is reported as
corrected, and an output beat that still fails its parity as
uncorrectable, both with kind ``FaultParity``. A SECDED error on a W beat
is reported as corrected (kind ``FaultNone``) or uncorrectable (kind
``FaultEccUncorr``), and a W beat spoilt in the W output queue as
corrected with kind ``FaultParity``, because its burst is sent again. A W
queue event in the same cycle as a W buffer event of the other job is not
reported. AXI errors are not reported on ``err_o``. Job control sees them
through the ``err`` flag of the stream or of the write response. The
registered event is held twice, and an event whose copies differ leaves
as one uncorrectable event of kind ``FaultParity``.

Abort and idle
--------------

``abort_job_i[j]`` is a level, held until ``idle_job_o[j]`` is high.
While it is high:

- no AR or AW of job ``j`` is issued, except one already presented on the
  channel, which must stay valid;
- every open read stream of job ``j``, and every read request of job ``j``
  accepted meanwhile, ends with one beat that has ``err`` and ``last`` set;
- write requests are accepted as usual, and the client still sends the
  data of each write request it made. The DMA takes these beats at full rate
  and drops the bursts of job ``j`` unsent, and each request that lost a
  burst gets a response with ``err``;
- outstanding bursts of job ``j`` are completed on AXI and their data is
  dropped.

``idle_job_o[j]`` is high when no read stream or write request of job ``j``
is queued, being split, held in a slot, waiting in an output queue or
waiting for its response.

Throughput
----------

Reads use eight slots of 16 beats, so 128 beats are in flight, which covers
a memory latency of 100 cycles at one beat a cycle. Writes are limited to
four outstanding bursts. A slot is held from its AW handshake through its
16 W beats and the BRESP latency, about 120 cycles, so the write engine
carries about 4 x 16 / 120 = 0.53 beats a cycle. Each unaligned read
stream whose last output beat comes from the held data costs one cycle, and
a splitter takes one cycle between two requests.

The ``rate`` step of the unit testbench measures the rates with a fixed
latency of 100 cycles (address handshake to first read beat, last write
beat to BRESP), no backpressure and no beat-level interleaving, on one read
client and one write client with streams of 256 KB. Read beats are counted
at the client from the first to the last beat, write beats at the client's
data port. The figures below are from seeds 1 to 10 (``dma@1`` to ``dma@3``
of ``make test ONLY=dma@``, and seeds 4 to 10 from a copy of the test list).

============================== ================= =================
case                           read beats/cycle  write beats/cycle
============================== ================= =================
read alone                     0.994 to 0.997
write alone                                      0.530
read and write together        0.988 to 0.996    0.537 to 0.543
============================== ================= =================

The read figure misses the target of one beat a cycle by 0.3 to 1.2 %. The
memory model returns bursts that are due at the same time in random order,
and a burst that arrives ahead of an earlier one of the same stream holds
its slot until the earlier one has been delivered. The slot loop (about
121 cycles for 16 beats) leaves only 7 cycles of slack under 128 beats in
flight, so such a reordering costs a few idle cycles on R. With a copy of
the model changed to return the oldest due burst first, the same step gave
1.000 beats a cycle alone and together with writes (seeds 1 and 2). The
testbench prints a warning when the read rate is below 1.0. As a guard
against regressions it fails below 0.95 reads or 0.5 writes a cycle.

Upset protection
----------------

The data on its way through the DMA is protected end to end between the
protected buffers. The table lists each class of state and what one upset
there does.

======================================== ============================== ==============================
state                                    protection                     result of one upset
======================================== ============================== ==============================
reassembly buffer                        parity per byte                burst sent again, or the
                                                                        stream ends with ``err``
buffer read register (``mem_word_q``)    parity per byte, as in the     burst sent again, or the
                                         buffer                         stream ends with ``err``
realign residue (``residue_q``) and      SECDED over the data and the   corrected and counted; the
client output queues (``u_out``)         buffer's byte parity, which    flags outvoted
                                         still travels to the client
                                         port; ``last``, ``err`` and
                                         the job bit held three times
                                         and voted
write buffer                             SECDED                         corrected, or WSTRB zero and a
                                                                        response with ``err``
W output queue (``u_wout``)              parity per byte and strobe,    the beat goes out with WSTRB
                                         WLAST and slot number held     zero, and the burst is sent
                                         three times                    again from its slot after its
                                                                        BRESP; counted; WLAST and slot
                                                                        outvoted
registered ``err_o`` events of the       two copies                     one uncorrectable
engines and of the unit                                                 ``FaultParity`` event instead
read slot table (state, counts, retry    triplicated                    corrected
flags, burst address)
read splitters and their request queues  triplicated                    corrected
queue of new read bursts (``u_new``)     triplicated                    corrected
AR stage, RREADY, open stream counts     triplicated                    corrected
order queues and delivery state per      triplicated                    corrected
client, read and check stages of the
delivery
pointers of the client output queues     triplicated                    corrected
(``u_out``)
write request tables, splitters and      triplicated                    corrected
fill pointers
write slot table (state, burst details)  triplicated                    corrected
queues of filled bursts and of W slots   triplicated                    corrected
(``u_full``, ``u_wq``)
AW stage, W beat count, W check stage,   triplicated                    corrected
BREADY
round-robin pointers of the five         triplicated                    corrected
arbiters
pending parity-event counts of the read  triplicated                    corrected
engine (``u_pend``) and the event flags
of the output queues and the residue
(``u_late``)
request ready held low in the first      triplicated                    corrected
cycle after reset (``u_live``)
pointers of the W output queue           triplicated                    corrected
error event queues of ``err_o``          triplicated                    corrected
======================================== ============================== ==============================

The triplicated registers are voted every cycle and each copy reloads from
the vote. The port list has no count of masked upsets, so a corrected
upset of the DMA leaves no trace in a record or register.

A spoilt W beat is sent once more, so a second
upset in the W queue on the same burst, or an upset after a first SLVERR
of the burst, gives a response with ``err``. An upset in the head of the
W queue while its beat waits for WREADY changes WDATA or WSTRB during the
handshake, which AXI does not allow. The beat is still caught by its
parity and the burst is sent again.

Timing
------

The reassembly buffer's read data is registered before its parity check,
because the macro's access time (5.3 ns at the slow corner) leaves too
little of the cycle for the check, the rewind of the client and the
arbiter that follows it.

The delivery state loops through the arbiter every cycle, and the loop is
kept short in three ways. The head entry of each order queue is held in the
delivery state, so the lookup of the queue by its read pointer happens a
cycle ahead. The next state of every client as if it were granted is formed
beside the arbiter, so only a select by the grant follows it. Each client's
realign residue has its own SECDED decoder, so the client of the check stage
selects an already corrected residue.

A synthesis of the unit alone at the slow corner
(``make synth SYNTH_TOP=mnc_dma SYNTH_KEEP=``) meets 15.625 ns with
0.73 ns of slack at worst, with ideal clocks and before repair, on the read
data ports. That path runs from the pointers of a client output queue
through the SECDED decoder and is timed against the output delay of 6 ns in
``syn/mnc.sdc``. Inside the unit the worst path has 2.84 ns, from a realign
residue through its decoder, the realign and the SECDED encoder of the
output queue. Paths into the delivery state have 3.61 ns at worst, from the
buffer read register through the parity check and the rewind, and paths
into the read stage register have 4.41 ns. The unit has 16,397 flops and
70,351 cells in that run. The slack of one path varies by a nanosecond and
more between runs of nearly the same RTL and between the unit alone and
the whole build, whose figures are in the README's results table.

The corrected and failed words of the output queues and the corrected
residue are counted one cycle after their handshake, because counting them
in the same cycle puts the SECDED decoders on the paths into the delivery
state and the event register (-1.07 ns for the corrected words, and
-1.16 ns in a codec-build synthesis for the failed ones). The client handshakes of rate recovery and of
the schedule unit are registered on the client side, so no path runs from
one unit into the other.

A read splitter advances its burst address to the next 16-beat boundary
after every burst that is not its last, instead of adding the burst
length, which keeps the length compare out of the address adder.

Assertions
----------

``mnc_dma`` checks on its AXI port that AR, AW and W hold valid and payload
until ready, that at most eight reads and four writes are outstanding, that
every burst is INCR of AxSIZE 4 with at most 16 beats and inside one 4 KB
page, that no W beat precedes its AW and a burst has at most 16 W beats,
and that R and B carry IDs of existing slots. The engines check slot
ownership, the beat count against RLAST, queue room, the head entry held
in the delivery state against its order queue, WLAST against the
request, the stability of client responses, nonzero request lengths and
aligned write addresses.

Cover points
------------

The cover properties at the end of ``mnc_dma``, ``mnc_dma_rd_deliver`` and
``mnc_dma_wr`` count backpressure on the client streams that the DMA
drives, and a write client's request taken in the cycle of a response to
an earlier request.

=============================== ==========================================================
cover point                     what it counts
=============================== ==========================================================
``c_llr_held``                  an LLR beat held by rate recovery, the client's output
                                queue not full
``c_llr_held_full``             the same with the output queue full, so the delivery
                                arbiter skips the client
``c_harq_held``                 a HARQ beat held by rate recovery, the queue not full
``c_harq_held_full``            the same with the queue full
``c_harq_resp_held``            a write-back response held by rate recovery
``c_tb_request_and_response``   a TB output request taken in the cycle of a response to
                                the CRC unit
``c_harq_request_and_response`` the same for the HARQ write-back client
=============================== ==========================================================

The other client streams are never held, so they have no cover point.
The schedule unit's input register takes a beat in every cycle of its
header and body states, and beats arrive only in those states. The CRC
attach stage takes read data, and the CRC unit takes write responses,
whenever they are out of reset, and the rate matcher's response ready is
tied high.

No read client has a request and read data of its own in one cycle. Rate
recovery's load engine makes one LLR and one HARQ request per block and
takes its next command only after both streams have ended. The schedule
loader and the CRC attach stage request a stream only after they have
taken the last beat of the previous one, which left the DMA at least a
cycle earlier. The rate matcher waits for the response of a block's only
request before it takes the next block, so its write client has no
request and response in one cycle either.

No client port transfers in the first cycle after reset. Request ready is
low in that cycle (``u_live``), and the read data and write response
streams come from queues and tables that the reset empties.

Verification
------------

The unit testbench ``dv/unit/dma`` runs the DMA against the AXI memory
model ``mnc_tb_axi_mem`` with random latency up to 128 cycles, random ready
on AR, AW and W, random gaps on R and B, and read responses interleaved
across IDs at beat level. Its steps are:

========== ==========================================================================
step       content
========== ==========================================================================
random     48 read streams per client and 32 write requests per client, both jobs,
           lengths up to 20,000 bytes across 4 KB, unaligned reads, partial final
           write beats, clients that stall data and responses, about 30 % of
           requests with an injected SLVERR once, SLVERR twice or DECERR, and
           single-bit upsets in both buffers
upsets     24 read streams per client with a single-bit upset in the reassembly
           buffer or the buffer read register about every 120 cycles
state      24 read streams and 16 write requests per client with a single-bit upset
           in one copy of a triplicated register about every 40 cycles, every
           register in turn; no data or event may change
control    one copy of each arbiter pointer, of the pending event counts and of the
           first-cycle ready flipped on a quiet unit, the ready checked in the first
           cycle after reset and no event allowed
queues     24 read streams and 16 write requests per client with single-bit upsets
           in the client output queues, the realign residue and the entries of the
           W output queue behind its head, about one every 8 cycles; a queue is hit
           again only after it has taken every entry anew, and the W queue only
           600 cycles after its last upset, so that the resend of a spoilt burst
           has ended; no stream or response may carry ``err``, and at least one
           corrected event must be seen
directed   a stuck bit in one read beat (three re-issues, then ``err`` after five
           beats, three corrected and one uncorrectable event), one and two
           stuck bits in one write buffer word, and a read burst with SLVERR
           from beat 10 on whose retry fails from beat 3 on (ten good beats,
           then ``err``)
abort      job 1 aborted under traffic of both jobs, job 0 checked byte for byte,
           no new burst of job 1 on AR or AW, ``idle_job_o`` checked
reset      reset in mid-traffic, then requests from the first cycle after reset
rate       the throughput figures above
========== ==========================================================================

The memory model gives one response to every beat of a burst, so the
mid-burst case is made by the testbench, which overrides RRESP per beat.
Read data is compared byte for byte with the model's memory, including the
number of good beats before an expected error beat. Write data is compared
after each response, and bytes past the request length must stay
unwritten. A test passes with the line ``PASS dma``.

The queue step was also run on two copies of the unit, one with the
output-queue and residue correction removed and one that ends a burst with
a spoilt W beat with ``err`` instead of sending it again. Both failed ``dma@1`` (a read stream
with ``err``, and a write response with ``err``).
