Formal proofs
=============

The proofs cover the blocks whose faults simulation finds least easily:
the common FIFO, the triplicated register, the descriptor queues, the
push path of the register file and the delivery of the DMA read engine.
Each proof runs with SymbiYosys on a small instance of the unit. The
properties of the first four are also checked as concurrent SVA in the
simulator on an existing testbench.

Structure
---------

Every unit has a checker module under ``formal/``. The checker takes the
unit's ports as inputs, keeps the reference state (fill levels, counts,
a tracked entry) and states each property twice. With ``FORMAL`` defined it
uses a clocked ``assert property`` of one expression, which is the form the
proof flow reads. Otherwise it uses concurrent SVA with implications, for
simulation. Both forms share the same reference logic, so they state the
same property. The checker of the DMA read delivery has the proof form
only.

A proof top (``*_prove.sv``) instantiates the unit and its checker, starts
in reset and leaves every other input free. Reset can be asserted again at
any cycle. For simulation, ``formal/sim/`` binds the checkers into every
instance of the unit in an existing testbench.

The tracked entry is an arbitrary push. In a proof the choice is a free
input, so the result holds for every push. In simulation it is drawn at
random, one push in four, and a new entry is tracked once the last one
has left.

Upsets of the triplicated register are modelled by a stand-in for
``mnc_tmr_copy`` (``formal/common/mnc_tmr_copy_upset.sv``) that is only read
by the proof. It stores ``d_i ^ upset``, with ``upset`` left undriven. The
proof script flattens the design and ties each copy's upset mask and stored
value to inputs of the proof top, because the proof flow does not resolve
hierarchical references. The same script step ties the push strobe and full
flags of the register file to its proof top.

Running
-------

``make formal`` runs the proofs in ``formal/proofs.list`` one after another,
each with the time limit given there, and prints one line per proof and a
final tally (``N passed, M failed``). CI runs this list. ``make
formal-long`` runs ``formal/proofs_long.list`` in the same way, outside CI.
It holds the second proof of the descriptor queue control, by abc pdr
without helper invariants, which repeats the properties of the k-induction
proof. It is kept out of CI, because beside the tests it ran past a limit
of 600 s. It also holds the DMA read delivery to a
depth of 14 cycles, whose last step alone took about 200 s, and the
descriptor data of the queues to a depth of 8. ``ONLY=regex``
selects proofs by name. Results and logs are written to
``build/formal/proofs/``. A proof counts as
passed only when the run ends with status PASS. A failure, an unknown
result, an engine error or a time-out counts as failed.

The simulation runs use the test list lines below. The name before ``@``
is the test that the testbench prints on success.

::

   common_blocks@sva      formal/sim/common.f   tb   1
   common_blocks@sva2     formal/sim/common.f   tb   2
   priority@sva           formal/sim/top.f      tb   1     +test=priority
   queue_full@sva         formal/sim/top.f      tb   1     +test=queue_full
   smoke@sva              formal/sim/top.f      tb   1     +test=smoke
   back_to_back@sva       formal/sim/top.f      tb   1     +test=back_to_back
   reset_traffic@sva      formal/sim/top.f      tb   1     +test=reset_traffic
   irq_jobs@sva           formal/sim/top.f      tb   1     +test=irq_jobs
   dual@sva               formal/sim/top.f      tb   1     +test=dual
   queue_full_dispatch@sva formal/sim/top.f     tb   1     +test=queue_full_dispatch

``formal/sim/common.f`` adds the FIFO and register checkers to the common
block testbench (``dv/unit/common``). ``formal/sim/top.f`` adds the FIFO,
queue and push checkers to the top-level testbench (``dv/tb``), where the
queue has its full depth of 16 and every FIFO instance of the design is
checked.

FIFO
----

The proof top instantiates ``mnc_fifo`` with 4-bit words at depths 2 and 3.
Flush and reset are free inputs.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
     - Simulation counterpart
   * - a_count_matches
     - ``count_o`` equals pushes minus pops since reset or flush
     - same name, ``disable iff`` reset
   * - a_count_range
     - ``count_o`` never exceeds the depth
     - same name
   * - a_ready_level, a_valid_level
     - ready is low exactly when full, valid is high exactly when not empty
     - same names
   * - a_tracked_inside
     - while tracked, the number of words ahead of the tracked word is below
       the fill level
     - same name, ``tracking_q |-> ...``
   * - a_tracked_order
     - the tracked word leaves when exactly the words pushed before it have
       left, and with the data it was pushed with
     - same name, ``track_out |-> ...``
   * - a_tracked_once
     - the tracked word leaves once
     - same name, ``track_out |=> !tracking_q``

Together these state that order is kept and that no word is lost or
duplicated. The covers reach a tracked word leaving a full FIFO.

Triplicated register
--------------------

The proof top instantiates ``mnc_tmr_reg`` with a 4-bit word and reset
value 4'h5. At each clock edge at most one copy may be upset, in any of
its bits, and upsets may come at every edge. The reference is a plain
register with the same enable and reset.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
     - Simulation counterpart
   * - a_output_holds
     - the output equals the reference in every cycle
     - same name
   * - a_one_copy_wrong
     - at most one copy differs from the reference
     - same name
   * - a_flagged
     - ``mismatch_o`` is high exactly when a copy differs
     - same name
   * - a_repaired
     - a copy that differs is right one cycle later, unless it is upset
       again at that edge
     - a_repaired_0 to a_repaired_2, ``wrong[c] && !upset_i[c] |=> !wrong[c]``

In simulation ``upset_i`` is tied to zero, because the common block
testbench forces a copy between edges and never hits the same copy in two
successive cycles.

Descriptor queues
-----------------

The proof top instantiates ``mnc_regs_queue`` with a queue depth of 2
(eight RAM words). The register file never pushes into a full queue, so
the proof assumes this. The push strobe itself is proved in the register
file proof below. Pushes, queue selection, descriptors and ``desc_ready_i``
are free.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
     - Simulation counterpart
   * - a_level_0 to a_level_3, a_level_range
     - ``level_o`` of each queue equals its pushes minus takes and never
       exceeds the depth
     - g_queue[q].a_level, g_queue[q].a_level_range
   * - a_full_0 to a_full_3
     - ``full_o`` is high exactly when the queue holds its depth
     - g_queue[q].a_full
   * - a_next_seq, a_pending
     - the next sequence number counts pushes, and pending means some queue
       holds an entry
     - same names
   * - a_presented_in_time
     - an entry is presented exactly two cycles after a read starts, and
       stays until taken
     - a_presented_in_time (``read |-> ##2 desc_valid_o``) and
       a_presented_held
   * - a_presented_counted
     - the presented entry is still counted in its queue
     - same name
   * - a_strict_priority
     - the presented entry comes from the highest priority queue that held
       an entry when its read started
     - same name
   * - a_queue_order
     - the presented sequence number equals the number of takes from that
       queue
     - same name
   * - a_tracked_inside, a_tracked_intact
     - the tracked entry stays in its queue until taken, and leaves with its
       queue, sequence number and descriptor
     - same names, the descriptor compared unless the entry is marked lost
   * - a_no_correction
     - without upsets the SECDED decoder neither corrects nor loses a word
     - none, the top-level tests inject upsets
   * - a_copies_agree
     - without upsets the triplicated counters agree
     - none

Sequence numbers that follow the count of takes, with strict priority and
the tracked entry, state that no entry is lost or duplicated and that each
queue keeps its order.

The control proof holds every descriptor bit at zero and leaves out
a_tracked_intact and a_no_correction, whose proof would need an invariant
over the queue RAM. It is proved twice. The abc pdr proof finds its own
invariants. The k-induction proof uses three helper invariants in the proof
top, which tie the unit's pop counters, read stage and presented queue to
the reference (h_pop_count, h_read_pending, h_queue_index). The script ties
these signals to inputs of the proof top in the same way as for the
triplicated register, and the helpers are proved with the other
properties. The data check drives every descriptor bit freely and checks
all properties, helpers excepted, to a bounded depth.

DMA read delivery
-----------------

The proof top (``formal/dma/mnc_dma_rd_prove.sv``) instantiates the read
engine ``mnc_dma_rd`` with its four clients and a smaller geometry. The
slot count, burst length and order queue depth are constants of
``mnc_dma_pkg``, and a package constant cannot take a module parameter, so
the package takes them from defines that keep the design's values unless
they are given. The proof script defines them as below.

.. list-table::
   :header-rows: 1

   * - Define
     - Constant
     - Design value
     - Proof value
   * - ``MNC_DMA_RD_SLOTS``
     - ``RdSlots``
     - 8
     - 2
   * - ``MNC_DMA_BURST_BEATS``
     - ``BurstBeats``
     - 16
     - 4
   * - ``MNC_DMA_RD_QUEUE_DEPTH``
     - ``RdQueueDepth``
     - 16
     - 4

The data width, the output queue depth and the client count keep their
values. The proof reads a stand-in for ``mnc_tmr_reg``
(``formal/common/mnc_tmr_reg_plain.sv``), a plain register with the same
enable and reset value, so the proof holds one copy of the state instead
of three. The triplicated register proof above shows that the
voted output equals this plain register. No upsets are injected, so no
parity error occurs on delivery.

The proof top models the memory. ARREADY is free, and the beats of each
accepted AR return in order on its slot. A free choice picks in every
cycle whether a beat returns and from which outstanding slot, so bursts
of different slots return in any order and interleaved at beat level,
after any latency. Every response is OKAY, and ``abort_job_i`` is held
low. Client data ready is free.

Requests are free within these limits:

* the start offset and the length keep a stream inside one 256-byte
  window, with a length of at least 1,
* bits 11 to 8 of the address hold the client and the stream number
  modulo 4, and the upper bits are zero,
* a client has at most four open streams (accepted and not yet ended with
  ``last``).

The byte at window address ``a`` with tag ``t`` (bits 11 to 8) is
``a ^ {t, t}``. A byte of another stream at the same place in its window
therefore never matches, but bytes at different places of two streams can
be equal. The checker (``formal/dma/mnc_dma_rd_check.sv``)
keeps the offset and length of every open stream per client in request
order and counts the beats delivered of the oldest one. From these it
forms the expected data of the next beat, so the properties below state
that, within the depth of the run, every client receives its streams in
request order, each beat once, with the data of its addresses, whatever
the memory's order and latency.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - a_open
     - a client presents a beat only while it has an open stream
   * - a_data
     - every byte of a presented beat below the stream length is the
       memory byte at the stream's next address
   * - a_last
     - ``last`` is set exactly on beat ``(len - 1) / 16`` of the stream
   * - a_no_err
     - no beat carries ``err``
   * - a_open_range
     - the checker's count of open streams stays within its four entries
   * - a_ar_slot_free
     - an AR is never sent for a slot that still has a burst outstanding
   * - a_ar_window, a_ar_no_wrap
     - every AR lies below 4 KB, where all requests are, and ends on or
       before the next burst boundary
   * - a_r_ready
     - RREADY is high whenever the memory presents a beat
   * - a_no_event
     - no event on ``err_o`` without upsets

The covers reach a stream ending on client 0, one of three beats on
client 1, a second stream on client 3, streams ending on two clients, a
final beat sent from the held data (flush), a beat returned before an
older burst has completed, beats of two slots interleaved and both slots
outstanding.

The proof is bounded. A stream can end at step 11 after reset at the
earliest (c_stream), and a beat of a stream with a start offset can leave
at step 12 (c_offset), so
the depth of 13 (``make formal``) checks the first streams of each client
and the depth of 14 (``make formal-long``) one cycle more. Nothing states
that every requested beat is delivered in the end. A lost beat is found
when a later beat of its client arrives, but a stream whose last beat
never comes is not. The unit's own concurrent assertions are not read by
the proof flow. There is no simulation counterpart, because the memory of
the unit testbench holds other data.

Register file push
------------------

The proof top instantiates ``mnc_regs`` with the default configuration and
free client inputs. The APB inputs are free within the protocol: an access
follows its setup cycle, and the request holds until PREADY.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
     - Simulation counterpart
   * - a_full_no_push
     - no push reaches a queue whose full flag is high
     - same name in ``mnc_regs_push_check``, ``push_i |-> ...``
   * - a_full_slverr
     - a write to DESC_PUSH naming a full queue ends with PSLVERR
     - same name

Results
-------

Times are wall clock for one ``make formal`` run on an eight-core machine
with a load average of about 75 from other jobs, so they vary. The whole
run took 616 seconds and ended with 12 passed, 0 failed. The pdr proof
without helpers was run alone by ``make formal-long`` on an idle machine,
and the DMA read delivery to depth 14 by ``make formal-long ONLY=dma_rd``
beside an earlier ``make formal`` run.

.. list-table::
   :header-rows: 1

   * - Proof
     - Engine
     - Depth
     - Result
     - Time
   * - FIFO, depth 2
     - abc pdr
     - full proof
     - proved
     - 2.0 s
   * - FIFO, depth 3
     - abc pdr
     - full proof
     - proved
     - 1.9 s
   * - FIFO covers, depths 2 and 3
     - smtbmc yices
     - 12 and 14 cycles
     - reached
     - 1.1 s and 1.3 s
   * - Triplicated register
     - abc pdr
     - full proof
     - proved
     - 1.5 s
   * - Triplicated register cover
     - smtbmc yices
     - 8 cycles
     - reached
     - 2.0 s
   * - Descriptor queues, control
     - smtbmc yices, k-induction
     - full proof (k = 4)
     - proved
     - 5.5 s
   * - Descriptor queues, control, without helpers (``make formal-long``)
     - abc pdr
     - full proof
     - proved
     - 346 s, alone on an idle machine
   * - Descriptor queues, all descriptor bits free
     - abc bmc3
     - 7 cycles (bounded)
     - no failure
     - 73.3 s
   * - Descriptor queues, all descriptor bits free (``make formal-long``)
     - abc bmc3
     - 8 cycles (bounded)
     - no failure
     - 178.0 s, alone on an idle machine
   * - Descriptor queue covers
     - smtbmc yices
     - 16 cycles
     - reached
     - 7.1 s
   * - Register file push
     - smtbmc yices, k-induction
     - full proof (k = 2)
     - proved
     - 9.2 s
   * - Register file push cover
     - smtbmc yices
     - 40 cycles
     - not run
     - none
   * - DMA read delivery
     - abc bmc3
     - 13 cycles (bounded)
     - no failure
     - 134.4 s
   * - DMA read delivery (``make formal-long``)
     - abc bmc3
     - 14 cycles (bounded)
     - no failure
     - 331.7 s
   * - DMA read delivery covers
     - smtbmc yices
     - 16 cycles
     - reached at steps 8 to 13
     - 161.4 s

Open items
----------

The DMA read delivery is proved to a depth of 14 cycles only, on two
slots of four beats and with the plain-register stand-in, so long runs
of streams are not reached. An order queue of four entries never fills
behind two slots, because only a marker enters it without a slot, so the
wait of a splitter for queue space is not exercised. Delivery after
a read error, a retry, a parity rewind or an abort is outside the proof,
because the memory answers OKAY, no upsets are injected and
``abort_job_i`` is low. An unbounded proof needs invariants that tie the
slot table, the order queues and the delivery state to the checker, and
none was attempted.

The descriptor data path of the queues (a_tracked_intact, a_no_correction)
is checked to 7 cycles from reset in ``make formal`` and to 8 in ``make
formal-long`` only. CI runs depth 7, because depth 8 ran past the 900
seconds of its limit beside a CI test run. Both
depths let a tracked entry wait behind another and leave while a higher
priority queue holds an entry (the cover is reached at step 5), but
filling every queue takes 10 steps, beyond them. A full proof needs an invariant over the queue RAM.
Without the helper invariants, k-induction at depth 12 failed on
unreachable states, and abc pdr had not finished after five minutes with
the data checks included.

The register file push cover (c_full_write) was not run, because filling a
queue of 16 entries through the APB port needs about 40 cycles of the whole
register file. The queue_full test reaches a push to a full queue in
simulation.

Each property set was also run against a planted fault in a copy of the
RTL outside the repository, to show that it can fail:

* a FIFO write dropped for one data value, caught by the depth 3 proof,
  and a wrong ``count_o``, caught by a_count_matches in simulation,
* a triplicated register that reloads from one copy instead of the vote,
  caught by the proof and in simulation,
* queues read in reversed priority, caught by the control proof
  (h_queue_index), by a bounded run of the control properties at step 8 and
  by a_strict_priority in simulation,
* a take that adds two to the pop counter, caught by the control proof,
* a push accepted into a full queue, caught by the register file proof
  and by both push checks in simulation,
* a realign shifted by one byte for a stream with a start offset, caught
  by a_data of the DMA read proof at depth 13 (step 12) and not at depth
  12,
* a buffer beat read before it has arrived, caught by a_no_event of the
  DMA read proof at step 8, because the stale word fails its parity,
* an order queue head that misses the entry pushed in the same cycle,
  caught by a_data of the DMA read proof at step 11.
