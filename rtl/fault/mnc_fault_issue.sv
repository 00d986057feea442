module mnc_fault_issue
  import mnc_pkg::*;
  import mnc_fault_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault
) (
  input  state_t state_i,
  // only the job contexts are read from the voted state
  /* verilator lint_off UNUSEDSIGNAL */
  input  state_t voted_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output state_t state_o
);

  state_t q;
  state_t next;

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

    next     = state_i;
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

    // a slot is released once every block in it is committed and, with harq store, written back
    for (int ss = 0; ss < NumSlots; ss++) begin
      slot_done = next.slot[ss].phase != SlotFree;
      for (int hh = 0; hh < NumHalves; hh++) begin
        if (next.slot[ss].block[hh].valid && (!next.slot[ss].block[hh].committed
            || (next.job[next.slot[ss].block[hh].job].harq_store && !next.slot[ss].block[hh].wb_done))) begin
          slot_done = 1'b0;
        end
      end
      if (slot_done) begin
        next.slot[ss] = '0;
      end
    end

    // slot allocation for the next block
    pipeline_empty = next.slot[0].phase == SlotFree && next.slot[1].phase == SlotFree
                  && next.hd_pending == '0 && !next.unload_wait.valid && !next.unload_pres.valid
                  && !next.commit_valid;
    loads_pending = 1'b0;
    for (int ss = 0; ss < NumSlots; ss++) begin
      for (int hh = 0; hh < NumHalves; hh++) begin
        if (next.slot[ss].phase != SlotFree && next.slot[ss].block[hh].valid
            && next.slot[ss].block[hh].job == next.oldest_job && !next.slot[ss].block[hh].loaded) begin
          loads_pending = 1'b1;
        end
      end
    end
    lj    = next.oldest_job;
    lj_ok = 1'b0;
    if (next.job[lj].phase == JobRun && next.job[lj].next_cb != next.job[lj].num_cb) begin
      lj_ok = 1'b1;
    end else if (!(next.job[lj].phase == JobRun && loads_pending)
                 && next.job[!lj].phase == JobRun && next.job[!lj].next_cb != next.job[!lj].num_cb
                 && (!next.job[!lj].fence || next.job[lj].phase inside {JobIdle, JobPost})) begin
      lj    = !lj;
      lj_ok = 1'b1;
    end
    if (next.slot[next.older_slot].phase == SlotFree && next.slot[!next.older_slot].phase != SlotFree) begin
      next.older_slot = !next.older_slot;
    end
    fs    = next.older_slot;
    fs_ok = 1'b0;
    if (next.slot[next.older_slot].phase == SlotFree) begin
      fs_ok = 1'b1;
    end else if (next.slot[!next.older_slot].phase == SlotFree) begin
      fs    = !next.older_slot;
      fs_ok = 1'b1;
    end
    if (!next.job[lj].overlap) begin
      fs_ok = fs_ok && pipeline_empty;
    end
    if (lj_ok && fs_ok) begin
      cb = next.job[lj].next_cb;
      dual     = next.job[lj].dual_en && next.job[lj].dual_allowed
              && next.job[lj].zc <= ZcWidth'(Cfg.ZMax / 2)
              && (next.job[lj].num_cb - cb) >= CbWidth'(2);
      e_first = block_e(next.job[lj], cb);
      e_second = block_e(next.job[lj], cb + 1'b1);
      next.slot[fs] = '0;
      next.slot[fs].phase = SlotLoad;
      next.slot[fs].dual = dual;
      next.slot[fs].block[0].valid = 1'b1;
      next.slot[fs].block[0].job = lj;
      next.slot[fs].block[0].cb = cb;
      next.slot[fs].block[0].e = e_first;
      next.slot[fs].block[0].llr_addr = next.job[lj].next_llr;
      next.slot[fs].block[0].harq_addr = next.job[lj].next_harq;
      if (dual) begin
        next.slot[fs].block[1].valid = 1'b1;
        next.slot[fs].block[1].job = lj;
        next.slot[fs].block[1].cb = cb + 1'b1;
        next.slot[fs].block[1].e = e_second;
        next.slot[fs].block[1].llr_addr = next.job[lj].next_llr + mnc_addr_t'(e_first);
        next.slot[fs].block[1].harq_addr = next.job[lj].next_harq + ncb_stride(next.job[lj].ncb);
        next.job[lj].next_cb = cb + CbWidth'(2);
        next.job[lj].next_llr = next.job[lj].next_llr + mnc_addr_t'(e_first) + mnc_addr_t'(e_second);
        next.job[lj].next_harq = next.job[lj].next_harq + (ncb_stride(next.job[lj].ncb) << 1);
      end else begin
        next.job[lj].next_cb   = cb + 1'b1;
        next.job[lj].next_llr  = next.job[lj].next_llr + mnc_addr_t'(e_first);
        next.job[lj].next_harq = next.job[lj].next_harq + ncb_stride(next.job[lj].ncb);
      end
    end

    // load commands in block order, a combining load after the earlier job's overlapping stores
    if (!next.load_pres.valid) begin
      found = 1'b0;
      for (int k = 0; k < NumSlots * NumHalves; k++) begin
        sl = (k / NumHalves == 0) ? next.older_slot : !next.older_slot;
        h  = 1'((k % NumHalves) != 0);
        if (!found && next.slot[sl].phase == SlotLoad && next.slot[sl].block[h].valid
            && !next.slot[sl].block[h].load_issued && !next.slot[sl].block[h].loaded) begin
          found = 1'b1;
          j = next.slot[sl].block[h].job;
          held = next.job[j].harq_combine &&
            harq_blocked(q, j, next.slot[sl].block[h].harq_addr, next.job[j].ncb, 1'b0);
          if (!held) begin
            next.load_pres = '{valid: 1'b1, slot: sl, half: h};
          end
        end
      end
    end

    // write-back commands in block order once a block is loaded
    if (!next.wb_pres.valid) begin
      found = 1'b0;
      for (int k = 0; k < NumSlots * NumHalves; k++) begin
        sl = (k / NumHalves == 0) ? next.older_slot : !next.older_slot;
        h  = 1'((k % NumHalves) != 0);
        j  = next.slot[sl].block[h].job;
        if (!found && next.slot[sl].phase != SlotFree && next.slot[sl].block[h].valid
            && next.slot[sl].block[h].loaded && next.job[j].harq_store && next.job[j].phase == JobRun
            && !next.slot[sl].block[h].wb_issued && !next.slot[sl].block[h].wb_done) begin
          found = 1'b1;
          held  = harq_blocked(q, j, next.slot[sl].block[h].harq_addr, next.job[j].ncb, 1'b1);
          if (!held) begin
            next.wb_pres = '{valid: 1'b1, slot: sl, half: h};
          end
        end
      end
    end

    // decode commands in block order into a free hard-decision buffer
    if (!next.dec_pres.valid) begin
      found = 1'b0;
      sl    = next.older_slot;
      if (next.slot[sl].phase == SlotReady) begin
        found = 1'b1;
      end else if (next.slot[sl].phase inside {SlotFree, SlotDecode, SlotDecoded}
                   && next.slot[!sl].phase == SlotReady) begin
        sl    = !sl;
        found = 1'b1;
      end
      hb = (next.hd_pending[0] == '0) ? 1'b0 : 1'b1;
      if (found && next.hd_pending[hb] == '0) begin
        next.dec_pres        = '{valid: 1'b1, slot: sl, half: 1'b0};
        next.slot[sl].phase  = SlotDecode;
        next.slot[sl].hd_buf = hb;
        for (int hh = 0; hh < NumHalves; hh++) begin
          if (next.slot[sl].block[hh].valid && !next.slot[sl].block[hh].committed) begin
            next.hd_pending[hb][hh] = 1'b1;
            next.hd_job[hb][hh]     = next.slot[sl].block[hh].job;
          end
        end
      end
    end

    // unload commands one block at a time, in block order
    if (!next.unload_pres.valid && !next.unload_wait.valid && !next.commit_valid) begin
      sl = next.older_slot;
      if (next.slot[sl].phase == SlotFree
          || ((next.slot[sl].block[0].committed || !next.slot[sl].block[0].valid)
              && (next.slot[sl].block[1].committed || !next.slot[sl].block[1].valid))) begin
        sl = !sl;
      end
      if (next.slot[sl].phase == SlotDecoded && next.job[next.slot[sl].block[0].job].phase == JobRun) begin
        h = next.slot[sl].block[0].committed ? 1'b1 : 1'b0;
        if (next.slot[sl].block[h].valid && !next.slot[sl].block[h].committed) begin
          next.unload_pres = '{valid: 1'b1, slot: sl, half: h};
        end
      end
    end
  end

endmodule
