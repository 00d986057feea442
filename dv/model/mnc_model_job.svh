// everything one decode job produces
class mnc_model_job;

  mnc_desc_t      desc;
  mnc_ctrl_t      ctrl;
  mnc_model_sched sched;
  mnc_model_dec   dec;
  int unsigned    zmax;

  // results
  mnc_model_blk   blks          [$];
  bit             out_bits      [$];
  byte unsigned   out_bytes     [$];
  bit             tb_crc_ok;
  mnc_model_mem_t harq_out;
  mnc_record_t    record;
  int unsigned    missing_bytes;

  function new(int unsigned build_zmax = ModelZMax);
    dec  = new();
    zmax = build_zmax;
  endfunction

  static function longint unsigned addr_of(logic [7:0] hi, logic [31:0] lo);
    return {24'd0, hi, lo};
  endfunction

  function byte unsigned fetch(ref mnc_model_mem_t mem, input longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    missing_bytes++;
    return 8'd0;
  endfunction

  // loads block r from memory into its slot
  function void load(ref mnc_model_mem_t mem, input mnc_model_blk blk,
                     input longint unsigned llr_addr);
    byte             llr       [$];
    byte             start     [$];
    longint unsigned harq_addr;
    blk.llr_addr = llr_addr;
    for (int unsigned p = 0; p < blk.e; p++)
    llr.push_back(byte'(fetch(mem, llr_addr + longint'(p))));
    if (blk.harq_combine) begin
      harq_addr = addr_of(desc.harq_addr_hi, desc.harq_addr_lo) +
          longint'(blk.cb) * harq_stride(blk.ncb);
      for (int unsigned k = 0; k < blk.ncb; k++)
      start.push_back(byte'(fetch(mem, harq_addr + longint'(k))));
    end
    mnc_model_ratrec::recover(blk, llr, start);
  endfunction

  function void decode(mnc_model_blk blk);
    dec.decode(sched, blk.slot, blk.bg, blk.zc, ctrl, blk.max_iter, blk.early_term);
    blk.hard      = dec.hard;
    blk.iters     = dec.iters;
    blk.converged = dec.converged;
    blk.fails     = dec.fails;
    blk.crc_ok    = mnc_model_crc::check(blk.hard, 0, blk.kprime, blk.crc_kind());
  endfunction

  // two consecutive blocks in one slot, lower in half 0
  function void decode_pair(mnc_model_blk lower, mnc_model_blk upper);
    mnc_model_blk pair[2];
    pair = '{lower, upper};
    dec.decode_pair(sched, lower.slot, upper.slot, lower.bg, lower.zc, ctrl, lower.max_iter,
                    lower.early_term);
    for (int unsigned h = 0; h < 2; h++) begin
      pair[h].hard      = dec.hard_half[h];
      pair[h].iters     = dec.iters_half[h];
      pair[h].converged = dec.conv_half[h];
      pair[h].fails     = dec.fails_half[h];
      pair[h].crc_ok    = mnc_model_crc::check(pair[h].hard, 0, pair[h].kprime,
                                               pair[h].crc_kind());
    end
  endfunction

  // job control pairs blocks when dual mode was enabled at dispatch, the job allows it and two
  // blocks fit side by side on the lanes of the build
  function bit pairs_blocks();
    return ctrl.dual_en && desc.dual_allowed && int'(desc.zc) <= int'(zmax) / 2;
  endfunction

  function void run(mnc_desc_t job_desc, mnc_ctrl_t job_ctrl, mnc_model_sched job_sched,
                    ref mnc_model_mem_t mem);
    mnc_model_blk    blk;
    longint unsigned llr_addr;
    longint unsigned harq_addr;
    int unsigned     keep;
    int unsigned     num_cb;
    int unsigned     next;
    int unsigned     retries;
    int unsigned     max_used;
    int unsigned     total;
    int unsigned     crc_fail;
    int unsigned     unconverged;
    int              first_fail;
    byte unsigned    packed_byte;

    desc  = job_desc;
    ctrl  = job_ctrl;
    sched = job_sched;
    blks.delete();
    out_bits.delete();
    out_bytes.delete();
    harq_out.delete();
    missing_bytes = 0;
    num_cb        = int'(desc.num_cb);

    // blocks in order
    llr_addr      = addr_of(desc.in_addr_hi, desc.in_addr_lo);
    for (int unsigned r = 0; r < num_cb; r++) begin
      blk = new();
      blk.from_desc(desc, r);
      load(mem, blk, llr_addr);
      llr_addr += longint'(blk.e);
      blks.push_back(blk);
    end
    // a slot holding a converged block that fails its CRC is decoded once more, which gives the
    // same result and counts one retry
    next    = 0;
    retries = 0;
    while (next < num_cb) begin
      if (pairs_blocks() && next + 1 < num_cb) begin
        decode_pair(blks[next], blks[next+1]);
        if ((blks[next].converged && !blks[next].crc_ok) ||
            (blks[next+1].converged && !blks[next+1].crc_ok)) begin
          $display("model: tag %h pair of cb %0d converged with a failing CRC, decoded again",
                   desc.tag, next);
          retries++;
        end
        next += 2;
      end else begin
        decode(blks[next]);
        if (blks[next].converged && !blks[next].crc_ok) begin
          $display("model: tag %h cb %0d converged with a failing CRC, decoded again", desc.tag,
                   next);
          retries++;
        end
        next++;
      end
    end

    for (int unsigned r = 0; r < num_cb; r++) begin
      blk = blks[r];

      if (desc.harq_store) begin
        harq_addr = addr_of(desc.harq_addr_hi, desc.harq_addr_lo) +
            longint'(r) * harq_stride(blk.ncb);
        for (int unsigned k = 0; k < blk.ncb; k++)
        harq_out[harq_addr+longint'(k)] = byte'(blk.slot.circ[k]);
      end

      keep = (num_cb > 1) ? blk.kprime - 24 : blk.kprime;
      for (int unsigned b = 0; b < keep; b++) out_bits.push_back(blk.hard[b]);
    end
    if (missing_bytes != 0) begin
      $warning("model: %0d input bytes were not in memory and read as zero", missing_bytes);
    end

    // transport block check
    if (num_cb > 1) tb_crc_ok = mnc_model_crc::check(out_bits, 0, out_bits.size(), CrcKind24A);
    else tb_crc_ok = (num_cb == 1) ? blks[0].crc_ok : 1'b0;

    // output stream, bit b in bit b mod 8 of byte b / 8
    packed_byte = 0;
    foreach (out_bits[b]) begin
      packed_byte[b%8] = out_bits[b];
      if (b % 8 == 7 || b == out_bits.size() - 1) begin
        out_bytes.push_back(packed_byte);
        packed_byte = 0;
      end
    end

    // completion record
    max_used    = 0;
    total       = 0;
    crc_fail    = 0;
    unconverged = 0;
    first_fail  = -1;
    foreach (blks[r]) begin
      if (blks[r].iters > max_used) max_used = blks[r].iters;
      total += blks[r].iters;
      if (!blks[r].crc_ok) crc_fail++;
      if (!blks[r].converged) unconverged++;
      if ((!blks[r].crc_ok || !blks[r].converged) && first_fail < 0) first_fail = r;
    end
    record = '0;
    record.tag = desc.tag;
    record.op = desc.op;
    record.status = (crc_fail == 0 && unconverged == 0 && tb_crc_ok) ? StatusOk : StatusFail;
    record.tb_crc_ok = tb_crc_ok;
    record.max_iter_used = (max_used > 255) ? 8'hff : 8'(max_used);
    record.total_iter = (total > 65535) ? 16'hffff : 16'(total);
    record.cb_crc_fail = (crc_fail > 255) ? 8'hff : CbWidth'(crc_fail);
    record.unconverged = (unconverged > 255) ? 8'hff : CbWidth'(unconverged);
    record.first_fail_cb = (first_fail < 0) ? CbNone : CbWidth'(first_fail);
    record.harq_incomplete = CbNone;
    record.retries = (retries > 255) ? 8'hff : 8'(retries);
  endfunction

  // results as text lines, one per block and one for the job
  function void print();
    foreach (blks[r]) begin
      $display("model: cb %0d iters %0d converged %0d crc_ok %0d", r, blks[r].iters,
               blks[r].converged, blks[r].crc_ok);
    end
    $display("model: status %s tb_crc_ok %0d max_iter %0d total_iter %0d cb_crc_fail %0d",
             record.status.name(), tb_crc_ok, record.max_iter_used, record.total_iter,
             record.cb_crc_fail);
  endfunction

endclass
