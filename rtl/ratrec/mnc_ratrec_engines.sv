module mnc_ratrec_engines
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  parameter type entry_t = logic,
  localparam int unsigned ChW = Cfg.ChWidth,
  localparam int unsigned NumStreams = 8,
  localparam int unsigned MaxVals = AxiDataWidth / 8,
  localparam int unsigned ByteCntWidth = $clog2(MaxVals + 1),
  localparam int unsigned KeyWidth = EWidth + 4
) (
  input  logic                                                clk_i,
  input  logic                                                rst_ni,
  input  logic                                                flush_i,
  input  logic   [   ZcWidth-1:0]                             zc_i,
  input  logic                                                dual_i,
  input  logic                                                half_i,
  input  logic                                                skip_en_i,
  input  logic   [  NcbWidth-1:0]                             kf_i,
  input  logic   [  NcbWidth-1:0]                             len_i,
  input  logic   [  ColWidth-1:0]                             kb_col_i,
  input  logic   [    EWidth-1:0]                             eq_i,
  input  logic   [NumStreams-1:0]                             init_i,
  input  logic   [NumStreams-1:0]                             active_i,
  input  logic   [  NcbWidth-1:0]                             v_i,
  input  logic   [  NcbWidth-1:0]                             k_i,
  output logic                                                ready_o,
  input  logic                                                load_i,
  input  logic   [NumStreams-1:0][     MaxVals-1:0][  ChW:0] vals_i,
  input  logic   [NumStreams-1:0][ByteCntWidth-1:0]          cnt_i,
  input  logic                                                grant_en_i,
  output logic                                                grant_valid_o,
  input  logic                                                grant_ready_i,
  output entry_t                                              grant_o,
  output logic                                                grant_par_o,
  output logic                                                done_o,
  output logic                                                err_o
);

  // most values a stream can take from one beat, over the Qm that have it
  function automatic int unsigned stream_vals(int unsigned s);
    if (s == 0) return 16;
    if (s == 1) return 8;
    if (s < 4) return 4;
    if (s < 6) return 3;
    return 2;
  endfunction

  logic   [NumStreams-1:0]               ready;
  logic   [NumStreams-1:0]               head_valid;
  entry_t [NumStreams-1:0]               head;
  logic   [NumStreams-1:0]               head_par;
  logic   [NumStreams-1:0]               pop;
  logic   [NumStreams-1:0][KeyWidth-1:0] frontier;
  logic   [NumStreams-1:0]               frontier_valid;
  logic   [NumStreams-1:0]               done;
  logic   [NumStreams-1:0]               err;

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    localparam int unsigned NumVals = stream_vals(s);
    localparam int unsigned CntWidth = $clog2(NumVals + 1);

    mnc_ratrec_stream #(
      .Cfg     (Cfg),
      .StreamId(s),
      .NumVals (NumVals),
      .entry_t (entry_t)
    ) u_stream (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .zc_i            (zc_i),
      .dual_i          (dual_i),
      .half_i          (half_i),
      .skip_en_i       (skip_en_i),
      .kf_i            (kf_i),
      .len_i           (len_i),
      .kb_col_i        (kb_col_i),
      .eq_i            (eq_i),
      .init_i          (init_i[s]),
      .active_i        (active_i[s]),
      .v_i             (v_i),
      .k_i             (k_i),
      .ready_o         (ready[s]),
      .load_i          (load_i),
      .vals_i          (vals_i[s][NumVals-1:0]),
      .cnt_i           (CntWidth'(cnt_i[s])),
      .head_valid_o    (head_valid[s]),
      .head_o          (head[s]),
      .head_par_o      (head_par[s]),
      .pop_i           (pop[s]),
      .frontier_o      (frontier[s]),
      .frontier_valid_o(frontier_valid[s]),
      .done_o          (done[s]),
      .err_o           (err[s])
    );
  end

  assign ready_o = &ready;

  // an error stops the block a cycle late, which does no harm because the block is retried
  logic err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= 1'b0;
    end else begin
      err_q <= |err && !flush_i;
    end
  end

  assign err_o = err_q;

  // the grant follows the block state a cycle late, which the flush at every state change covers
  logic grant_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_en_q <= 1'b0;
    end else begin
      grant_en_q <= grant_en_i;
    end
  end

  // Keys are compared by a tree over their bits. A rippled compare of the whole key after the
  // frontier's adder does not fit the cycle.
  localparam int unsigned TreeLevels = $clog2(KeyWidth);
  localparam int unsigned TreeBits = 1 << TreeLevels;

  function automatic logic key_less(logic [KeyWidth-1:0] a, logic [KeyWidth-1:0] b);
    logic [TreeBits-1:0] x;
    logic [TreeBits-1:0] y;
    logic [TreeBits-1:0] less;
    logic [TreeBits-1:0] same;
    x    = TreeBits'(a);
    y    = TreeBits'(b);
    less = ~x & y;
    same = ~(x ^ y);
    // each level joins every bit with the one a step above it, and bit 0 ends with the result
    for (int unsigned level = 0; level < TreeLevels; level++) begin
      less = (less >> (1 << level)) | ((same >> (1 << level)) & less);
      same = (same >> (1 << level)) & same;
    end
    return less[0];
  endfunction

  // oldest chunk first, once no stream can still make an older one; every pair of keys is
  // compared at once, because keys of different streams never tie
  logic [NumStreams-1:0][NumStreams-1:0] older;
  logic [NumStreams-1:0][NumStreams-1:0] below;
  logic [NumStreams-1:0]                 best;
  logic [NumStreams-1:0]                 pick_oh;

  always_comb begin
    for (int unsigned i = 0; i < NumStreams; i++) begin
      for (int unsigned j = 0; j < NumStreams; j++) begin
        older[i][j] = i == j || !head_valid[j] || key_less(head[i].key, head[j].key);
        below[i][j] = !frontier_valid[j] || key_less(head[i].key, frontier[j]);
      end
      best[i]    = head_valid[i] && &older[i];
      pick_oh[i] = grant_en_q && best[i] && &below[i];
    end
  end

  // the chosen chunk waits in a register stage, so that the bank ports see no arbitration
  typedef struct packed {
    entry_t entry;
    logic   par;
  } grant_t;

  logic   pick;
  logic   out_room;
  grant_t pick_data;
  grant_t out_data;
  logic   out_valid;
  logic [1:0] out_count;

  assign pick = |pick_oh;


  // the data follow the oldest head alone, so the frontier compare reaches only the write enable
  always_comb begin
    pick_data = '0;
    for (int unsigned s = 0; s < NumStreams; s++) begin
      if (best[s]) begin
        pick_data.entry = pick_data.entry | head[s];
        pick_data.par   = pick_data.par | head_par[s];
      end
    end
  end

  // values and header carry their own parity, so the queue checks no data
  logic grant_unchecked;
  logic unused_check;

  assign unused_check = grant_unchecked;

  mnc_ratrec_fifo #(
    .T        (grant_t),
    .Depth    (2),
    .CheckData(1'b0)
  ) u_grant (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .in_valid_i (pick),
    .in_ready_o (out_room),
    .in_data_i  (pick_data),
    .out_valid_o(out_valid),
    .out_ready_i(grant_ready_i),
    .out_data_o (out_data),
    .out_perr_o (grant_unchecked),
    .count_o    (out_count)
  );

  assign pop = out_room ? pick_oh : '0;

  assign grant_valid_o = out_valid;
  assign grant_o       = out_data.entry;
  assign grant_par_o   = out_data.par;
  assign done_o        = &done && out_count == '0;

endmodule
