// layered min-sum decoder in natural column order
class mnc_model_dec;

  // soft values and written flags
  byte           v          [  NumColsMax] [ModelZMax];
  bit            written    [  NumColsMax];

  // check-node records per layer and lane
  byte           rec_n1     [NumLayersMax] [ModelZMax];
  byte           rec_n2     [NumLayersMax] [ModelZMax];
  byte           rec_idx    [NumLayersMax] [ModelZMax];
  bit            rec_g      [NumLayersMax] [MaxDegree] [ModelZMax];

  // results
  bit            hard       [           $];
  int unsigned   iters;
  bit            converged;
  bit            active     [           $];
  int unsigned   num_active;
  int unsigned   fails      [           $];
  int unsigned   core_fails [           $];
  bit            flips      [           $];
  int unsigned   bin_used   [           $];

  mnc_model_slot slot;
  int unsigned   zc;

  function int read(int unsigned c, int unsigned pos);
    if (written[c]) return int'(v[c][pos]);
    return slot.value(c, pos);
  endfunction

  function void run_layer(mnc_model_layer layer, int unsigned l, int unsigned alpha, bit first,
                          inout int unsigned failed, inout bit flipped);
    int unsigned d;
    int unsigned col     [MaxDegree];
    int unsigned pos     [MaxDegree];
    int unsigned sh      [MaxDegree];
    int          r       [MaxDegree];
    int          q       [MaxDegree];
    int          mag;
    int          m1;
    int          m2;
    int unsigned idx;
    bit          s;
    int          n1;
    int          n2;
    int          old_mag;
    int          msg;
    int          value;
    bit          g;
    bit          parity;

    d = layer.degree();
    if (d > MaxDegree || d < 2) begin
      $error("model: layer %0d has degree %0d", l, d);
      return;
    end
    for (int unsigned e = 0; e < d; e++) begin
      col[e] = layer.col(e);
      sh[e]  = layer.shift(e, zc);
    end

    for (int unsigned j = 0; j < zc; j++) begin
      // minimum search
      m1  = MagSat + 1;
      m2  = MagSat + 1;
      idx = 0;
      s   = 1'b0;
      for (int unsigned e = 0; e < d; e++) begin
        pos[e] = (j + sh[e] >= zc) ? j + sh[e] - zc : j + sh[e];
        r[e]   = read(col[e], pos[e]);
        if (first) begin
          msg = 0;
        end else begin
          old_mag = (e == int'(rec_idx[l][j])) ? int'(rec_n2[l][j]) : int'(rec_n1[l][j]);
          msg     = rec_g[l][e][j] ? -old_mag : old_mag;
        end
        q[e] = sat(r[e] - msg, SoftSat);
        mag  = (q[e] < 0) ? -q[e] : q[e];
        if (mag > MagSat) mag = MagSat;
        if (mag < m1) begin
          m2  = m1;
          m1  = mag;
          idx = e;
        end else if (mag < m2) begin
          m2 = mag;
        end
        s ^= sgn(q[e]);
      end

      // normalization
      n1 = (m1 * int'(alpha) + 8) >>> 4;
      n2 = (m2 * int'(alpha) + 8) >>> 4;

      // write back
      parity = 1'b0;
      for (int unsigned e = 0; e < d; e++) begin
        g                 = s ^ sgn(q[e]);
        msg               = (e == idx) ? n2 : n1;
        msg               = g ? -msg : msg;
        value             = sat(q[e] + msg, SoftSat);
        v[col[e]][pos[e]] = byte'(value);
        parity ^= sgn(value);
        if (sgn(value) != sgn(r[e])) flipped = 1'b1;
        rec_g[l][e][j] = g;
      end
      rec_n1[l][j]  = byte'(n1);
      rec_n2[l][j]  = byte'(n2);
      rec_idx[l][j] = byte'(idx);
      if (parity) failed++;
    end

    for (int unsigned e = 0; e < d; e++) written[col[e]] = 1'b1;
  endfunction

  function void decode(mnc_model_sched sched, mnc_model_slot source, bit bg, int unsigned lifting,
                       mnc_ctrl_t ctrl, int unsigned max_iter, bit early_term);
    bit             col_active   [NumColsMax];
    int unsigned    bin;
    int unsigned    failed;
    int unsigned    core_failed;
    int unsigned    layer_failed;
    bit             flipped;
    bit             conv;
    longint         total;
    mnc_model_layer layer;

    slot = source;
    zc   = lifting;
    hard.delete();
    active.delete();
    fails.delete();
    core_fails.delete();
    flips.delete();
    bin_used.delete();
    iters     = 0;
    converged = 1'b0;
    foreach (written[c]) written[c] = 1'b0;
    foreach (v[c, j]) v[c][j] = 0;

    if (max_iter == 0 || zc == 0 || zc > ModelZMax || sched.num_layers(bg) == 0) begin
      $error("model: cannot decode (max_iter %0d, zc %0d, %0d layers)", max_iter, zc,
             sched.num_layers(bg));
      return;
    end

    // active layers
    slot.activity(col_active);
    num_active = 0;
    for (int unsigned l = 0; l < sched.num_layers(bg); l++) begin
      active.push_back(sched.layer_active(bg, l, col_active));
      if (active[l]) num_active++;
    end
    total = longint'(num_active) * longint'(zc);

    bin   = 3;
    for (int unsigned t = 1; t <= max_iter; t++) begin
      failed      = 0;
      core_failed = 0;
      flipped     = 1'b0;
      bin_used.push_back(bin);
      for (int unsigned l = 0; l < sched.num_layers(bg); l++) begin
        if (!active[l]) continue;
        layer        = sched.layers[bg][l];
        layer_failed = 0;
        run_layer(layer, l, int'(ctrl.alpha[layer.deg_class][bin]), t == 1, layer_failed, flipped);
        failed += layer_failed;
        if (layer.ext_col == NoExtCol) core_failed += layer_failed;
      end

      // convergence on the core layers, the bin on all active ones
      conv = (core_failed == 0) && !flipped;
      fails.push_back(failed);
      core_fails.push_back(core_failed);
      flips.push_back(flipped);
      iters     = t;
      converged = conv;
      if (conv && early_term) break;

      // bin of the next iteration
      bin = 0;
      for (int b = 0; b < 3; b++) begin
        if (256 * longint'(failed) >= longint'(ctrl.thresh[b]) * total) bin++;
      end
    end

    // hard decisions
    for (int unsigned k = 0; k < bg_info_cols(bg) * zc; k++) begin
      hard.push_back(sgn(read(k / zc, k % zc)));
    end
  endfunction

endclass
