Known issues
============

This list holds every failing test, missed target, feature not yet built
and known weakness of the block, a line and a reason each. The tests of
``dv/tests.list`` marked ``known`` fail and are listed under failing tests.
They do not fail ``make test``.

Features not built
------------------

* The encode of a block does not overlap the rate matching of the previous
  block, because the rate matcher takes one block at a time and its
  command must precede the encoder's. No top-level encode throughput
  figure has been measured.
* An uncorrectable buffer word in the output stage's emit pass ends the
  job with FAULT instead of decoding the block again, because job control
  releases the block's slot at its commit. A decode again would need the
  slot held until the unload is done.
* ``make pnr`` does not prove the routed netlists equal to their RTL
  (``make equiv-routed`` does), and the gate-level test and the start from
  X are not part of it. It was not run as a whole. Every unit was laid out
  on its own with ``make pnr-unit PNR_UNIT=<unit> PNR_CORES=2``.
* Job control, the schedule unit and the DMA are laid out in the
  decode-only configuration only, without the encode parts of the codec
  build.
* The TMR survival proof (``make formal-tmr-kept`` and
  ``make formal-tmr-merged`` per unit, outside CI) passes on every
  job-control controller and on ``mnc_fault`` as a whole (implementation
  chapter), each check run on its own, and ``make formal-tmr`` has not been
  run as a whole. Its eqy setup amends next-state cut points, so a
  next-state partition takes the RTL definition of the others, and the
  tied next-state bits that it amends are found in the netlist only. The
  rule that names each next-state partition by bit 0 holds only while a
  register's next state stays in one partition. The merged check of
  ``mnc_fault`` proves the copies of ``u_log`` and fails on other copies.
  Job control in the codec configuration is proved only through
  ``mnc_fault_enc`` on its own, and the voted registers of the other units
  (CRC attach stage, rate matcher, DMA, register unit, decoder block state)
  are not in the proof. The CRC attach stage cannot be read by the proof
  flow, because of its beat buffer RAM.
* The DMA read delivery is proved to a bounded depth only, 13 cycles from
  reset in ``make formal`` and 14 in ``make formal-long``. The instance has
  two slots of four beats and order queues of four entries, a plain
  register stands in for each triplicated one, and the memory answers
  OKAY with no aborts and no upsets. Retries, parity rewinds, aborts and
  the wait for order queue space are not reached, and that every
  requested beat is delivered in the end is not proved (formal chapter).
* The descriptor data through the queues is checked to a depth of 7 cycles
  only in ``make formal``, and of 8 in ``make formal-long``, outside CI.

Missed targets
--------------

* Two decoder paths that the arithmetic with fractional bits widened fail
  in the decoder alone (``make synth SYNTH_TOP=mnc_dec SYNTH_KEEP=``, ideal
  clocks, before repair): the path from ``α`` and the check-node registers
  through the normalization and the new P value into the first write of a
  layer, and the path from the Q FIFO read into the P RAM's flop bank and
  the forward register's parity. The implementation chapter gives their
  slacks on 89dac28. The sums are written as prefix trees and the product
  as a carry-save sum, and ``|Q|`` is limited before the saturation, which
  brings the record path into the ``Q`` registers within the clock but not
  these two. Synthesis maps those adders to ripple adders wherever its own
  layout estimate meets the clock, so they do not shorten the paths with
  ideal clocks. A register on the two paths would move the first write of
  every layer one cycle later, which changes the landing cycles that the
  read classification uses.
* Timing at 64 MHz is not met in synthesis of the 384-lane build
  (``make synth``, results table, on 4afbf3a), with ideal clocks before
  repair. The decoder fails on 61 endpoints, from its block state into
  the P RAM's flop bank (-0.866 ns), and every other unit meets the
  clock. The decoder alone (``make synth SYNTH_TOP=mnc_dec SYNTH_KEEP=``)
  fails on its datapath, where the normalization into the first ``P``
  write of a layer and the sign flip of each half into the iteration
  state are the longest paths (see the entry on the widened paths).
* The codec build (``make synth-codec``) does not meet 64 MHz either. On
  commit 4afbf3a it gave -0.474 ns with 35 failing endpoints and a total
  negative slack of -7.7 ns, in job control (-0.474 ns, from its voted job
  state into the next state, 9 endpoints) and the decoder (-0.408 ns, its
  block state into the P RAM's flop bank). Job control's path has the same
  RTL in the 384-lane build, where it meets by 1.407 ns, and a run of the
  codec build on RTL that differed only in rate recovery and the register
  unit gave it +1.343 ns, so its margin is not its own.
* Some paths between registers meet the clock in ``make synth`` or
  ``make synth-codec`` on 4afbf3a with less than 0.5 ns to spare, so an
  unrelated change can make them fail: the read of the output stage's
  hard-decision buffer macro into its lane parity (+0.063 ns in the
  384-lane build), the output stage's block state into its stream state
  (+0.358 ns in the codec build) and job control's own state in the codec
  build (above). Their RTL was not changed.
* DMA read rate at 100 cycles of latency misses one beat a cycle, alone
  and together with writes (DMA chapter, seeds 1 to 10), and
  ``dma_rate@1`` fails on it. A burst that returns early waits in its slot
  until the earlier bursts of its stream have been delivered. Over seeds
  1 to 10 the mean read rate together with writes is 0.991, and a memory
  model that returns the oldest due burst first gives 1.000.
* DMA write rate at 100 cycles of latency is 0.53 beats a cycle
  (``make test ONLY=dma``, DMA chapter). Four outstanding bursts of 16 beats cannot
  cover the latency. The interface fixes four writes. No test of the list
  judges this figure against the target, and ``dma@1`` to ``dma@3`` fail
  only below 0.5 beats a cycle.
* Rate recovery misses 16 LLRs a cycle at Zc 36 and Qm 1 (results
  table, ``make test ONLY=ratrec_rate@1``, which fails on it). The other
  19 cases at Zc 16 and above take one beat a cycle. Below Zc 16 the rate
  is about Zc LLRs a cycle, which the specification allows.

Failing tests
-------------

* ``dma_rate@1`` fails on the DMA read rate (see Missed targets). It runs
  the DMA unit testbench of ``dma@1`` with ``+rate_target``.
* ``ratrec_rate@1`` fails on the rate recovery input rate (see Missed
  targets). It runs the rate recovery unit testbench of ``ratrec@1`` with
  ``+rate_target``.

Other checks not met
--------------------

* The abc pdr proof of the descriptor queue control without helper
  invariants runs outside CI (``make formal-long``), because beside the
  tests it runs past its limit of 600 s. CI proves the same properties by
  k-induction with the helper invariants (formal chapter).
* ``make coverage`` over the whole test list has not passed. Its one run,
  on earlier RTL, failed, and it has not been repeated on the present RTL
  (coverage chapter). The 96-lane and formal top-level testbenches were
  not run in it.
* In the CI coverage step every unit reaches 90 % of its own branches
  (results table). The branches that only a flop upset reaches, which the
  coverage build cannot inject, and the arms that look unreachable are
  listed in the coverage chapter.
* In the coverage build (Verilator) four upset tests that released a
  forced value one time unit after a rising edge (``#1``, the time of the
  falling edge) saw the testbench's APB host finish a transfer one cycle
  late, which the register unit's assertion ``a_first_in_access``
  stopped. The host samples PREADY through a clocking block. Those tests
  (``upset_rmw_word``, ``upset_sched_repair``, ``upset_wb_funnel``,
  ``upset_tb_crc``, and ``upset_split`` beside them) now release on the
  falling edge by event control, and pass in both simulators. The cause in
  the Verilator scheduler was not found. By a reading of the earlier
  register unit, whose assertions did not look at the transfer phase, it
  would have taken such a late transfer as a second one without a
  failure. That was not run.
* The decoder unit testbench builds its directed schedule with static
  methods of a class, because Verilator stopped ``dec@1`` and ``dec@2`` in
  the coverage build with a null pointer in ``add_layer`` when those
  functions were inlined into the test. The fault in the generated code
  itself was not found.
* The flop-upset tests, the ``upset_class_*`` runs, ``upset_cfg``,
  ``upset_desc_answer``, ``upset_regs_tmr``, ``upset_log_forward``,
  ``upset_output_retry``, the ``upset_wout_harq`` runs,
  ``upset_judge_retried``, ``codec_enc_retry``, ``codec_tbin_retry``,
  ``codec_upset_flops_encode``, ``upset_dec_shifter`` and
  ``codec_rm_refill`` do not run in the coverage build, because they need
  the flop table that the build leaves out.
* The cover point ``c_slot_write_held_preload`` of rate recovery (a
  preload's chunk write held by the slot clear) is reached in the CI
  coverage step only by ``harq_zc384_qm8`` (4 times on 4fbee9b), where
  the preload's first chunk write meets the slot clear by the timing of
  job control and the decoder. It was not reached on earlier RTL. No
  directed test for it has been written.
* ``make ci`` on two cores missed the 60 minutes that it is allowed in its
  last measurement. ``.ci/run`` ran on a fresh clone of commit 4685e2f
  with an empty HOME and a bare environment, held to two cores
  (``taskset -c 0,1``, so ``JOBS`` was 2) with the other six cores idle,
  and passed (308 passed, 0 failed) in 65 min 10 s. Its steps took
  3,663 s (the CI share of 267 tests, 5,142 CPU seconds), 2,124 s
  (coverage), 300 s (lint), 36 s (elab) and 264 s (formal), and the
  mutants 245 s. The same run on commit 4fbee9b took 62 min 22 s, and on
  commit 2da8fcf 83 min 42 s on a
  machine that ran about 2.9 times slower. Both are above the half hour
  that CI aims at. The coverage step and the tests share the two cores,
  and lint, elab and formal run beside them.
* ``upset_class_ratrec_slices`` at full size in ``make test`` drew 50 dead
  places for its live upsets on the merged flop list and hit the runner's
  limit of 1,200 s on a loaded machine (``make test JOBS=6`` at low
  priority).
* In CI the upset campaigns and class tests run fewer draws than in
  ``make test`` (``seu`` 20 of 100, ``codec_upset`` 8 of 40, the flop
  campaigns by unit and on named places 3 to 6, the class tests 4 of 8
  and the live classes 2 of 8), so there each 99 % rule and each class
  rule rests on those draws alone. ``make test`` and ``make campaigns`` run them at full
  size. Twenty-one upset tests run only outside CI, because a CI test
  draws from their class or runs their stimulus. That was decided from the
  file lists, the class table and the test descriptions, not from coverage
  data.

* The gate-level test runs two tests on the flat synthesized netlist of
  the 96-lane build (``make netlist-test`` and ``make netlist-reset-x``),
  one seed each, without delays. The tests of the RTL testbench do not run
  on it, because they force and read internal signals by name. No netlist
  of the whole build has been laid out, so no routed netlist was
  simulated.
* Eight of the ten routed netlists are proved equal to their RTL
  (``make equiv-routed``). The equivalence checker gave no answer (exit 2)
  for the DMA (156 s on 4afbf3a) and the decoder (899 s on 7d9799d), where
  it found no relation between the registers of the RTL and of the routed
  netlist. The synthesized netlists of both units are proved equal
  (``make equiv-units``), so these routed checks are undecided, not
  failed. The decoder's layout of 7d9799d was not repeated after the RAM
  wrapper's flop-bank read enable was rewritten, and its routed netlist
  was not checked against the present RTL.

Weaknesses
----------

* Three tests run the builds with the RAM wrappers on the kit's SRAM
  models (``macros_smoke_zmax96``, ``macros_smoke`` and ``macros_dual``).
  Every other RTL test runs the wrappers' own flop models, and no upset
  test can run with the macros, because the injector flips bits of those
  models. ``make lint`` elaborates the three builds with the macros, so
  the wrapper's elaboration checks run in CI.
* The chunk key of a rate-recovery stream (``m_plus`` in
  ``mnc_ratrec_stream.sv``) wraps at 2^24 when ``E / Qm`` comes close to
  2^24, which needs ``Qm`` = 1. Only one stream runs at ``Qm`` = 1 and the
  keys only order streams, so the wrap changes no value. It was found by
  reading the RTL and has not been run. The sum is not widened, because a
  wider sum on the arbiter's key path misses the clock in synthesis.
* The unit equivalence proofs leave out the top of the build (the reset
  synchronizer and the wiring between the units). Nine of the ten units are
  proved with the unknown values of their RTL free to take any value,
  because their references read past the end of an array or a constant
  table.

* The layout's port budget is uniform but for two interfaces, the DMA's
  read data and the register unit's descriptor, which give the sending
  unit 45 % of the period and the receiving units 35 %. The shares were
  taken from the routed units, not from paths of a laid-out top, and the
  feedthrough budget is 10 % of the period.
* The port clock's latency is the insertion delay at the register clock
  pin nearest the mean of the unit's own registers, taken as that of the
  neighbouring units. The top's clock tree is not built, so the real skew
  between units is unknown. Hold slack at the fast corner ended below the
  0.2 ns repair margin in every unit (0.093 ns to 0.184 ns), because
  detailed routing has no repair of its own.
* Each unit is synthesized alone against ``syn/pnr/unit.sdc`` for its
  layout, not taken from the synthesis of the whole build.
* The configuration registers are voted, so the register unit drives
  ``cfg_ok`` of ``mnc_ctrl_t`` constant high. The hold state of dispatch
  and its second sample of the settings in job control cannot be reached
  in this block. They are kept in job control, whose TMR survival proofs
  cover it as it is, and the fault kind CFG_PARITY is defined but never
  written.
* The queue answer register keeps one parity bit per 32-bit word, so an
  even number of wrong bits in one word is not seen and the entry is
  dispatched with them. The second read of the queue RAM costs one more
  RAM read per dispatched entry, and it is used without SECDED correction.
  An entry whose RAM word holds a corrected single-bit error and whose
  answer register is then upset (two upsets) completes as DESC_LOST.
* ``queue_full_dispatch`` pushes into a full queue at every offset from two
  cycles before to three cycles after a dispatch read, and the push in the
  cycle after the read is refused, as the register chapter gives for the
  slot held for the second read. An APB transfer takes three cycles, so no
  test pushes in two successive cycles, for example once in the cycle of
  the read and again in the next. No test upsets the answer register while
  a push meets the held slot, so the second read has not been used in that
  cycle. The simulation assertions against a push and a read of the same
  queue RAM address (``a_push_read_apart``, ``a_no_collision``) are not part
  of the queue proof (``make formal``, ``regs_queue`` at a queue depth of 2).

* The bound on the wait for idle after an abort is tested at the top level
  with the idle report of the output stage (``abort_idle``,
  ``abort_idle_bound``), the DMA (``abort_idle_dma``), rate recovery
  (``abort_idle_ratrec``) and the decoder (``abort_idle_dec``) held low,
  one unit at a time. The report is forced on its net into job control.
  In the third round of the last three the held unit has work of the job at
  the abort, but its own report rises within 300 cycles, so no test meets
  the bound with a unit that is still busy when the record is posted. The
  idle reports of the encode units of the codec build are not held in any
  test.
* The register unit forwards a record to a ring read whose setup cycle is
  the record's post cycle (``u_ring.forward_word_q``, SECDED, with a
  triplicated select). No test upsets that register, and the random
  campaigns never drew it while it was loaded. ``ring_read_post`` runs
  the forward without upsets.
* The channel RAMs of rate recovery read their macros on every read, also
  for the two words held in flops, and a chunk write then waits one cycle
  where its read would meet a write of the same macro word
  (``g_wraps_write``). Only the 96-lane dual-block tests
  (``zmax96_dual_pairing``, ``zmax96_dual_harq``,
  ``zmax96_dual_overlap``) were seen to reach that wait, on the flop
  models, and the assertion against a macro read and write of one address
  in a cycle (``a_macro_no_collision``) runs only in the three tests on the
  kit's SRAM models.
* The rate recovery split picks each lane by one of seven decoded
  combinations of ``Qm`` and phase, so a ``Qm`` outside the legal set gives
  no values. Both copies of the split do the same, so the comparison of
  the two does not flag it, and only the assertion on a legal ``Qm`` does.
* The per-bank error flags of a rate recovery decoder read
  (``out_corrected_q``, ``out_uncorrectable_q``) are single flops, so an
  upset in one of them adds or drops one count without a trace. The owed
  error counts of rate recovery saturate at 31 per job and kind, and a
  count still owed when job control stops counting for the job is lost.
  They drain by at least four a cycle whenever no other event of the unit
  goes out. The unit testbench carries two counts into a later event, and
  no test fills the owed counts further.

* Residue reads make decoded values differ from strictly sequential layered
  decoding, and in dual-block mode a half's values depend on the pair's
  stream. The read classes assume an edge at the head of the decoder's
  stream in every cycle after the first. A late edge from the schedule unit
  would make the hardware differ from the model. ``dec_paths`` saw no late
  edge in four jobs, but this was not checked during schedule RAM repair or
  scrubbing.
* The loss study's table of loss sources and its convergence probes were
  run with its sequential decoder, which takes no residue read, on an
  earlier revision and other blocks, and the table of loss sources on BG2
  only.
* At the BG1 crossing the fixed-point decoder runs to 8 iterations in
  nearly every block, and between a third and a half of its correct blocks
  end without converging. On 300 blocks at -0.55 dB its arithmetic first
  reaches a codeword in iteration 7 or 8, about one iteration after
  sum-product, and the stop rule cannot accept a codeword that appears in
  the last iteration. With 10 iterations all 300 blocks converged. α code
  15 converged 1842 of 3000 blocks against 1686 with code 14, with 34
  block errors against 42, a difference within the spread of the run.
  These figures are of the arithmetic before the fractional bit. With the
  fractional bit and the tuned α table the decoder still runs 7.99
  iterations on average at its lower bracketing point, where 3,510 of
  8,000 blocks end correct without converging (``make perf`` acceptance
  run).
* In an extension layer, a lane whose extension column receives the
  layer's largest message is taken as satisfied, because a degree-1
  extension bit with a strong wrong channel value could otherwise never
  settle. The hard-decision syndrome of such a lane can be nonzero in a
  converged block. Its extension bit is not delivered. With the α code 0
  every lane is settled.
* Early-terminated blocks always run the extension layers of iteration 1
  before they can stop. In the BG2 probe of the loss study the iterations
  processed rose by about 0.25.
* A residue read can leave a block reported converged whose CRC fails. Job
  control then decodes it again, which costs a retry (seen in
  ``lift_sizes``).
* The decoder's Python reference (``gen_dec_ref.py``) models blocks decoded
  alone, also when it decodes a batch of them side by side. Dual pairs are
  modelled by the SystemVerilog model only.
* The output stage's emit-pass parity catches an odd number of wrong bits
  only. An upset of a hard-decision input parity flop, or of the checking
  copy of the TB CRC in ``u_check_shadow`` during an emit pass, costs one
  retry that was not needed.
* An upset in the head of the DMA's W output queue while its beat waits for
  WREADY changes WDATA or WSTRB during the handshake. The beat is still
  caught and its burst sent again. A second upset on the same write burst,
  or one after a first SLVERR of it, ends the request with an error. Two
  wrong bits in one word of the read realign residue are not seen.
* ``upset_class_dma_deliver`` finds live state only where the reads of its
  plain job meet it. In its runs with seeds 1 to 3 every live upset lay in
  client 0's output queue. The realign residue, the queues of the other
  clients and the unchecked arbiter pointer and pending-count flops of the
  class never held live state at a drawn cycle, so the class shows nothing
  about them. A voted copy is taken as dead once it reads known at three
  checks 8 cycles apart with no X at the DMA's outputs, so an X that left
  the copy for other state and showed later would be missed. At full size
  one run took 846 s on a loaded machine, near the runner's limit of
  1,200 s.
* On RTL whose W output queue had no check, a flip of
  ``u_dma.u_wr.u_wout.g_plain_data.storage_q`` bit 92 in ``make
  seu-codec-flops`` (run 2, upset 115) ended a HARQ combine job with
  FAULT, and the next job of the same kind without an upset was also
  wrong until the block was reset. The cause of the wrong second job was
  not found. The queue's parity catches that flip, and the burst is
  sent again, but that draw (its cycle, job and memory state) has not been
  repeated. ``upset_wout_harq`` and ``codec_upset_wout_harq`` flip the
  same bit in four runs of a HARQ combine job during its write-back and
  20 more bits of the queue in further runs, and
  ``upset_wout_harq_slverr`` and ``codec_upset_wout_harq_slverr`` end such
  a job with FAULT through a flip in a burst sent again after a SLVERR.
  Every clean combine job after those runs equalled the model (see the
  test plan). They cover one job shape (BG2 Zc 20, C = 2), one seed and
  only cycles in which the presented W beat was not held at the last edge.
* The upset judge runs a clean follow-up job only after a job that did not
  end correct, so a lasting fault left by a job that ended correct is
  charged to the next upset, whose miss line names the previous upset.
  ``codec_upset`` keeps its own rule and still passes a job that ends
  FAULT without a retry. Under the default RETRY_LIMIT of 2 no single
  upset of the campaigns on b92e41d, nor of ``upset_wout_harq``, ended
  flagged and retried. That end and the follow-up jobs of the class tests
  (``rerun_job``) and of the campaign (``probe_job``) have been run only
  under RETRY_LIMIT 0 (``upset_judge_retried``,
  ``upset_class_crc_input_limit0``). The lasting-fault end has been seen
  only with a follow-up job that the memory model makes fail with a write
  DECERR, not with damage left in the block.
* The shared FIFO (``mnc_fifo``) checks its count against the distance of
  its pointers and empties itself on a mismatch, and every user takes its
  ``error_o`` as the loss of its entries (fault tolerance chapter). In the
  encoder's output FIFO the reaction withdraws ``cw_valid_o`` without a
  handshake, which the column stream otherwise never does. In the CRC
  output stage the beat taken in the cycle of the error carries the stale
  word at the read pointer, and the repeated emit pass overwrites it. The
  encoder's output FIFO carries a parity per 128-bit segment and over the
  header of each beat. The segment parity is derived from the buffer
  word's check bits and syndrome, not from the corrected bits, and only a
  simulation assertion (``a_read_parity``) compares the two. The tests
  that flip FIFO entries switch off the FIFO's ``a_out_stable`` assertion,
  because a flipped entry at the head breaks it.
* The four draws that missed in the campaigns on c9dd64e have not been
  repeated: flips of the checking copy of the rate matcher's fill that
  ended encode jobs with FAULT and no retry (two in ``make seu-codec``, one
  in ``make seu-codec-flops``) and a flip of ``u_dec.u_shift.in_range_q``
  bit 23 in ``make seu-flops``. Both places are checked in the present RTL
  (``codec_rm_refill``, ``upset_dec_shifter``), and the campaigns on
  b92e41d drew no miss there.
* An upset in a registered error event is flagged as one uncorrectable
  parity event, so the job's uncorrectable count is one above the memory
  errors seen.
* An upset in the checking copy of a duplicated stage of the rate matcher
  flags a block whose data were right and costs a retry (for the fill, a
  second delivery from the encoder), and a pair disagreement seen
  between blocks is charged to the last block's job. The duplication
  doubles the rate matcher's flops and cells (encoder chapter, Synthesis).
  ``ratmatch@upset_state``
  requires each class to be flagged at least once, not every injection,
  and most classes are injected once a run. In one run a flip of the
  stream share was injected twice and flagged once. Its voted class flips
  one copy of every voted register once, during a write, and checks that
  none is flagged. ``ratmatch@abort`` aborts one block in its fill and one
  in its write, not in the divisions or in the held state.
* In the CRC attach stage an even number of wrong bits in the word
  register, accumulator or column register within one block is not found
  by the block parity. ``crcattach@upset`` turns off the assertions
  ``a_info_stable`` and ``a_column_lanes``, because a planted flip breaks
  them on purpose. The stage takes one block at a time, so the memory
  latency adds to every block (``make test ONLY=crcattach@latency``,
  output stage chapter, Performance). The stage holds its low beat
  as read, so a beat that had a corrected buffer error and then takes an
  upset while held becomes uncorrectable and costs a retry.
* A flop check that fails while the decoder's done record is presented changes
  the record to a retry, which breaks the done stability rule under an
  upset. An upset in the second copy of a lockstep controller, of the row
  parity or of the settled bits, or in a check flop, costs a retry that
  was not needed. The same holds for an upset of the forward register in
  the cycle in which the read shifter's check takes the forwarded word from
  it, of the read shifter's valid while it holds a word, of a settled bit
  that a later write of the layer would have set anyway, and of the row
  parity or settled bits of a half that is not running.
* ALPHA0, ALPHA1 and THRESH are read by the decoder while it runs. After
  an upset the register is flagged and dispatch is held, but the job in
  flight decodes with the upset value until software rewrites it. Its
  blocks are still checked by CRC.
* Masked upsets of the DMA's triplicated control state leave no count in
  any record or register, because the DMA has no port for the count. The
  DMA state-upset tests were run against copies without the vote only for
  the pending event counts and the first-cycle ready (both failed
  ``dma@1``), not for the other registers.
* The two copies of the rate-recovery split share their voted control
  inputs (the source mode, ``Qm``, the phase, the byte counts and the
  filler cuts), so a transient in one of those voters reaches both copies
  alike and is not caught. An upset of the split's checking copy
  (``split_copy_q``) or of its registered mismatch costs a load retry that
  was not needed. A combining load waits one DMA latency between its HARQ
  preload and its LLR stream, because LLR bursts that nobody reads could
  otherwise take every reassembly slot. An upset of a staged word of the schedule loader costs
  a second full image read.
* While encode jobs run, the schedule unit serves its scrubber ahead of
  the encoder, which slows a BG2 encode pass beside a decode from 288 to
  316 cycles.
* After the abort bound expires, a unit that is still busy may hold work or
  accesses of the job when its job number is used again. This is logged as
  a watchdog fault only. The abort time-out log entry shares the job-event
  log slot, so it is dropped while a retry-limit entry waits in that slot.
* Yosys's reading of an indexed write into a packed struct array was not
  proved equal to its own synthesized netlist in an earlier
  ``mnc_fault_log``, which no longer has such writes. ``mnc_fault``,
  ``mnc_fault_events`` and ``mnc_fault_issue`` use them.
* Masked upsets in the TMR registers of the output stage leave no count in
  any record or register.
* The upset campaign draws places by bit count, so only about 10 % of its
  upsets land in flops (177 of 2,000 in ``make seu SEU_RUNS=4`` on
  b92e41d). The flop-only run of 2,000 draws is not a make target of its
  own. Small places are seldom drawn at all, and that run drew four upsets
  in the ring RAM and none in the log RAM or the reset synchronizer. The
  cycle is drawn without regard to whether the hit word or flop holds work
  of the job, and 1,615 of the 2,000 upsets ended correct with nothing
  counted. Its figure says little about upsets in live state, which the
  class runs test. An upset that hits a flop bit still unknown in the
  simulator is drawn again, so bits that stay unknown through a job are
  sampled only by directed runs. In ``make seu`` and ``make seu-flops`` on
  b92e41d these were 37 draws: 35 in the rate-recovery stream engines
  (``pend_q``, the shadow copies ``u_shadow.value_q`` and
  ``u_run.u_pos_shadow.value_q``, ``acc_data_q``, ``vals_q``,
  ``u_run.queue_q``, ``u_run.pos_q`` and ``u_beats.storage_q``), one in a
  DMA read output queue and one in the schedule unit's
  ``repair_data_q``, which no directed run names. ``upset_xbits_ratrec``
  and ``upset_xbits_dma`` draw from these
  variables alone, from a random start state, where no bit is unknown. Both
  pass with 20 of 20 correct, but only one of the 40 upsets left a count, so
  they show little about these bits while they hold work. Except the
  two rate-recovery classes under the live rule, the class runs call a class
  detected when at least one of its eight upsets is flagged. The live rule
  decides liveness by the spread of an unknown value in the simulator, so a
  bit whose unknown value a condition drops (an if on an unknown value takes
  its else branch) looks dead and is drawn again, not tested. The live class
  runs take about 7.5 minutes each, two runs from reset for every upset that
  lands. The injector works on one generated flop list per build, and a list
  that is stale after an RTL change breaks the testbench build until
  ``make upset-places`` is run.
* A start position outside the circular buffer, from a ``k0`` among
  fillers that reach ``Ncb``, left the records and the stored HARQ regions
  equal to the model's in 120 random decode jobs of that shape, and the
  rate matcher's stopped at an assertion before any output was compared.
  ``ncb_fillers_wrap``, its two copies and ``codec_ncb_fillers_wrap`` find
  such a fault by the assertions of the two units, so a run without
  assertions, such as the gate-level test, would not. The random cases
  seldom give fillers that reach ``Ncb`` or ``K' = 2 Zc``, so these shapes
  are run by directed cases only (those tests, ``kprime_2zc``, and the
  unit cases of rate recovery and of the rate matcher). ``invalid`` and
  ``codec_invalid`` refuse an ``Ncb`` of F, but no test runs a job at the
  bound, an ``Ncb`` of F + 1 with one selectable position.
* The coverage exclusion of the padding branch of ``mnc_ratrec_buf``
  assumes 384 lanes.
* The lockstep schedule streams nearly double the schedule unit (33,992
  cells, ``make synth SYNTH_TOP=mnc_sched SYNTH_KEEP=``).
* Jobs with HARQ store hold each slot until its write-back is done, which
  reduces the overlap between blocks.
* ``mnc_dec_dp.sv`` (896 lines), ``mnc_crc.sv`` (840), ``mnc_ratmatch.sv``
  (836), ``mnc_fault.sv`` (817), ``mnc_dma_wr.sv`` (796),
  ``mnc_ratrec_buf.sv`` (759), ``mnc_dma_rd_deliver.sv`` (712) and nine
  more files of 600 to 700 lines are above the 600-line split guide. The RTL of both builds holds 25,720
  lines, 22,332 without blank and comment lines, above the expected 15,000
  to 20,000. Part of it repeats itself, for example between the output
  stage and the CRC attach stage. Between the DMA read and write engines
  the repeats are the triplicated registers with their field aliases and
  the port lists of their queues, and the slot tables, splitters and
  address stages of the two engines differ in their fields and rules, so
  they have not been merged.
* The record of an encode job with a single SLVERR on a burst counts
  nothing, because the DMA sends the burst again on its own.
* Two encode-path cases end the job with FAULT. An uncorrectable
  read of an information column in the encoder needs two upsets in one
  codeword buffer word, and the block is not read again from the transport
  block. A ``tbin_done`` with ``StageFatal`` follows a read error response,
  not an upset.
* The encoder keeps the last delivered codeword until its next command, so
  a CRC stage delivery of the block after next waits for that command.
  ``enc_chain@perf`` gives the same figure with the kept buffer as without
  it, but no top-level encode throughput has been measured. A kept codeword of a
  finished job stays in its buffer, left out of ``idle_job_o``, until any
  command of a later job frees it.
* Mutant rows 16 and 29 are proved equivalent with Yosys's equivalence
  passes (``make mutants-equiv-16``, ``make mutants-equiv-29``), not with
  the team's equivalence checker, which gave no answer on row 16 after 17.9
  minutes. The proofs cut the RAM wrappers out, so a mutant inside a
  wrapper cannot be proved this way, and row 29 is proved in the 384-lane
  configuration only. Row 29's text occurs twice in ``mnc_ratrec_buf.sv``,
  and rows whose text is not unique in their file are found by line number.
* Unit slacks in the whole-build synthesis move by more than a nanosecond
  between runs whose RTL differs only in other units. The register unit,
  whose RTL differs between the two builds only in a constant bit of a
  read value, gave -1.02 ns in the decode-only build and +0.36 ns in the
  codec build of the same release. The rate recovery, whose RTL is the
  same in both, gave -2.67 ns and -3.75 ns. In earlier runs the schedule
  unit gave +0.32 ns in one run and -0.88 ns in the next.
* Synthesis of the 384-lane and codec builds turns 864 register bits into
  constants (for example ``g_edge[0].u_mod.mult_q[47]`` of the schedule
  unit) and takes those that no reset sets to power up at that value.
  These bits have not been checked against the RTL. The check of its own
  steps that synthesis runs is partly simulation and not a proof, and
  ``make synth`` and ``make synth-codec`` run no equivalence check of the
  whole netlist.
* The codec upset campaign runs one job at a time, so no upset meets an
  encode job and a decode job side by side. Its four encode cases are small
  (Zc 44 to 104, at most three blocks).
* ``codec_tbin_retry`` and ``codec_enc_retry`` time their flips by watching
  the design (a beat-buffer word being written, the encoder's core row sums
  changing). If the encode path's timing changes, a flip can land where it
  has no effect, and the test then fails on its retry count.
* Every upset campaign first measures the five job kinds without an upset,
  the same figures each time, which costs about 25 CPU seconds a campaign.
  Parallel simulator runs share one compile cache, so the run that ends
  last replaces what the others added.
* The boundary registers of job control let each stage take at most one
  command every two cycles and the verdict port one verdict every two
  cycles, and every stage report is seen a cycle later: a later job's
  load sees the earlier job's held part move one cycle later, a new
  block's load command comes two cycles later, and a job finishes one
  cycle later. The throughput figures of the results table include these
  cycles, and their share in the figures was not measured.
* The watchdog bound ``T`` and the abort bound of the job control chapter
  do not count the cycle that the boundary registers and the delayed fault
  add, nor the cycles of the registered retry-limit check, the registered
  HARQ ordering holds (a new block's load command comes two cycles later)
  and the finish from the voted state. ``watchdog``, ``codec_watchdog`` and ``abort_idle``
  pass with them.
* The TB input of an encode job waits while a decode block loads, so an
  encode job beside a stream of decode jobs runs slower. Its throughput in
  that case has not been measured. A TB input already under way when the
  decode's load begins still shares the DMA with it.
* The ``codec_mixed`` figures come from whole job spans, so they include
  the decode job's load and unload, whose length depends on the DMA's
  traffic and the memory's return order, and not the decode stage alone.
* Arms that no input seems to reach were found by reading the RTL during
  coverage closure and have not been confirmed by a proof: the FATAL
  status of the decoder's done record and of the CRC unit's verdict in
  ``mnc_fault_events``, its defensive checks at lines 394 and 397, the
  iteration total above 16,002 in ``mnc_fault_stats``, the bus error
  reported as a retry by the CRC attach stage in ``mnc_fault_enc``, and
  arms of ``mnc_sched_load`` and ``mnc_sched_stream`` (coverage chapter).
  The lines of ``trip_waiting`` and ``trip_log`` in ``mnc_fault`` show no
  hits in the coverage build although ``cover_load_trip`` runs their
  callers. The cause was not found.
* The user cover points of the RTL that CI does not reach are waived in
  ``dv/coverage_waivers.txt``, each with its reason (results table). ``c_stall_bg1`` and
  ``c_enc_edge_held_err`` were reached by no test at all, so whether a
  single-block BG1 read can stall, and whether an encoder pass can fail
  while its edges are held off, is not shown. The reasons of the
  handshake waivers (four coincidences of a request and an answer in one
  cycle, two load conditions and the three commands held behind an aborted
  encode job) come from reading the RTL, and those points may be
  unreachable. Verilator merges the cover points of the copies of a
  generate loop and of the instances of a module into one, so the decoder's
  read classes are written out one by one, and a point cannot tell the
  copies apart.
* The functional covergroups are sampled from the APB port. Coalescing by
  count or by time is inferred from RING_HEAD reads around each interrupt,
  and an interrupt that those reads cannot place is not sampled. Dual mode
  is taken from CTRL.DUAL_EN as written before the push, and every refused
  push counts as a full queue. Several bins rest on one CI test (DESC_LOST
  on ``upset_queue_random``, both coalescing bins on ``irq_coalesce``, the
  full ring on ``cover_bins_encode_ring``). The encode jobs of
  ``cover_bins_encode`` are checked by decoding the encoder's output with
  the reference model, not against an independent encoder, because the
  py3gpp cases hold no expected stream for those shapes. Verilator stops
  with an internal error when the covergroups are included before the test
  tasks of the testbench, so they are included last.
* Some testbench waits compare a unit's state with the numeric code of an
  enum item (``StEmit`` of the CRC unit, ``StHeadData`` and ``StBody`` of
  the schedule loader), because Verilator cannot reach an enum item by a
  hierarchical name. If the RTL reorders those enums, the waits run into
  the testbench's cycle watchdog.
