Minicoy-LDPC interface specification
====================================

Minicoy-LDPC decodes 3GPP NR LDPC transport blocks (base graphs 1 and 2,
all 51 lifting sizes) from rate-matched int8 LLRs in memory and writes the
hard-decision transport block back to memory. Software computes the
segmentation of TS 38.212 section 5.2.2 and posts one descriptor per
transport block through APB. The block fetches and writes its data as an
AXI4 manager and reports each job in a completion record. This chapter
states what is seen at the ports. The following chapters define the
values: rate recovery and the output stream, the decoder arithmetic, the
registers and job control.

Ports
-----

================ ====== =================== ==========================================
port             dir    type                description
================ ====== =================== ==========================================
``clk_i``        in     logic               the only clock, 64 MHz nominal
``rst_ni``       in     logic               asynchronous reset, active low
``apb_req_i``    in     ``apb_req_t``       APB4 request (12-bit address, 32-bit data)
``apb_resp_o``   out    ``apb_resp_t``      APB4 response (PREADY, PRDATA, PSLVERR)
``axi_req_o``    out    ``axi_req_t``       AXI4 manager AW, W, AR channels, B and R ready
``axi_resp_i``   in     ``axi_resp_t``      AXI4 AW, W, AR ready, B and R channels
``irq_o``        out    logic               level interrupt, high while an enabled
                                            status bit is set
================ ====== =================== ==========================================

The top ``mnc_top`` takes one configuration struct ``Cfg`` of type
``mnc_pkg::mnc_cfg_t`` and the four request and response types as type
parameters. The defaults in ``mnc_pkg`` have the field names that the
block uses, with a 40-bit AXI address and a 4-bit AXI ID.

======================= ========= ============================================
``Cfg`` field           default   meaning
======================= ========= ============================================
``ZMax``                384       decoder lanes, the largest accepted ``Zc``
``HasEncoder``          0         codec build (1) or decode-only build (0)
``AddrWidth``           40        AXI address bits, at most 40
``AxiIdWidth``          4         AXI ID bits, at least 3
``LlrWidth``            6         LLR bits after ingress saturation (±31)
``ChWidth``             8         channel-buffer and HARQ value bits
``PWidth``              9         decoder soft-value bits
``MsgMagWidth``         6         check-to-variable magnitude bits
``FracBits``            1         fractional bits added to channel values in
                                  the decoder
``MsgOffset``           2         offset taken off a normalized minimum
``QueueDepth``          16        descriptors per queue
``RingDepth``           16        completion-ring records
``FaultLogDepth``       16        fault-log entries
``QFifoDepth``          32        decoder Q FIFO entries
``SchedWords``          512       schedule RAM words
======================= ========= ============================================

Reset
-----

``rst_ni`` resets the whole block at once. Its assertion takes effect
asynchronously, and its release is synchronized inside the block, which
leaves reset on the second rising clock edge after ``rst_ni`` rises. The
synchronizer is built three times and its release is voted, so an upset of
one of its flops does not reset the block.
While ``rst_ni`` is low and until that release, PREADY is low, every AXI
VALID and READY driven by the block is low, and no APB or AXI transfer is
accepted. An APB access that starts before the release waits in its access
phase and completes normally after it.

A reset clears every register to its reset value, empties the descriptor
queues, the completion ring and the fault log, and abandons every job and
every outstanding AXI transaction. The AXI interconnect and memory must
therefore be reset together with the block, because a response to a
transaction issued before the reset would otherwise arrive at a block that
no longer expects it. The schedule image is lost and must be loaded again.

APB4 subordinate
----------------

Every APB transfer, read or write, takes one wait state and completes in
its second access cycle. The request is registered in the setup cycle, so
PADDR, PWRITE, PWDATA and PSTRB must be held from the setup cycle to the
end of the access. A write takes effect in its first access cycle. PREADY,
PRDATA and PSLVERR are driven from registers. PREADY is low in the first
access cycle and high in every other cycle out of reset, except in the
first cycle after the release. An access whose setup cycle fell before the
release is registered in the first cycle after the release and completes
two cycles later.

AXI4 manager
------------

Every transaction is an INCR burst of 16-byte beats (AxSIZE 4) of at most
16 beats that never crosses a 4 KB boundary. At most 8 reads and 4 writes
are outstanding. Reads use IDs 0 to 7, one per reassembly slot, and the
block accepts read data in any order across IDs and interleaved at beat
level. Only partial first or last beats of a write carry a partial WSTRB,
except that a beat whose buffered data has an uncorrectable error is sent
with WSTRB zero and its request faults.
AxLOCK, AxCACHE, AxPROT and AxQOS are driven to zero. An SLVERR response
is retried once, and a second SLVERR or any DECERR faults the job that
issued the transaction (see job control). The DMA chapter gives the
arbitration and the rates.

Descriptor
----------

A descriptor is ten 32-bit words, staged through the DESC_STAGE registers
and pushed into one of four queues. Reserved bits must be written as
zero.

==== ======= ============ ====================================================
word bits    field        meaning
==== ======= ============ ====================================================
0    0       op           0 decode, 1 encode (codec build only)
0    1       bg           0 base graph 1, 1 base graph 2
0    2       crc16        TB CRC of a one-block TB: 0 CRC24A, 1 CRC16
0    4:3     rv           redundancy version
0    8:5     qm           modulation order, 1, 2, 4, 6 or 8
0    14:9    max_iter     maximum iterations, 1 to 63
0    31:16   tag          software tag, returned in the record
1    8:0     zc           lifting size
1    22:9    kprime       ``K'``, bits per block including CRC, without fillers
1    23      harq_combine combine with the stored HARQ buffer
1    24      harq_store   store the combined buffer
1    25      fence        wait for every earlier write before reading
1    26      early_term   stop a block once it has converged
1    27      dual_allowed allow two blocks side by side when ``Zc <= ZMax/2``
2    13:0    filler       filler bits ``F`` per block
2    28:14   ncb          circular buffer length ``Ncb``
3    7:0     num_cb       blocks ``C``
3    15:8    e1_first     first block that uses ``E1``
4    23:0    e0           rate-matched length ``E`` of the first blocks
5    23:0    e1           rate-matched length ``E`` from block e1_first on
6    31:0    in_addr      LLR input address, bits 31:0 (any byte)
7    31:0    out_addr     output address, bits 31:0 (16-byte aligned)
8    31:0    harq_addr    HARQ buffer address, bits 31:0 (16-byte aligned)
9    7:0     in_addr      bits 39:32
9    15:8    out_addr     bits 39:32
9    23:16   harq_addr    bits 39:32
==== ======= ============ ====================================================

Encode jobs
-----------

In the codec build (``Cfg.HasEncoder`` set) a descriptor with OP 1 is an
encode job. It reads a transport block of ``A`` bits from IN_ADDR, attaches
the TB CRC, segments it into NUM_CB code blocks with a CRC24B each when
NUM_CB is above 1, inserts FILLER zero bits per block, encodes every block
and writes the rate-matched bits of all blocks to OUT_ADDR. The fields
BG, CRC16, RV, QM, TAG, ZC, KPRIME, FILLER, NCB, NUM_CB, E1_FIRST, E0, E1,
FENCE, IN_ADDR and OUT_ADDR are used as for a decode job. MAX_ITER,
EARLY_TERM, DUAL_ALLOWED and HARQ_ADDR are ignored, and HARQ_COMBINE and
HARQ_STORE must be zero.

With ``L_TB`` 16 when CRC16 is set and 24 otherwise, and ``L_CB`` 24 when
NUM_CB is above 1 and 0 otherwise, the transport block has
``A = NUM_CB (K' - L_CB) - L_TB`` bits. Its bit ``b`` is bit ``b mod 8`` of
byte ``b / 8`` from IN_ADDR, the bit order of the decoded output, and
exactly ``A / 8`` bytes are read. Block ``r`` takes bits
``r (K' - L_CB)`` to ``(r + 1)(K' - L_CB) - 1`` of the transport block
followed by its TB CRC, in the order and with the CRC polynomials of
TS 38.212 sections 5.1 and 5.2.2. The CRC24B of a block follows its
payload, and the ``F`` filler bits follow at positions ``K'`` to
``K - 1``.

Block ``r`` is encoded as in TS 38.212 section 5.3.2 and rate-matched to
``E_r`` bits (E0 below E1_FIRST, E1 from it on) from ``k0`` of RV with
bit interleaving for QM, as in section 5.4.2. The output is one bit
stream of ``E_0 + ... + E_(C-1)`` bits in block order. Stream bit ``b`` is
bit ``b mod 8`` of byte ``b / 8`` from OUT_ADDR. Exactly
``ceil((E_0 + ... + E_(C-1)) / 8)`` bytes are written, and the unused bits
of the last byte are zero.

Every codeword is checked against the loaded schedule (H·c = 0) before
any of its bits is written. A failed check encodes the block again from
the information bits that the encoder holds, under RETRY_LIMIT, and a
codeword that fails its check is never written. In the decode-only build an
encode descriptor completes as INVALID.

The record of an encode job has ``op`` 1. Its status is OK when every block
passed its check and every write had its response, and FAULT, INVALID,
ABORTED or DESC_LOST under the same rules as a decode job. FAIL is not
used. ``tb_crc_ok`` is 1 when the status is OK. ``corrected``,
``uncorrectable`` and ``retries`` count as for a decode job, and
``first_fail_cb`` is the block that ended the job with FAULT, or 255.
``max_iter_used``, ``total_iter``, ``cb_crc_fail`` and ``unconverged`` are
zero and ``harq_incomplete`` is 255.

Completion record
-----------------

A record is four 32-bit words, read from the completion ring.

==== ======= ================ ===============================================
word bits    field            meaning
==== ======= ================ ===============================================
0    15:0    tag              the descriptor's tag
0    23:16   seq              per-queue push sequence number, modulo 256
0    25:24   queue            queue the descriptor was pushed to
0    26      op               the descriptor's operation
0    27      tb_crc_ok        the transport block CRC passed
0    31:28   status           see the table below
1    7:0     max_iter_used    largest iteration count of any block
1    23:8    total_iter       sum of the iteration counts of all blocks
1    31:24   cb_crc_fail      blocks whose final check failed (for C = 1 the
                              TB check of the single block)
2    7:0     corrected        corrected memory errors during the job
2    15:8    uncorrectable    uncorrectable memory errors during the job
2    23:16   retries          retry events of the job; a decode again of a
                              dual slot counts one
2    31:24   harq_incomplete  first block whose HARQ region is incomplete,
                              255 when none
3    7:0     unconverged      blocks that ended without convergence
3    15:8    first_fail_cb    first block that failed, 255 when none
==== ======= ================ ===============================================

Counts saturate at their field's maximum.

====== =========== ==========================================================
status name        meaning
====== =========== ==========================================================
0      OK          every block converged and every CRC passed
1      FAIL        decoded, but a block did not converge or a CRC failed
2      INVALID     the descriptor broke a validation rule, no memory access
3      FAULT       a bus error, uncorrectable error or retry limit ended
                   the job
4      ABORTED     skipped after an earlier fault while the halt bit is set
5      DESC_LOST   the descriptor was read with an uncorrectable error
====== =========== ==========================================================

A job reports OK only when the final syndrome criterion of every block
held and every CRC passed.

Where requests meet
-------------------

====================================== =====================================================
case                                   outcome
====================================== =====================================================
push and dispatch on one queue in      both happen; the dispatched descriptor is the oldest,
one cycle                              and a push to a queue that is full at the start of the
                                       cycle is refused with PSLVERR
push of a higher-priority descriptor   the higher-priority descriptor is dispatched first when
while a lower-priority one waits       the first access cycle of its DESC_PUSH is at least
                                       one cycle before job control requests the next
                                       descriptor (see job control, dispatch)
ring read while a record is posted     the read returns the record at the address read;
                                       RING_HEAD moves after the posted record is complete
ring full                              posting stalls and no record is dropped; jobs finish
                                       their data but wait to post
two DMA read streams                   bursts are issued round-robin between streams with
                                       data waiting for slots; each stream is delivered in
                                       its own request order, and the order between streams
                                       is free
two DMA write streams                  round-robin per burst; the order between streams is
                                       free
read of a HARQ region against an       the read waits while the region overlaps the
earlier job's HARQ store               reserved, not yet acknowledged store range of the
                                       earlier job
job with fence                         waits until every write of every earlier job has its
                                       response
encode job and decode job in the two   both run; the decoder's schedule reads come first, so
job contexts                           its cycles per iteration do not change, and records are
                                       posted in dispatch order
register write while jobs run          the α table and thresholds are read while blocks
                                       decode, so a write takes effect at a layer boundary
                                       that is free; other fields are read per job at
                                       dispatch. Software changes them while no job runs
schedule load while a decode runs      the load waits until the decoder is idle
====================================== =====================================================

.. include:: registers.rst

.. include:: job_control.rst

.. include:: rate_recovery.rst

.. include:: decoder_arithmetic.rst
