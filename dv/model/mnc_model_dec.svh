// layered min-sum decoder in natural column order, one block or a dual-mode pair
class mnc_model_dec;

  // arithmetic: fractional bits of the received values, limits of P and of a message magnitude,
  // and the offset
  int unsigned     frac_bits;
  int              soft_sat;
  int              mag_sat;
  int              msg_offset;

  // soft values and written flags per half
  shortint         v          [2] [  NumColsMax] [ModelZMax];
  bit              written    [2] [  NumColsMax];

  // the values before the newest write of each column, its residue and its layer step
  shortint         before_v   [2] [  NumColsMax] [ModelZMax];
  bit              before_w   [2] [  NumColsMax];
  shortint         residue    [2] [  NumColsMax] [ModelZMax];
  int              writer     [2] [  NumColsMax];

  // check-node records per half, layer and lane
  shortint         rec_n1     [2] [NumLayersMax] [ModelZMax];
  shortint         rec_n2     [2] [NumLayersMax] [ModelZMax];
  byte             rec_idx    [2] [NumLayersMax] [ModelZMax];
  bit              rec_g      [2] [NumLayersMax] [MaxDegree] [ModelZMax];

  // results per half
  bit              hard_half  [2] [           $];
  int unsigned     iters_half [2];
  bit              conv_half  [2];
  int unsigned     fails_half [2] [           $];

  // results of half 0, or of the single block
  bit              hard       [$];
  int unsigned     iters;
  bit              converged;
  bit              active     [$];
  int unsigned     num_active;
  int unsigned     fails      [$];
  int unsigned     core_fails [$];
  bit              flips      [$];
  bit              ext_fails  [$];
  int unsigned     bin_used   [$];

  // timing and read classes of the last decode
  mnc_model_seq    seq;
  int unsigned     stream     [$];
  bit              one_half   [$];
  int unsigned     applied    [2];
  int unsigned     unapplied  [2];

  mnc_model_slot   slots      [2];
  int unsigned     zc;

  function new();
    seq = new();
    set_arith(ModelFracBits, ModelPWidth, ModelMsgMagWidth, ModelMsgOffset);
  endfunction

  // the widths as the configuration struct names them; the stores hold up to 16-bit values
  function void set_arith(int unsigned frac, int unsigned p_width, int unsigned mag_width,
                          int unsigned offset);
    if (frac > 7 || p_width < 2 || p_width > 15 || mag_width < 1 || mag_width > 12) begin
      $error("model: arithmetic out of range (%0d fractional bits, P %0d bits, magnitude %0d bits)",
             frac, p_width, mag_width);
      return;
    end
    frac_bits  = frac;
    soft_sat   = (1 << (p_width - 1)) - 1;
    mag_sat    = (1 << mag_width) - 1;
    msg_offset = int'(offset);
  endfunction

  // largest message magnitude that the α code gives
  function int top_magnitude(int unsigned alpha);
    int top;
    top = ((mag_sat * int'(alpha)) >>> 4) - msg_offset;
    return (top < 0) ? 0 : top;
  endfunction

  // an unwritten column reads its channel value scaled by the fractional bits
  function int read(int unsigned h, int unsigned c, int unsigned pos);
    if (written[h][c]) return int'(v[h][c][pos]);
    return slots[h].value(c, pos) * (1 << frac_bits);
  endfunction

  function int read_before(int unsigned h, int unsigned c, int unsigned pos);
    if (before_w[h][c]) return int'(before_v[h][c][pos]);
    return slots[h].value(c, pos) * (1 << frac_bits);
  endfunction

  // one layer in one half; step numbers the layers of the stream over the whole decode
  function void run_layer(int unsigned h, mnc_model_layer layer, int unsigned l,
                          int unsigned alpha, bit first, int unsigned iteration,
                          int unsigned stream_edge, int step, int unsigned core_cols,
                          inout int unsigned failed, inout bit flipped, inout bit ext_failed);
    int unsigned     d;
    int unsigned     col     [MaxDegree];
    int unsigned     pos     [MaxDegree];
    int unsigned     sh      [MaxDegree];
    bit              stale   [MaxDegree];
    int              r       [MaxDegree];
    int              q       [MaxDegree];
    int              old     [MaxDegree];
    int              extra   [MaxDegree];
    int              mag;
    int              m1;
    int              m2;
    int unsigned     idx;
    bit              s;
    int              n1;
    int              n2;
    int              old_mag;
    int              msg;
    int              top;
    int              value;
    bit              g;
    bit              parity;
    bit              sure;
    mnc_model_read_e kind;

    d = layer.degree();
    if (d > MaxDegree || d < 2) begin
      $error("model: layer %0d has degree %0d", l, d);
      return;
    end

    // a residue read goes ahead of the write by the layer just before, if this half made it
    for (int unsigned e = 0; e < d; e++) begin
      col[e]   = layer.col(e);
      sh[e]    = layer.shift(e, zc);
      kind     = seq.read_kind(iteration, stream_edge + e);
      stale[e] = (kind == ReadResidue) && (writer[h][col[e]] == step - 1);
      if (kind == ReadResidue) begin
        if (stale[e]) applied[h]++;
        else unapplied[h]++;
      end
      if (kind == ReadResidue && slots[1] == null && writer[h][col[e]] != step - 1) begin
        $error("model: residue read of column %0d not written by the layer before", col[e]);
      end
    end

    for (int unsigned j = 0; j < zc; j++) begin
      // minimum search
      m1  = mag_sat + 1;
      m2  = mag_sat + 1;
      idx = 0;
      s   = 1'b0;
      for (int unsigned e = 0; e < d; e++) begin
        pos[e]   = (j + sh[e] >= zc) ? j + sh[e] - zc : j + sh[e];
        r[e]     = stale[e] ? read_before(h, col[e], pos[e]) : read(h, col[e], pos[e]);
        extra[e] = stale[e] ? int'(residue[h][col[e]][pos[e]]) : 0;
        if (first) begin
          old[e] = 0;
        end else begin
          old_mag = (e == int'(rec_idx[h][l][j])) ? int'(rec_n2[h][l][j]) : int'(rec_n1[h][l][j]);
          old[e]  = rec_g[h][l][e][j] ? -old_mag : old_mag;
        end
        q[e] = sat(r[e] - old[e], soft_sat);
        mag  = (q[e] < 0) ? -q[e] : q[e];
        if (mag > mag_sat) mag = mag_sat;
        if (mag < m1) begin
          m2  = m1;
          m1  = mag;
          idx = e;
        end else if (mag < m2) begin
          m2 = mag;
        end
        s ^= sgn(q[e]);
      end

      // normalized and offset
      n1 = ((m1 * int'(alpha)) >>> 4) - msg_offset;
      n2 = ((m2 * int'(alpha)) >>> 4) - msg_offset;
      if (n1 < 0) n1 = 0;
      if (n2 < 0) n2 = 0;

      // write back, the residue sum saturated once
      top    = top_magnitude(alpha);
      parity = 1'b0;
      sure   = 1'b0;
      for (int unsigned e = 0; e < d; e++) begin
        g     = s ^ sgn(q[e]);
        msg   = (e == idx) ? n2 : n1;
        if (col[e] >= core_cols && msg == top) sure = 1'b1;
        msg   = g ? -msg : msg;
        value = sat(q[e] + msg + extra[e], soft_sat);

        // a flip is judged against the value the write replaces, which a residue read never saw,
        // and only on core columns, because an extension-parity column has no other check
        if (col[e] < core_cols && sgn(value) != sgn(read(h, col[e], pos[e]))) flipped = 1'b1;
        before_v[h][col[e]][pos[e]] = v[h][col[e]][pos[e]];
        v[h][col[e]][pos[e]]        = shortint'(value);
        residue[h][col[e]][pos[e]]  = shortint'(msg - old[e]);
        parity ^= sgn(value);
        rec_g[h][l][e][j] = g;
      end
      rec_n1[h][l][j]  = shortint'(n1);
      rec_n2[h][l][j]  = shortint'(n2);
      rec_idx[h][l][j] = byte'(idx);
      if (parity) failed++;
      if (parity && !sure) ext_failed = 1'b1;
    end

    for (int unsigned e = 0; e < d; e++) begin
      before_w[h][col[e]] = written[h][col[e]];
      written[h][col[e]]  = 1'b1;
      writer[h][col[e]]   = step;
    end
  endfunction

  // one block
  function void decode(mnc_model_sched sched, mnc_model_slot source, bit bg, int unsigned lifting,
                       mnc_ctrl_t ctrl, int unsigned max_iter, bit early_term);
    decode_pair(sched, source, null, bg, lifting, ctrl, max_iter, early_term);
  endfunction

  // a dual-mode pair when upper is given, on the stream of the layers active in either half
  function void decode_pair(mnc_model_sched sched, mnc_model_slot lower, mnc_model_slot upper,
                            bit bg, int unsigned lifting, mnc_ctrl_t ctrl, int unsigned max_iter,
                            bit early_term);
    bit             col_active   [NumColsMax];
    bit             layer_on     [2] [$];
    int unsigned    halves;
    int unsigned    count        [2];
    longint         total        [2];
    int unsigned    bin          [2];
    int unsigned    failed       [2];
    int unsigned    core_failed  [2];
    bit             core_flipped [2];
    bit             ext_failed   [2];
    bit             ext_flipped  [2];
    bit             ext_clean    [2];
    bit             running      [2];
    int unsigned    core_cols;
    int unsigned    layer_failed;
    bit             layer_flipped;
    bit             layer_ext_failed;
    int             core_end;
    int unsigned    stream_edge;
    int             step;
    int unsigned    l;
    bit             conv;
    mnc_model_layer layer;

    slots[0] = lower;
    slots[1] = upper;
    halves   = (upper != null) ? 2 : 1;
    zc       = lifting;
    hard.delete();
    active.delete();
    fails.delete();
    core_fails.delete();
    flips.delete();
    ext_fails.delete();
    bin_used.delete();
    stream.delete();
    one_half.delete();
    applied   = '{default: 0};
    unapplied = '{default: 0};
    iters     = 0;
    converged = 1'b0;
    for (int unsigned h = 0; h < 2; h++) begin
      hard_half[h].delete();
      fails_half[h].delete();
      iters_half[h] = 0;
      conv_half[h]  = 1'b0;
      running[h]    = (h < halves);
      ext_clean[h]  = 1'b0;
      for (int unsigned c = 0; c < NumColsMax; c++) begin
        written[h][c]  = 1'b0;
        before_w[h][c] = 1'b0;
        writer[h][c]   = -1;
      end
    end

    if (max_iter == 0 || zc == 0 || zc > ModelZMax || sched.num_layers(bg) == 0 ||
        (halves == 2 && 2 * zc > ModelZMax)) begin
      $error("model: cannot decode (max_iter %0d, zc %0d, %0d layers, %0d halves)", max_iter, zc,
             sched.num_layers(bg), halves);
      return;
    end

    // active layers of each half and the stream of the pair
    for (int unsigned h = 0; h < halves; h++) begin
      slots[h].activity(col_active);
      count[h] = 0;
      for (int unsigned i = 0; i < sched.num_layers(bg); i++) begin
        layer_on[h].push_back(sched.layer_active(bg, i, col_active));
        if (layer_on[h][i]) count[h]++;
      end
      total[h] = longint'(count[h]) * longint'(zc);
      bin[h]   = 3;
    end
    for (int unsigned i = 0; i < sched.num_layers(bg); i++) begin
      active.push_back(layer_on[0][i]);
      if (layer_on[0][i] || (halves == 2 && layer_on[1][i])) begin
        stream.push_back(i);
        one_half.push_back(halves == 2 && layer_on[0][i] != layer_on[1][i]);
      end
    end
    num_active = count[0];
    seq.plan(sched, bg, stream, one_half, max_iter);

    // the core layers lead the stream, and convergence is decided after the last of them and
    // at the end of the iteration
    core_cols = bg_info_cols(bg) + 4;
    core_end  = -1;
    foreach (stream[i]) begin
      if (sched.layers[bg][stream[i]].ext_col != NoExtCol) break;
      core_end = i;
    end

    step = 0;
    for (int unsigned t = 1; t <= max_iter && (running[0] || running[1]); t++) begin
      for (int unsigned h = 0; h < halves; h++) begin
        failed[h]       = 0;
        core_failed[h]  = 0;
        core_flipped[h] = 1'b0;
        ext_failed[h]   = 1'b0;
        ext_flipped[h]  = 1'b0;
        if (h == 0) bin_used.push_back(bin[0]);
      end
      stream_edge = 0;
      foreach (stream[i]) begin
        l     = stream[i];
        layer = sched.layers[bg][l];
        for (int unsigned h = 0; h < halves; h++) begin
          if (!running[h] || !layer_on[h][l]) continue;
          layer_failed     = 0;
          layer_flipped    = 1'b0;
          layer_ext_failed = 1'b0;
          run_layer(h, layer, l, int'(ctrl.alpha[layer.deg_class][bin[h]]), t == 1, t - 1,
                    stream_edge, step, core_cols, layer_failed, layer_flipped, layer_ext_failed);
          failed[h] += layer_failed;
          if (layer.ext_col == NoExtCol) begin
            core_failed[h] += layer_failed;
            core_flipped[h] |= layer_flipped;
          end else begin
            ext_failed[h] |= layer_ext_failed;
            ext_flipped[h] |= layer_flipped;
          end
        end
        stream_edge += layer.degree();
        step++;

        // core decision, before the extension layers of the iteration, on the extension layers
        // of the iteration before and the core layers of this one
        if (i == core_end) begin
          for (int unsigned h = 0; h < halves; h++) begin
            if (!running[h]) continue;
            conv          = (core_failed[h] == 0) && !core_flipped[h] && ext_clean[h];
            conv_half[h]  = conv;
            iters_half[h] = t;
            if (h == 0) begin
              core_fails.push_back(core_failed[0]);
              flips.push_back(core_flipped[0]);
            end
            if (conv && (early_term || t == max_iter)) begin
              running[h] = 1'b0;
              fails_half[h].push_back(failed[h]);
            end
          end
        end
      end

      // end decision on the whole iteration, the bin from all active layers, the stop at the
      // iteration limit
      for (int unsigned h = 0; h < halves; h++) begin
        if (!running[h]) continue;
        fails_half[h].push_back(failed[h]);
        if (h == 0) ext_fails.push_back(ext_failed[0]);
        conv = (core_failed[h] == 0) && !core_flipped[h] && !ext_failed[h] && !ext_flipped[h];
        conv_half[h] = conv;
        ext_clean[h] = !ext_failed[h] && !ext_flipped[h];
        if (t == max_iter || (conv && early_term)) begin
          running[h] = 1'b0;
          continue;
        end
        bin[h] = 0;
        for (int b = 0; b < 3; b++) begin
          if (256 * longint'(failed[h]) >= longint'(ctrl.thresh[b]) * total[h]) bin[h]++;
        end
      end
    end

    // hard decisions
    for (int unsigned h = 0; h < halves; h++) begin
      for (int unsigned k = 0; k < bg_info_cols(bg) * zc; k++) begin
        hard_half[h].push_back(sgn(read(h, k / zc, k % zc)));
      end
    end
    hard      = hard_half[0];
    iters     = iters_half[0];
    converged = conv_half[0];
    fails     = fails_half[0];
  endfunction

endclass
