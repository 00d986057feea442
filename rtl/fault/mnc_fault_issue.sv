module mnc_fault_issue
  import mnc_pkg::*;
  import mnc_fault_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault
) (
  input  state_t state_i,
  input  state_t voted_i,
  output state_t state_o
);

  state_t q;
  state_t next;
  // the merge takes only the fields that issue writes
  /* verilator lint_off UNUSEDSIGNAL */
  state_t cur;
  /* verilator lint_on UNUSEDSIGNAL */

  assign q = voted_i;
  assign state_o = next;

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
    logic [CbWidth-1:0] cb;
    logic [ EWidth-1:0] e_first;
    logic [ EWidth-1:0] e_second;
    logic               pipeline_empty;
    logic               loads_pending;
    logic               slot_done;
    logic               held;
    logic [NumSlots-1:0] slot_new;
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
    cb       = '0;
    dual     = 1'b0;
    e_first  = '0;
    e_second = '0;
    slot_new = '0;
    alloc    = 1'b0;
    load_set = 1'b0;
    wb_set   = 1'b0;
    dec_set  = 1'b0;
    unload_set = 1'b0;

    // a slot is released once every block in it is committed and, with harq store, written back
    for (int ss = 0; ss < NumSlots; ss++) begin
      slot_done = cur.slot[ss].phase != SlotFree;
      for (int hh = 0; hh < NumHalves; hh++) begin
        if (cur.slot[ss].block[hh].valid && (!cur.slot[ss].block[hh].committed
            || (cur.job[cur.slot[ss].block[hh].job].harq_store && !cur.slot[ss].block[hh].wb_done))) begin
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
    if (lj_ok && fs_ok) begin
      cb = cur.job[lj].next_cb;
      dual     = cur.job[lj].dual_en && cur.job[lj].dual_allowed
              && cur.job[lj].zc <= ZcWidth'(Cfg.ZMax / 2)
              && (cur.job[lj].num_cb - cb) >= CbWidth'(2);
      e_first = block_e(cur.job[lj], cb);
      e_second = block_e(cur.job[lj], cb + 1'b1);
      alloc = 1'b1;
      slot_new[fs] = 1'b1;
      cur.slot[fs] = '0;
      cur.slot[fs].phase = SlotLoad;
      cur.slot[fs].dual = dual;
      cur.slot[fs].block[0].valid = 1'b1;
      cur.slot[fs].block[0].job = lj;
      cur.slot[fs].block[0].cb = cb;
      cur.slot[fs].block[0].e = e_first;
      cur.slot[fs].block[0].llr_addr = cur.job[lj].next_llr;
      cur.slot[fs].block[0].harq_addr = cur.job[lj].next_harq;
      if (dual) begin
        cur.slot[fs].block[1].valid = 1'b1;
        cur.slot[fs].block[1].job = lj;
        cur.slot[fs].block[1].cb = cb + 1'b1;
        cur.slot[fs].block[1].e = e_second;
        cur.slot[fs].block[1].llr_addr = cur.job[lj].next_llr + mnc_addr_t'(e_first);
        cur.slot[fs].block[1].harq_addr = cur.job[lj].next_harq + ncb_stride(cur.job[lj].ncb);
        cur.job[lj].next_cb = cb + CbWidth'(2);
        cur.job[lj].next_llr = cur.job[lj].next_llr + mnc_addr_t'(e_first) + mnc_addr_t'(e_second);
        cur.job[lj].next_harq = cur.job[lj].next_harq + (ncb_stride(cur.job[lj].ncb) << 1);
      end else begin
        cur.job[lj].next_cb   = cb + 1'b1;
        cur.job[lj].next_llr  = cur.job[lj].next_llr + mnc_addr_t'(e_first);
        cur.job[lj].next_harq = cur.job[lj].next_harq + ncb_stride(cur.job[lj].ncb);
      end
    end

    // load commands in block order, a combining load after the earlier job's overlapping stores
    if (!cur.load_pres.valid) begin
      found = 1'b0;
      for (int k = 0; k < NumSlots * NumHalves; k++) begin
        sl = (k / NumHalves == 0) ? cur.older_slot : !cur.older_slot;
        h  = 1'((k % NumHalves) != 0);
        if (!found && cur.slot[sl].phase == SlotLoad && cur.slot[sl].block[h].valid
            && !cur.slot[sl].block[h].load_issued && !cur.slot[sl].block[h].loaded) begin
          found = 1'b1;
          j = cur.slot[sl].block[h].job;
          held = cur.job[j].harq_combine &&
            harq_blocked(q, j, cur.slot[sl].block[h].harq_addr, cur.job[j].ncb, 1'b0);
          if (!held) begin
            cur.load_pres = '{valid: 1'b1, slot: sl, half: h};
            load_set = 1'b1;
          end
        end
      end
    end

    // write-back commands in block order once a block is loaded
    if (!cur.wb_pres.valid) begin
      found = 1'b0;
      for (int k = 0; k < NumSlots * NumHalves; k++) begin
        sl = (k / NumHalves == 0) ? cur.older_slot : !cur.older_slot;
        h  = 1'((k % NumHalves) != 0);
        j  = cur.slot[sl].block[h].job;
        if (!found && cur.slot[sl].phase != SlotFree && cur.slot[sl].block[h].valid
            && cur.slot[sl].block[h].loaded && cur.job[j].harq_store && cur.job[j].phase == JobRun
            && !cur.slot[sl].block[h].wb_issued && !cur.slot[sl].block[h].wb_done) begin
          found = 1'b1;
          held  = harq_blocked(q, j, cur.slot[sl].block[h].harq_addr, cur.job[j].ncb, 1'b1);
          if (!held) begin
            cur.wb_pres = '{valid: 1'b1, slot: sl, half: h};
            wb_set = 1'b1;
          end
        end
      end
    end

    // decode commands in block order into a free hard-decision buffer
    if (!cur.dec_pres.valid) begin
      found = 1'b0;
      sl    = cur.older_slot;
      if (cur.slot[sl].phase == SlotReady) begin
        found = 1'b1;
      end else if (cur.slot[sl].phase inside {SlotFree, SlotDecode, SlotDecoded}
                   && cur.slot[!sl].phase == SlotReady) begin
        sl    = !sl;
        found = 1'b1;
      end
      hb = (cur.hd_pending[0] == '0) ? 1'b0 : 1'b1;
      if (found && cur.hd_pending[hb] == '0) begin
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

    // unload commands one block at a time, in block order
    if (!cur.unload_pres.valid && !cur.unload_wait.valid && !cur.commit_valid) begin
      sl = cur.older_slot;
      if (cur.slot[sl].phase == SlotFree
          || ((cur.slot[sl].block[0].committed || !cur.slot[sl].block[0].valid)
              && (cur.slot[sl].block[1].committed || !cur.slot[sl].block[1].valid))) begin
        sl = !sl;
      end
      if (cur.slot[sl].phase == SlotDecoded && cur.job[cur.slot[sl].block[0].job].phase == JobRun) begin
        h = cur.slot[sl].block[0].committed ? 1'b1 : 1'b0;
        if (cur.slot[sl].block[h].valid && !cur.slot[sl].block[h].committed) begin
          cur.unload_pres = '{valid: 1'b1, slot: sl, half: h};
          unload_set = 1'b1;
        end
      end
    end
    // the choices above are made on the voted state, so the events of a cycle reach the
    // commands one cycle later, and each choice is applied only where those events leave it
    // valid, which keeps the command search off the event path
    next = state_i;
    for (int ss = 0; ss < NumSlots; ss++) begin
      if (slot_new[ss]) begin
        next.slot[ss] = cur.slot[ss];
      end
    end
    next.older_slot = cur.older_slot;
    if (alloc) begin
      next.job[lj].next_cb   = cur.job[lj].next_cb;
      next.job[lj].next_llr  = cur.job[lj].next_llr;
      next.job[lj].next_harq = cur.job[lj].next_harq;
    end

    // load
    sl = cur.load_pres.slot;
    h  = cur.load_pres.half;
    if (load_set && !next.load_pres.valid && next.slot[sl].phase == SlotLoad
        && next.slot[sl].block[h].valid && !next.slot[sl].block[h].load_issued
        && !next.slot[sl].block[h].loaded) begin
      next.load_pres = cur.load_pres;
    end

    // write-back
    sl = cur.wb_pres.slot;
    h  = cur.wb_pres.half;
    j  = next.slot[sl].block[h].job;
    if (wb_set && !next.wb_pres.valid && next.slot[sl].phase != SlotFree
        && next.slot[sl].block[h].valid && next.slot[sl].block[h].loaded
        && next.job[j].phase == JobRun && !next.slot[sl].block[h].wb_issued
        && !next.slot[sl].block[h].wb_done) begin
      next.wb_pres = cur.wb_pres;
    end

    // decode
    sl = cur.dec_pres.slot;
    hb = cur.slot[sl].hd_buf;
    if (dec_set && !next.dec_pres.valid && next.slot[sl].phase == SlotReady
        && next.hd_pending[hb] == '0) begin
      next.dec_pres        = cur.dec_pres;
      next.slot[sl].phase  = SlotDecode;
      next.slot[sl].hd_buf = hb;
      for (int hh = 0; hh < NumHalves; hh++) begin
        if (next.slot[sl].block[hh].valid && !next.slot[sl].block[hh].committed) begin
          next.hd_pending[hb][hh] = 1'b1;
          next.hd_job[hb][hh]     = next.slot[sl].block[hh].job;
        end
      end
    end

    // unload
    sl = cur.unload_pres.slot;
    h  = cur.unload_pres.half;
    if (unload_set && !next.unload_pres.valid && !next.unload_wait.valid && !next.commit_valid
        && next.slot[sl].phase == SlotDecoded && next.slot[sl].block[h].valid
        && !next.slot[sl].block[h].committed
        && next.job[next.slot[sl].block[0].job].phase == JobRun) begin
      next.unload_pres = cur.unload_pres;
    end
  end

endmodule
