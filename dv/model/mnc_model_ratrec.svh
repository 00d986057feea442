class mnc_model_ratrec;

  // circular-buffer position of every rate-matching output index
  static function void positions(mnc_model_blk blk, ref int unsigned pos[$]);
    int unsigned kpos;
    pos.delete();
    if (blk.ncb <= blk.filler || blk.k0 >= blk.ncb) begin
      $error("model: no selectable position (Ncb %0d, F %0d, k0 %0d)", blk.ncb, blk.filler, blk.k0);
      return;
    end
    kpos = blk.k0;
    while (pos.size() < blk.e) begin
      if (!blk.is_filler(kpos)) pos.push_back(kpos);
      kpos = (kpos + 1 == blk.ncb) ? 0 : kpos + 1;
    end
  endfunction

  // rate-matching output index of input value p
  static function int unsigned deinterleave(int unsigned p, int unsigned e, int unsigned qm);
    return (p % qm) * (e / qm) + p / qm;
  endfunction

  // fills blk.slot from the block's E input values and its start region (empty for zeros)
  static function void recover(mnc_model_blk blk, input byte llr[$], input byte start[$]);
    mnc_model_slot slot;
    int unsigned   pos   [$];
    int unsigned   index;
    int            y;
    slot = blk.slot;
    slot.clear();
    slot.zc   = blk.zc;
    slot.circ = new[blk.n];

    // a stored -128, which the codec never writes, is loaded as -127
    for (int unsigned k = 0; k < blk.n; k++) begin
      slot.circ[k] = (k < blk.ncb && k < start.size()) ? byte'(sat(int'(start[k]), ChSat)) : 8'sd0;
    end

    // combining in transmission order
    positions(blk, pos);
    if (pos.size() != blk.e) return;
    for (int unsigned p = 0; p < blk.e; p++) begin
      index = deinterleave(p, blk.e, blk.qm);
      y = sat(int'(llr[p]), LlrSat);
      slot.circ[pos[index]] = byte'(sat(int'(slot.circ[pos[index]]) + y, ChSat));
    end

    for (int unsigned k = 0; k < blk.n; k++) begin
      if (blk.is_filler(k)) slot.circ[k] = byte'(ChSat);
    end

    for (int unsigned k = 0; k < blk.n; k++) begin
      slot.ch[k/blk.zc+2][k%blk.zc] = slot.circ[k];
    end
  endfunction

endclass
