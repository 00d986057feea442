Known issues
============

This list holds every failing test, missed target, feature not yet built
and known weakness of the decode-only build, a line and a reason each. No
test of ``dv/tests.list`` is known to fail.

Features not built
------------------

* The codec variant (TB CRC attach and segmentation, ``mnc_enc``,
  ``mnc_ratmatch``) is not built. Encode descriptors complete INVALID in
  this build.
* Forwarding and residue replay are not built. Every pipeline conflict
  stalls, which keeps results exactly those of layered decoding and still
  meets the per-iteration targets at Zc 384.
* A parity or one-hot check on the unit state machines and counters is not
  built (decoder scoreboard and record valid bits, schedule sequencer,
  rate-recovery stream engines). An upset there gives a wrong block that
  the syndrome check and the CRCs report as a failure, not a retry.
* Registers that only move or transform data between protected buffers
  (packers, the combining adder, the CRC path) carry no parity and no
  duplicate, so an upset there is not detected before the data is
  protected again.
* ``make pnr`` has not been run. The package has no ZMax 96 configuration
  yet, and the design does not meet timing in synthesis.
* The TMR survival proof (``make formal-tmr``) runs on a wrapper of one
  TMR register. On ``mnc_fault`` the proof puts everything into one
  partition and gives no result in the memory of this machine.
* No formal proof covers the DMA read reassembly, because its slot and
  burst sizes are package constants, so no small instance can be built.
  The descriptor data through the queues is checked to a depth of 8
  cycles only (``make formal``).
* The throughput with HARQ store is not measured.
* The equivalence proof of mutant row 29 (``make mutants-equiv``) did not
  finish on the whole rate-recovery unit, so that survivor rests on the
  reasoning in its note until the proof completes.

Missed targets
--------------

* Fixed-point loss at BLER 10^-2 against a floating-point layered
  sum-product decoder is 0.70 dB for BG1 Zc 384 at rate 1/3 and 0.82 dB
  for BG2 Zc 52 at rate 1/5, target 0.3 dB (``make perf``). Near the
  crossing many correct blocks end their 8 iterations without meeting the
  convergence rule, and α codes of 10 or 11 gain about 0.2 dB in the model.
* Timing at 64 MHz is not met in synthesis of the whole build at ZMax 384
  (``make synth``, before the decoder changes of this release). Worst
  setup slack per unit: ``mnc_fault`` -12.32 ns (APB inputs through the
  descriptor queue into dispatch and validation without a register),
  ``mnc_ratrec`` -12.18 ns (stream engine position to value select),
  ``mnc_dma`` -11.75 ns (combinational handshake from rate recovery),
  ``mnc_sched`` -4.75 ns (V mod Zc pipeline), ``mnc_regs`` -2.99 ns, the
  APB read path -2.88 ns. The decoder was -8.93 ns in that run and meets
  15.625 ns in a synthesis of the decoder alone after its changes.
* DMA read rate at 100 cycles of latency is 0.994 to 0.997 beats a cycle
  (target one beat a cycle, ``make test ONLY=dma``). A burst that returns
  early waits in its slot until the earlier bursts of its stream have been
  delivered.
* DMA write rate at 100 cycles of latency is 0.53 beats a cycle
  (``make test ONLY=dma``). Four outstanding bursts of 16 beats cannot
  cover the latency. The interface fixes four writes.
* Rate recovery misses 16 LLRs a cycle by 1 to 3 % in four of its cases
  at Zc of 16 and more, all at block start where the slot clear ends a few
  cycles after the stream starts (``make test ONLY=ratrec``). Below Zc 16
  the rate is about Zc LLRs a cycle.

Failing checks
--------------

* In the Verilator coverage build, every top-level test from a random
  start state stops at the first clock edge on the read-address assertion
  of the decoder's P RAM (``mnc_ram_1r1w``), although the same tests pass
  from a random start state in the team's simulator. The cause is not yet
  found, so ``make coverage`` leaves these tests out and says so.

Weaknesses
----------

* The upset campaign draws places with equal weight, so most RAM upsets
  land in words a job does not use. Its figure is not a per-bit failure
  rate. The injector reaches RAM models and TMR copies only.
* Yosys reports about 107 combinational loops in ``mnc_fault`` as its
  SystemVerilog reader elaborates it, although the synthesis read of
  ``make elab`` finds none.
* Schedule errors are counted against job 0, because the schedule command
  carries no job.
* When several memory-error events of one unit fall in one cycle, only one
  reaches job control's counters.
* The watchdog has one timer per stage, not one per block.
* After an abort, the record waits for every unit to report idle with no
  time limit. The fault is already in the fault log by then.
* One descriptor is presented to job control ahead of time, so it is
  dispatched before a higher-priority descriptor pushed after it.
* An uncorrectable error in a hard-decision buffer during the CRC check is
  fatal for the job, although the block could be decoded again from its
  held slot.
* After an uncorrectable read in write-back, the corrupted word is still
  written to the HARQ region. Only the status reports the fault.
* Jobs with HARQ store hold each slot until its write-back is done, which
  reduces the overlap between blocks.
* ``mnc_fault.sv`` and ``mnc_ratrec.sv`` hold about 710 and 770 lines,
  above the 600-line split guide.
