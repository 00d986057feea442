Design review
=============

The architecture is reviewed by working concrete cases through it:
operations that meet on one state, full queues, errors and resets in
mid-operation, and the budgets. Cases R1 to R13 and S1 to S4 concern the
architecture and the plan, and A1 to A5 the decoder arithmetic with
fractional bits of the received values. The table gives each fault, its
severity, the fix, and the test or run that covers it. Where no test
exists, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix or reason for none
     - test or run
   * - R1
     - In the first iteration, layer 1 reads a column before layer 0's
       write to it lands, and gets the previous block's P (or X after
       reset).
     - high
     - A written bit per column and half, cleared at block start. Every
       read of an unwritten column takes the channel buffer (zero for
       columns 0 and 1) with offset 0.
     - ``first_block`` and ``first_block_random`` at the top, ``dec@2`` (decoder from a random start state), bit-exact against the model
   * - R2
     - Decoder, encoder and scrubber share one schedule read port, so an
       encode job either stalls the decoder (changing its timing) or
       starves, and the scrubber gets no slot.
     - high
     - Two edges a schedule word. The decoder reads through a prefetch
       FIFO with first priority and uses at most half of the slots. The
       scrubber is guaranteed a slot in every 64 cycles.
     - the schedule unit's assertion that the scrubber reads a word at least every 64 cycles, in every top-level test; ``sched@1`` and ``sched@2`` (the decoder stream keeps one edge a cycle while an encode pass reads beside it); ``codec_mixed`` runs encode jobs beside a decode job at the top level and compares the decoder's cycles per iteration with the same decode alone
   * - R3
     - A dual-block pair across the E0/E1 switch has one more active layer
       in the second block, which changes the first block's conflicts.
     - medium
     - The edge stream covers the union of both halves' active layers, and
       each half masks its writes and counts on its inactive layers.
     - ``dual`` and ``dual_random`` (a pair across the E0/E1 switch), and the dual pairs of ``dec@1``, bit-exact against the model
   * - R4
     - rv2 combining at Zc 384 fills all read slots with LLR bursts, so the
       HARQ burst is never issued and the job hangs. With repetition the
       saturated sum depends on arrival order.
     - high
     - The HARQ region is preloaded before the LLRs are read, and values
       are added in transmission order with saturation after every
       addition.
     - ``harq`` (combining with rv0, 2, 3 and 1 near saturation), ``repetition`` and the ratrec testbench (``ratrec@1`` to ``ratrec@3``); rv2 and rv3 combining at Zc 384 with Qm 8 under random latency is not covered yet
   * - R5
     - A block passes the syndrome check but fails its CRC after its slot
       was reloaded and its bits entered the TB CRC, so it cannot be
       decoded again.
     - high
     - The slot and the hard-decision buffer are held until the CRC
       verdict, the TB CRC and output take a block only after it, and the
       block is decoded again from its slot before later blocks unload.
     - ``upset_readout`` (a converged block whose hard decisions are corrupted before the check is decoded again, one retry in the record)
   * - R6
     - A job faults during HARQ write-back, and the next job combines onto
       the half-written region.
     - high
     - After a fault, later jobs with HARQ combine or fence complete as
       ABORTED until software clears the halt bit. The faulted record names
       the first incomplete HARQ region.
     - ``harq_fault`` (two SLVERRs in write-back, then a queued combine job completes ABORTED until HALT_CLEAR)
   * - R7
     - A Zc 384 descriptor on the ZMax 96 build, an encode descriptor on the
       decode-only build, and E = 0 or Ncb = 0 pass validation.
     - medium
     - Validation checks Zc <= ZMax, the operation against the build,
       E >= Qm and K - 2 Zc <= Ncb <= N, with Ncb above F.
     - ``invalid`` (one descriptor per validation rule, each INVALID with no AXI traffic), ``zmax96`` (the ZMax 96 build decodes Zc 96 and completes Zc 104 as INVALID) and ``invalid_zmax96``
   * - R8
     - An upset in a parity-protected codeword buffer leaves a valid
       codeword of wrong data that the H·c check passes.
     - high
     - SECDED on codeword and rate-matching buffers, and stream state
       checkpointed in TMR at each block start.
     - ``enc@retry_upset`` (upsets in both codeword buffers and in TMR copies, codewords against py3gpp) and ``ratmatch@slverr_upset`` (upsets in the rate-matching buffer, output against py3gpp); ``codec_cases`` (encode jobs with up to eight blocks against py3gpp) and ``codec_upset`` (single upsets in the encode buffers at the top level)
   * - R9
     - A double-bit error in the descriptor word that holds the tag makes
       the error record name another job.
     - medium
     - Every record carries the queue and a per-queue sequence number from
       TMR counters. A ring or log read with an uncorrectable error returns
       PSLVERR and sets record lost.
     - ``upset_queue`` and ``upset_ring`` (double-bit upsets in the queue and ring RAMs)
   * - R10
     - Every combining job waits for all earlier writes, which removes the
       overlap between jobs.
     - medium
     - A HARQ read waits only for an overlapping store range of an earlier
       job. The fence flag still waits for all.
     - ``harq_order`` (combine jobs on distinct buffers overlap, on one buffer they are ordered)
   * - R11
     - The residue write had no old message, because the check-node RAM is
       updated before the layer's writes.
     - medium
     - Each Q FIFO entry carries the old sign, and the old record of every
       layer in the write pipeline is held in registers.
     - ``dec@1`` (a directed schedule that forces forwarded, residue and stalled reads in full and dual mode, bit-exact against the model) and ``dec@paths``
   * - R12
     - Four outstanding writes carry about 0.55 beats a cycle at 100 cycles
       of latency, so HARQ store takes most of the block time.
     - medium
     - None at the interface, because four writes are required. The
       throughput figure without HARQ is the target, and the figure with
       HARQ store is reported beside it.
     - ``throughput`` and ``throughput_steady`` report the figure without HARQ, ``throughput_store`` the figure with HARQ store and ``throughput_combine`` the figure with HARQ combine
   * - R13
     - P (68 words) and the channel slots (66 words) do not fit 64-word
       macros.
     - low
     - The RAM wrapper puts the first 64 words in 64-deep macros and the
       rest in a flop bank.
     - ``make synth`` (macro count and area per RAM in the implementation chapter)
   * - S1
     - Jobs A and B use one HARQ region. B starts loading when A's last
       load ends, before A's write-back has issued anything, so B's preload
       reads the old contents and later overwrites A's result.
     - high
     - A job's whole HARQ store range is reserved at dispatch and each
       block's part is released after its last write response. Overlapping
       HARQ reads of later jobs wait on the reservation.
     - ``harq_order`` (A stores and B combines on one region with write responses 400 cycles late, B's region equals the model's sum)
   * - S2
     - A register that only moves data between protected buffers (TB word
       before CRC attach, interleaver, HARQ adder) takes an upset, which is
       then protected faithfully and delivered with a valid CRC.
     - high
     - Parity carried through moving registers, and duplicate-and-compare
       on transforming stages, with a retry before data is committed.
     - parity from the DMA read path through rate recovery to the channel buffer, on the write-back funnel and on the DMA output queues, a duplicated HARQ combining adder and rate-recovery split, duplicated stages of the rate matcher, a duplicated block CRC that also checks the TB CRC advance and an emit-pass parity check in the output stage, parity on the decoder read-out, a lane-sum check of the decoder's read shifter and two copies of its row parity and settled bits; ``upset_ratrec_data``, ``upset_ratrec_dup``, ``upset_rmw_word``, ``upset_wb_funnel``, ``upset_split``, ``upset_tb_crc``, ``upset_dma_deliver``, ``upset_dec_registers``, ``upset_dec_shifter``, ``codec_rm_refill`` and ``ratmatch@upset_state`` inject upsets there
   * - S3
     - The hard-decision buffer is released at the CRC verdict while its
       payload still waits for the write path, so a later block overwrites
       it.
     - high
     - The buffer is released only after the block's last bit has left it
       for the packer or the DMA.
     - ``upset_hold`` (A's output is exactly A's data while the write path is held); the held path stopped B after one block, so buffer reuse under the hold was not reached
   * - S4
     - A per-stream limit of half the read slots gives 0.55 beats a cycle
       at 100 cycles of latency, so a combining load takes about 5,740
       cycles.
     - high
     - No per-stream limit. A client must consume every stream it
       requested without waiting for another DMA stream, so every slot
       drains, and one stream may use all eight slots.
     - ``dma@1`` to ``dma@3`` (one read stream at 100 cycles of latency, whose rate in the DMA chapter a half-share limit would cap at 0.55 beats a cycle)
   * - A1
     - Two fractional bits with an offset of 5 gave BG2 0.3003 dB with an
       interval of 0.277 to 0.332 dB on test blocks, so one acceptance run
       would pass or fail by chance, and no α or threshold search had been
       run with fractional bits.
     - high
     - α by class and bin, the thresholds and the offset were searched
       with one and two fractional bits on training blocks first, and the
       RTL was changed only for an arithmetic whose training gap lay
       below 0.3 dB (one fractional bit and a tuned α table: 0.265 and
       0.251 dB). The acceptance run was written into the performance
       chapter before it ran, on seeds of no training run, and ran once.
     - ``make perf`` acceptance run (results table of the README)
   * - A2
     - The decoder alone already failed by -3.05 ns on a path the change
       does not touch, so a widened ``P`` write path could fail widely and
       still leave the worst slack unchanged.
     - high
     - The widened path groups are judged by their own slack against the
       decoder alone on commit 79c99a3, with the decoder's failing
       endpoints and total negative slack not risen.
     - ``make synth SYNTH_TOP=mnc_dec SYNTH_KEEP=`` on 79c99a3 and 89dac28,
       per path group in the implementation chapter. The failing endpoints
       and the total negative slack are lower, but the normalization into
       the ``P`` write and the Q FIFO into ``P`` are worse at their worst,
       listed in the known issues
   * - A3
     - The largest-message register has bits that the arithmetic makes
       constant. Synthesis removes them, the flop list keeps them, and a
       flip of one costs a needless retry.
     - low
     - The register keeps only the bits that some α code changes, found by
       a constant function over the 16 codes (5 of 6 bits per half with
       one fractional bit).
     - ``dec@limits`` sweeps every α code and fails on a stored bit that
       never changes; a directed run of 40 upsets in the register retried
       only on live bits
   * - A4
     - With the reset α code the largest residue stays below the width's
       limit, so a test with reset registers never reaches it.
     - low
     - A directed test with the largest α code and a saturated message
       whose sign changes at a residue read.
     - ``dec@limits`` (residue ±114 and write-by-residue sum ±426 reached
       in both signs, ``P`` held at ±255), ``fillers_limit`` (fillers at
       the largest channel value), bit-exact against the model
   * - A5
     - The study counted only ``P``, but four memories grow (``P``,
       record, Q FIFO and residue), with macros and area to match.
     - medium
     - The growth of all four memories is given in the implementation
       chapter, and the layout is budgeted from it.
     - ``make synth SYNTH_TOP=mnc_dec SYNTH_KEEP=``, macros and area in
       the implementation chapter
