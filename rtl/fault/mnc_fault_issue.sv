module mnc_fault_issue
  import mnc_pkg::*;
  import mnc_fault_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault
) (
  input  state_t                state_i,
  input  state_t                voted_i,
  output state_t                state_o,
  output logic   [NumSlots-1:0] slot_new_o,
  output logic   [NumSlots-1:0] slot_free_o
);

  state_t q;
  state_t next;
  // the merge takes only the fields that issue writes
  /* verilator lint_off UNUSEDSIGNAL */
  state_t cur;
  /* verilator lint_on UNUSEDSIGNAL */

  assign q = voted_i;
  assign state_o = next;

  // The next allocation of each job is worked out for both jobs ahead of the job choice, so
  // the address adders start at the voted state and only a select follows the choice. The input
  // addresses are summed over two cycles ahead of the allocation and read from the voted state,
  // because one adder over the whole offset takes most of a cycle. The first cycle chooses the
  // block sizes and adds the lower halves, and the second adds the rest from those registers.
  // The sums hold for a job until its next allocation, so a job allocates at most every third
  // cycle.
  typedef struct packed {
    logic               dual;
    logic [CbWidth-1:0] cb_second;
    logic [CbWidth-1:0] next_cb;
    logic [EWidth-1:0]  e_first;
    logic [EWidth-1:0]  e_second;
    mnc_addr_t          llr_second;
    mnc_addr_t          harq_second;
    range_end_t         harq_end_first;
    range_end_t         harq_end_second;
    mnc_addr_t          next_llr;
    mnc_addr_t          next_harq;
  } plan_t;

  plan_t [NumJobs-1:0] plan;
  logic  [NumJobs-1:0] plan_first_e0;
  logic  [NumJobs-1:0] plan_second_e0;
  logic  [NumJobs-1:0][OffsetLow:0] plan_low_first;
  logic  [NumJobs-1:0][OffsetLow:0] plan_low_pair;
  logic  [NumSlots-1:0] slot_new;
  logic  [NumSlots-1:0] slot_free;

  assign slot_new_o  = slot_new;
  assign slot_free_o = slot_free;

  // The load and write-back holds of each block are the checks of harq_blocked, worked out with
  // the region end that each block keeps from its allocation. They are registered and read by
  // the searches in the next cycle. Only a new slot can raise a hold that was low, so every
  // block is held in the cycle after an allocation.
  logic [NumSlots-1:0][NumHalves-1:0] load_held;
  logic [NumSlots-1:0][NumHalves-1:0] wb_held;

  always_comb begin
    range_end_t [NumSlots-1:0][NumHalves-1:0]  region_end;
    logic                                      own;
    // the hold reads only the store fields of the other job
    /* verilator lint_off UNUSEDSIGNAL */
    job_t                                      earlier;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                                      blocked;

    for (int ss = 0; ss < NumSlots; ss++) begin
      for (int hh = 0; hh < NumHalves; hh++) begin
        region_end[ss][hh] = q.slot[ss].block[hh].harq_end;
      end
    end

    for (int ss = 0; ss < NumSlots; ss++) begin
      for (int hh = 0; hh < NumHalves; hh++) begin
        own     = q.slot[ss].block[hh].job;
        earlier = q.job[!own];
        blocked = earlier.harq_store && earlier.phase inside {JobDivide, JobRun, JobAbort}
               && range_end_t'(earlier.harq_held) < region_end[ss][hh]
               && range_end_t'(q.slot[ss].block[hh].harq_addr) < earlier.harq_end;
        load_held[ss][hh] = q.job[own].harq_combine && q.oldest_job == !own && blocked;
        for (int so = 0; so < NumSlots; so++) begin
          for (int ho = 0; ho < NumHalves; ho++) begin
            if (earlier.harq_combine && earlier.phase == JobRun
                && q.slot[so].phase != SlotFree && q.slot[so].block[ho].valid
                && q.slot[so].block[ho].job == !own
                && range_end_t'(q.slot[so].block[ho].harq_addr) < region_end[ss][hh]
                && range_end_t'(q.slot[ss].block[hh].harq_addr) < region_end[so][ho]) begin
              blocked = 1'b1;
            end
          end
        end
        wb_held[ss][hh] = q.oldest_job == !own && blocked;
      end
    end
  end

  always_comb begin
    logic [OffsetWidth-1:0] stride;
    logic [OffsetWidth-1:0] offset_first;
    logic [OffsetWidth-1:0] offset_pair;
    logic [OffsetWidth-1:0] held_first;
    logic [OffsetWidth-1:0] held_pair;
    range_end_t             harq_end_pair;

    for (int jj = 0; jj < NumJobs; jj++) begin
      plan[jj].dual = q.job[jj].dual_en && q.job[jj].dual_allowed
                   && q.job[jj].zc <= ZcWidth'(Cfg.ZMax / 2)
                   && (q.job[jj].num_cb - q.job[jj].next_cb) >= CbWidth'(2);
      plan[jj].cb_second = q.job[jj].next_cb + 1'b1;
      plan[jj].e_first   = block_e(q.job[jj], q.job[jj].next_cb);
      plan[jj].e_second  = block_e(q.job[jj], plan[jj].cb_second);
      stride             = OffsetWidth'(region_stride(q.job[jj]));

      // first cycle of the input address sums, with the sizes of the next blocks
      plan_first_e0[jj]  = q.job[jj].next_cb < q.job[jj].e1_first;
      plan_second_e0[jj] = plan[jj].cb_second < q.job[jj].e1_first;
      offset_first       = plan_first_e0[jj] ? OffsetWidth'(q.job[jj].e0)
                                             : OffsetWidth'(q.job[jj].e1);
      offset_pair        = plan_second_e0[jj] ? OffsetWidth'(q.job[jj].e0) << 1
                         : plan_first_e0[jj]  ? OffsetWidth'(q.job[jj].e_sum)
                                              : OffsetWidth'(q.job[jj].e1) << 1;
      plan_low_first[jj] = add_low(q.job[jj].next_llr, offset_first);
      plan_low_pair[jj]  = add_low(q.job[jj].next_llr, offset_pair);

      // second cycle, from the registered sizes and lower halves
      held_first = q.plan_first_e0[jj] ? OffsetWidth'(q.job[jj].e0) : OffsetWidth'(q.job[jj].e1);
      held_pair  = q.plan_second_e0[jj] ? OffsetWidth'(q.job[jj].e0) << 1
                 : q.plan_first_e0[jj]  ? OffsetWidth'(q.job[jj].e_sum)
                                        : OffsetWidth'(q.job[jj].e1) << 1;
      plan[jj].llr_second = mnc_addr_t'(add_high(q.job[jj].next_llr, held_first,
                                                    q.plan_low_first[jj]));

      // The region end of a second block is taken from the sum over both regions. Its top bit is
      // the carry of the second region alone, as if the first sum had been cut to an address.
      plan[jj].harq_end_first  = add_offset(q.job[jj].next_harq, stride);
      plan[jj].harq_second     = mnc_addr_t'(plan[jj].harq_end_first);
      harq_end_pair            = add_offset(q.job[jj].next_harq, stride << 1);
      plan[jj].harq_end_second = {
        harq_end_pair[AddrWidthMax] && !plan[jj].harq_end_first[AddrWidthMax],
        harq_end_pair[AddrWidthMax-1:0]
      };
      if (plan[jj].dual) begin
        plan[jj].next_cb   = q.job[jj].next_cb + CbWidth'(2);
        plan[jj].next_llr  = mnc_addr_t'(add_high(q.job[jj].next_llr, held_pair,
                                                     q.plan_low_pair[jj]));
        plan[jj].next_harq = mnc_addr_t'(harq_end_pair);
      end else begin
        plan[jj].next_cb   = plan[jj].cb_second;
        plan[jj].next_llr  = plan[jj].llr_second;
        plan[jj].next_harq = plan[jj].harq_second;
      end
    end
  end

  always_comb begin
    logic               j;
    logic               sl;
    logic               h;
    logic               found;
    logic               lj;
    logic               lj_ok;
    logic               fs;
    logic               fs_ok;
    logic               dual;
    logic               hb;
    logic               pipeline_empty;
    logic               loads_pending;
    logic               slot_done;
    logic               held;
    logic               alloc;
    logic               load_set;
    logic               wb_set;
    logic               dec_set;
    logic               unload_set;

    cur      = q;
    j        = 1'b0;
    sl       = 1'b0;
    h        = 1'b0;
    found    = 1'b0;
    held     = 1'b0;
    hb       = 1'b0;
    dual     = 1'b0;
    slot_new = '0;
    alloc    = 1'b0;
    load_set = 1'b0;
    wb_set   = 1'b0;
    dec_set  = 1'b0;
    unload_set = 1'b0;

    // A slot is released once every block in it is committed and, with harq store, written back.
    // Each block keeps the store flag of its job, so the release needs no job select.
    for (int ss = 0; ss < NumSlots; ss++) begin
      slot_done = cur.slot[ss].phase != SlotFree;
      for (int hh = 0; hh < NumHalves; hh++) begin
        if (cur.slot[ss].block[hh].valid && (!cur.slot[ss].block[hh].committed
            || (cur.slot[ss].block[hh].harq_store && !cur.slot[ss].block[hh].wb_done))) begin
          slot_done = 1'b0;
        end
      end
      if (slot_done) begin
        cur.slot[ss] = '0;
        slot_new[ss] = 1'b1;
      end
    end

    // slot allocation for the next block
    pipeline_empty = cur.slot[0].phase == SlotFree && cur.slot[1].phase == SlotFree
                  && cur.hd_pending == '0 && !cur.unload_wait.valid && !cur.unload_pres.valid
                  && !cur.commit_valid;
    loads_pending = 1'b0;
    for (int ss = 0; ss < NumSlots; ss++) begin
      for (int hh = 0; hh < NumHalves; hh++) begin
        if (cur.slot[ss].phase != SlotFree && cur.slot[ss].block[hh].valid
            && cur.slot[ss].block[hh].job == cur.oldest_job && !cur.slot[ss].block[hh].loaded) begin
          loads_pending = 1'b1;
        end
      end
    end
    lj    = cur.oldest_job;
    lj_ok = 1'b0;
    // encode jobs take no slot
    if (cur.job[lj].phase == JobRun && cur.job[lj].next_cb != cur.job[lj].num_cb
        && !(Cfg.HasEncoder && cur.job[lj].op)) begin
      lj_ok = 1'b1;
    end else if (!(cur.job[lj].phase == JobRun && loads_pending)
                 && cur.job[!lj].phase == JobRun && cur.job[!lj].next_cb != cur.job[!lj].num_cb
                 && !(Cfg.HasEncoder && cur.job[!lj].op)
                 && (!cur.job[!lj].fence || cur.job[lj].phase inside {JobIdle, JobPost})) begin
      lj    = !lj;
      lj_ok = 1'b1;
    end
    if (cur.slot[cur.older_slot].phase == SlotFree && cur.slot[!cur.older_slot].phase != SlotFree) begin
      cur.older_slot = !cur.older_slot;
    end
    fs    = cur.older_slot;
    fs_ok = 1'b0;
    if (cur.slot[cur.older_slot].phase == SlotFree) begin
      fs_ok = 1'b1;
    end else if (cur.slot[!cur.older_slot].phase == SlotFree) begin
      fs    = !cur.older_slot;
      fs_ok = 1'b1;
    end
    if (!cur.job[lj].overlap) begin
      fs_ok = fs_ok && pipeline_empty;
    end
    if (lj_ok && fs_ok && q.plan_valid[lj]) begin
      dual = plan[lj].dual;
      alloc = 1'b1;
      slot_new[fs] = 1'b1;
      cur.slot[fs] = '0;
      cur.slot[fs].phase = SlotLoad;
      cur.slot[fs].dual = dual;
      cur.slot[fs].block[0].valid = 1'b1;
      cur.slot[fs].block[0].job = lj;
      cur.slot[fs].block[0].cb = cur.job[lj].next_cb;
      cur.slot[fs].block[0].e = plan[lj].e_first;
      cur.slot[fs].block[0].llr_addr = cur.job[lj].next_llr;
      cur.slot[fs].block[0].harq_addr = cur.job[lj].next_harq;
      cur.slot[fs].block[0].harq_end = plan[lj].harq_end_first;
      cur.slot[fs].block[0].harq_store = cur.job[lj].harq_store;
      if (dual) begin
        cur.slot[fs].block[1].valid = 1'b1;
        cur.slot[fs].block[1].job = lj;
        cur.slot[fs].block[1].cb = plan[lj].cb_second;
        cur.slot[fs].block[1].e = plan[lj].e_second;
        cur.slot[fs].block[1].llr_addr = q.plan_llr_second[lj];
        cur.slot[fs].block[1].harq_addr = plan[lj].harq_second;
        cur.slot[fs].block[1].harq_end = plan[lj].harq_end_second;
        cur.slot[fs].block[1].harq_store = cur.job[lj].harq_store;
      end
      cur.job[lj].next_cb   = plan[lj].next_cb;
      cur.job[lj].next_llr  = q.plan_llr_next[lj];
      cur.job[lj].next_harq = plan[lj].next_harq;
    end

    for (int ss = 0; ss < NumSlots; ss++) begin
      slot_free[ss] = cur.slot[ss].phase == SlotFree;
    end

    // Load commands in block order, a combining load after the earlier job's overlapping
    // stores. The search reads the voted slots, so a new slot is loaded from the second cycle
    // after its allocation, once its hold is known.
    if (!q.load_pres.valid) begin
      found = 1'b0;
      for (int k = 0; k < NumSlots * NumHalves; k++) begin
        sl = (k / NumHalves == 0) ? q.older_slot : !q.older_slot;
        h  = 1'((k % NumHalves) != 0);
        if (!found && q.slot[sl].phase == SlotLoad && q.slot[sl].block[h].valid
            && !q.slot[sl].block[h].load_issued && !q.slot[sl].block[h].loaded) begin
          found = 1'b1;
          held  = q.load_hold[sl][h];
          if (!held) begin
            cur.load_pres = '{valid: 1'b1, slot: sl, half: h};
            load_set = 1'b1;
          end
        end
      end
    end

    // Write-back commands in block order once a block is loaded. The search reads the voted
    // slots, because a slot allocated or released in this cycle has no write-back to send.
    if (!q.wb_pres.valid) begin
      found = 1'b0;
      for (int k = 0; k < NumSlots * NumHalves; k++) begin
        sl = (k / NumHalves == 0) ? q.older_slot : !q.older_slot;
        h  = 1'((k % NumHalves) != 0);
        j  = q.slot[sl].block[h].job;
        if (!found && q.slot[sl].phase != SlotFree && q.slot[sl].block[h].valid
            && q.slot[sl].block[h].loaded && q.job[j].harq_store && q.job[j].phase == JobRun
            && !q.slot[sl].block[h].wb_issued && !q.slot[sl].block[h].wb_done) begin
          found = 1'b1;
          held  = q.wb_hold[sl][h];
          if (!held) begin
            cur.wb_pres = '{valid: 1'b1, slot: sl, half: h};
            wb_set = 1'b1;
          end
        end
      end
    end

    // Decode commands in block order into a free hard-decision buffer. The search reads the
    // voted slots, because a ready slot is never released or allocated, and a release or an
    // allocation beside it leaves the choice as it was.
    if (!q.dec_pres.valid) begin
      found = 1'b0;
      sl    = q.older_slot;
      if (q.slot[sl].phase == SlotReady) begin
        found = 1'b1;
      end else if (q.slot[sl].phase inside {SlotFree, SlotDecode, SlotDecoded}
                   && q.slot[!sl].phase == SlotReady) begin
        sl    = !sl;
        found = 1'b1;
      end
      hb = (q.hd_pending[0] == '0) ? 1'b0 : 1'b1;
      if (found && q.hd_pending[hb] == '0) begin
        dec_set             = 1'b1;
        cur.dec_pres        = '{valid: 1'b1, slot: sl, half: 1'b0};
        cur.slot[sl].phase  = SlotDecode;
        cur.slot[sl].hd_buf = hb;
        for (int hh = 0; hh < NumHalves; hh++) begin
          if (cur.slot[sl].block[hh].valid && !cur.slot[sl].block[hh].committed) begin
            cur.hd_pending[hb][hh] = 1'b1;
            cur.hd_job[hb][hh]     = cur.slot[sl].block[hh].job;
          end
        end
      end
    end

    // Unload commands one block at a time, in block order. The search reads the voted slots,
    // because a slot released, allocated or sent to decode in this cycle has no block to unload.
    if (!q.unload_pres.valid && !q.unload_wait.valid && !q.commit_valid) begin
      sl = q.older_slot;
      if (q.slot[sl].phase == SlotFree
          || ((q.slot[sl].block[0].committed || !q.slot[sl].block[0].valid)
              && (q.slot[sl].block[1].committed || !q.slot[sl].block[1].valid))) begin
        sl = !sl;
      end
      if (q.slot[sl].phase == SlotDecoded && q.job[q.slot[sl].block[0].job].phase == JobRun) begin
        h = q.slot[sl].block[0].committed ? 1'b1 : 1'b0;
        if (q.slot[sl].block[h].valid && !q.slot[sl].block[h].committed) begin
          cur.unload_pres = '{valid: 1'b1, slot: sl, half: h};
          unload_set = 1'b1;
        end
      end
    end
    // The choices above are made on the voted state, so the events of a cycle reach the
    // commands one cycle later, and each choice is applied only where those events leave it
    // valid, which keeps the command search off the event path. The checks read the state after
    // the events alone, because a slot that holds a chosen block is never released or
    // allocated in the same cycle.
    next = state_i;
    for (int ss = 0; ss < NumSlots; ss++) begin
      if (slot_new[ss]) begin
        next.slot[ss] = cur.slot[ss];
      end
    end
    next.older_slot = cur.older_slot;
    next.load_hold  = alloc ? '1 : load_held;
    next.wb_hold    = alloc ? '1 : wb_held;
    for (int jj = 0; jj < NumJobs; jj++) begin
      next.plan_first_e0[jj]   = plan_first_e0[jj];
      next.plan_second_e0[jj]  = plan_second_e0[jj];
      next.plan_low_first[jj]  = plan_low_first[jj];
      next.plan_low_pair[jj]   = plan_low_pair[jj];
      next.plan_low_valid[jj]  = !(alloc && lj == 1'(jj));
      next.plan_llr_second[jj] = plan[jj].llr_second;
      next.plan_llr_next[jj]   = plan[jj].next_llr;
      next.plan_valid[jj]      = q.plan_low_valid[jj] && !(alloc && lj == 1'(jj));
    end
    if (alloc) begin
      next.job[lj].next_cb   = cur.job[lj].next_cb;
      next.job[lj].next_llr  = cur.job[lj].next_llr;
      next.job[lj].next_harq = cur.job[lj].next_harq;
    end

    // load
    sl = cur.load_pres.slot;
    h  = cur.load_pres.half;
    if (load_set && !state_i.load_pres.valid && state_i.slot[sl].phase == SlotLoad
        && state_i.slot[sl].block[h].valid && !state_i.slot[sl].block[h].load_issued
        && !state_i.slot[sl].block[h].loaded) begin
      next.load_pres = cur.load_pres;
    end

    // write-back
    sl = cur.wb_pres.slot;
    h  = cur.wb_pres.half;
    j  = state_i.slot[sl].block[h].job;
    if (wb_set && !state_i.wb_pres.valid && state_i.slot[sl].phase != SlotFree
        && state_i.slot[sl].block[h].valid && state_i.slot[sl].block[h].loaded
        && state_i.job[j].phase == JobRun && !state_i.slot[sl].block[h].wb_issued
        && !state_i.slot[sl].block[h].wb_done) begin
      next.wb_pres = cur.wb_pres;
    end

    // decode
    sl = cur.dec_pres.slot;
    hb = cur.slot[sl].hd_buf;
    if (dec_set && !state_i.dec_pres.valid && state_i.slot[sl].phase == SlotReady
        && state_i.hd_pending[hb] == '0) begin
      next.dec_pres        = cur.dec_pres;
      next.slot[sl].phase  = SlotDecode;
      next.slot[sl].hd_buf = hb;
      for (int hh = 0; hh < NumHalves; hh++) begin
        if (state_i.slot[sl].block[hh].valid && !state_i.slot[sl].block[hh].committed) begin
          next.hd_pending[hb][hh] = 1'b1;
          next.hd_job[hb][hh]     = state_i.slot[sl].block[hh].job;
        end
      end
    end

    // unload
    sl = cur.unload_pres.slot;
    h  = cur.unload_pres.half;
    if (unload_set && !state_i.unload_pres.valid && !state_i.unload_wait.valid
        && !state_i.commit_valid && state_i.slot[sl].phase == SlotDecoded
        && state_i.slot[sl].block[h].valid && !state_i.slot[sl].block[h].committed
        && state_i.job[state_i.slot[sl].block[0].job].phase == JobRun) begin
      next.unload_pres = cur.unload_pres;
    end
  end

endmodule
