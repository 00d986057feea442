// cycle model of the layer sequencer: issue cycle and read class of every edge of a stream
class mnc_model_seq;

  // per iteration and stream edge, iteration-major
  mnc_model_read_e kind        [$];
  bit              stalled     [$];
  bit              from_write  [$];
  bit              held_column [$];
  bit              held_last   [$];
  bit              held_split  [$];
  int unsigned     edges;

  // per iteration
  int unsigned     num_fresh   [$];
  int unsigned     num_forward [$];
  int unsigned     num_residue [$];
  int unsigned     num_stalled [$];
  longint          cycles      [$];

  // split: the newest write's layer is active in one half only of a dual-mode stream, so the
  // other half would read the P RAM in the cycle of the write
  static function mnc_model_read_e classify(longint t, int unsigned k, bit last_edge,
                                            longint newest, longint previous, bit split);
    if (previous > t) return ReadStall;
    if (newest <= t) return ReadFresh;
    if (newest == t + 1 && split) return ReadStall;
    if (newest <= t + 2) return ReadForward;
    if (!last_edge || t >= newest - longint'(k)) return ReadResidue;
    return ReadStall;
  endfunction

  // edges at the head in every cycle, the first issued at cycle 0, no landing recorded as -1;
  // the iteration rule also holds the layer after the last core layer
  function void plan(mnc_model_sched sched, bit bg, const ref int unsigned stream[$],
                     const ref bit one_half[$], input int unsigned iterations);
    longint          newest        [NumColsMax];
    bit              split         [NumColsMax];
    longint          previous        [NumColsMax];
    longint          issue;
    longint          t;
    longint          need;
    longint          start;
    longint          prev_last;
    int unsigned     prev_degree;
    bit              prev_ends;
    bit              held;
    bit              by_column;
    bit              by_last;
    bit              by_split;
    int              core_end;
    int unsigned     d;
    int unsigned     c;
    mnc_model_layer  layer;
    mnc_model_read_e read_kind;

    kind.delete();
    stalled.delete();
    from_write.delete();
    held_column.delete();
    held_last.delete();
    held_split.delete();
    num_fresh.delete();
    num_forward.delete();
    num_residue.delete();
    num_stalled.delete();
    cycles.delete();
    edges = 0;
    foreach (stream[i]) edges += sched.layers[bg][stream[i]].degree();
    foreach (newest[i]) newest[i] = -1;
    foreach (previous[i]) previous[i] = -1;
    foreach (split[i]) split[i] = 1'b0;
    core_end = -1;
    foreach (stream[i]) begin
      if (sched.layers[bg][stream[i]].ext_col != NoExtCol) break;
      core_end = i;
    end
    issue       = -1;
    start       = 0;
    prev_last   = -1;
    prev_degree = 0;
    prev_ends   = 1'b0;

    for (int unsigned it = 0; it < iterations; it++) begin
      num_fresh.push_back(0);
      num_forward.push_back(0);
      num_residue.push_back(0);
      num_stalled.push_back(0);
      foreach (stream[i]) begin
        layer = sched.layers[bg][stream[i]];
        d     = layer.degree();
        need  = (prev_last < 0) ? 0 : prev_last + longint'(prev_degree) + (prev_ends ? 2 : 0);
        for (int unsigned k = 0; k < d; k++) begin
          c    = layer.col(k);
          t    = issue + 1;
          held = 1'b0;
          by_column = 1'b0;
          by_last = 1'b0;
          by_split = 1'b0;
          forever begin
            read_kind = classify(t, k, k == d - 1, newest[c], previous[c], split[c]);
            if (read_kind == ReadStall) begin
              held = 1'b1;
              if (previous[c] > t) by_column = 1'b1;
              else if (newest[c] == t + 1) by_split = 1'b1;
              else by_last = 1'b1;
            end else if (!(k == d - 1 && t < need)) begin
              break;
            end
            t++;
          end
          if (read_kind == ReadResidue && newest[c] - longint'(k) > need) begin
            need = newest[c] - longint'(k);
          end
          issue = t;
          kind.push_back(read_kind);
          stalled.push_back(held);
          from_write.push_back(read_kind == ReadForward && newest[c] == t + 2);
          held_column.push_back(by_column);
          held_last.push_back(by_last);
          held_split.push_back(by_split);
          case (read_kind)
            ReadFresh:   num_fresh[it]++;
            ReadForward: num_forward[it]++;
            default:     num_residue[it]++;
          endcase
          if (held) num_stalled[it]++;
        end

        // landing cycles of the layer's writes
        for (int unsigned k = 0; k < d; k++) begin
          c         = layer.col(k);
          previous[c] = newest[c];
          newest[c] = issue + 4 + longint'(k);
          split[c]  = one_half[i];
        end
        prev_last   = issue;
        prev_degree = d;
        prev_ends   = (i == stream.size() - 1) || (i == core_end);
      end
      cycles.push_back(issue - start);
      start = issue;
    end
  endfunction

  function mnc_model_read_e read_kind(int unsigned iteration, int unsigned index);
    return kind[iteration*edges+index];
  endfunction

endclass
