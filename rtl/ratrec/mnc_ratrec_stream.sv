module mnc_ratrec_stream
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  parameter int unsigned StreamId = 0,
  parameter int unsigned NumVals = 16,
  parameter type entry_t = logic,
  localparam int unsigned ValW = Cfg.ChWidth + 1,
  localparam int unsigned ChunkLanes = 32,
  localparam int unsigned OffWidth = $clog2(ChunkLanes),
  localparam int unsigned RunWidth = OffWidth + 1,
  localparam int unsigned HalfLanes = Cfg.ZMax / 2,
  localparam int unsigned HalfBanks = (HalfLanes + ChunkLanes - 1) / ChunkLanes,
  localparam int unsigned BankWidth = $clog2(2 * HalfBanks),
  localparam int unsigned KeyWidth = EWidth + 4,
  localparam int unsigned CntWidth = $clog2(NumVals + 1)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            flush_i,
  input  logic   [ ZcWidth-1:0]           zc_i,
  input  logic                            dual_i,
  input  logic                            half_i,
  input  logic                            skip_en_i,
  input  logic   [NcbWidth-1:0]           kf_i,
  input  logic   [NcbWidth-1:0]           len_i,
  input  logic   [ColWidth-1:0]           kb_col_i,
  input  logic   [  EWidth-1:0]           eq_i,
  input  logic                            init_i,
  input  logic                            active_i,
  input  logic   [NcbWidth-1:0]           v_i,
  input  logic   [NcbWidth-1:0]           k_i,
  output logic                            ready_o,
  input  logic                            load_i,
  input  logic   [ NumVals-1:0][ValW-1:0] vals_i,
  input  logic   [CntWidth-1:0]           cnt_i,
  output logic                            head_valid_o,
  output entry_t                          head_o,
  output logic                            head_par_o,
  input  logic                            pop_i,
  output logic   [KeyWidth-1:0]           frontier_o,
  output logic                            frontier_valid_o,
  output logic                            done_o,
  output logic                            err_o
);

  localparam int unsigned BeatDepth = 2;
  localparam int unsigned LowWidth = 8;
  localparam int unsigned UpWidth = EWidth - LowWidth;

  // the wide streams can finish two chunks in a cycle, and a chunk holds its place for two
  localparam int unsigned PendDepth = (NumVals >= 8) ? 3 : 2;
  localparam int unsigned PendWidth = 2;

  typedef struct packed {
    logic [RunWidth-1:0]  len;
    logic [ColWidth-1:0]  col;
    logic [BankWidth-1:0] bank;
    logic [OffWidth-1:0]  off;
  } run_t;

  typedef struct packed {
    logic [NumVals-1:0][ValW-1:0] vals;
    logic [CntWidth-1:0]          cnt;
    logic [1:0][CntWidth-1:0]     cnt_copy;
  } beat_t;

  typedef enum logic [1:0] {
    StIdle = 2'b01,
    StRun  = 2'b10
  } state_e;

  state_e                            state_q;
  logic                              active_q;
  logic   [    EWidth-1:0]           m_q;
  logic   [  CntWidth-1:0]           taken_q;
  logic   [    EWidth-1:0]           m_now;
  logic   [   UpWidth-1:0]           m_up_q;
  logic   [  RunWidth-1:0]           used_q;
  logic   [ChunkLanes-1:0]           acc_mask_q;
  logic   [ChunkLanes-1:0][ValW-1:0] acc_data_q;
  logic   [   NumVals-1:0][ValW-1:0] vals_q;
  logic   [  CntWidth-1:0]           cnt_q;
  entry_t [ PendDepth-1:0]           pend_q;
  logic   [ PendWidth-1:0]           pcount_q;
  logic   [ PendWidth-1:0]           free_q;

  // runs of the buffer walk
  logic       [2:0] run_valid;
  run_t       [2:0] runs;
  logic       [1:0] advance;
  logic             run_ready;
  logic             run_err;

  mnc_ratrec_run #(
    .Cfg  (Cfg),
    .run_t(run_t)
  ) u_run (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .zc_i       (zc_i),
    .dual_i     (dual_i),
    .half_i     (half_i),
    .skip_en_i  (skip_en_i),
    .kf_i       (kf_i),
    .len_i      (len_i),
    .kb_col_i   (kb_col_i),
    .init_i     (init_i && active_i),
    .v_i        (v_i),
    .k_i        (k_i),
    .ready_o    (run_ready),
    .run_valid_o(run_valid),
    .run_o      (runs),
    .advance_i  (advance),
    .err_o      (run_err)
  );

  // beat queue ahead of the value register
  logic  beat_valid;
  logic  beat_ready;
  logic  beat_pop;
  beat_t beat_in;
  beat_t beat_head;
  logic  beat_in_ready;
  logic [$clog2(BeatDepth+1)-1:0] beat_count;

  assign beat_in.vals = vals_i;
  assign beat_in.cnt      = cnt_i;
  assign beat_in.cnt_copy = {2{cnt_i}};


  // the values carry their own parity and the count is voted, so the queue checks no data
  logic [CntWidth-1:0] head_cnt;
  logic                beat_unchecked;

  assign head_cnt = (beat_head.cnt & beat_head.cnt_copy[0]) |
                    (beat_head.cnt & beat_head.cnt_copy[1]) |
                    (beat_head.cnt_copy[0] & beat_head.cnt_copy[1]);

  mnc_ratrec_fifo #(
    .T        (beat_t),
    .Depth    (BeatDepth),
    .CheckData(1'b0)
  ) u_beats (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .in_valid_i (load_i && active_q),
    .in_ready_o (beat_in_ready),
    .in_data_i  (beat_in),
    .out_valid_o(beat_valid),
    .out_ready_i(beat_pop),
    .out_data_o (beat_head),
    .out_perr_o (beat_unchecked),
    .count_o    (beat_count)
  );

  assign beat_ready = beat_in_ready;

  // consumption
  logic [         1:0] free;
  logic                pop;
  logic                running;
  logic                finished;
  logic                comp_a;
  logic                comp_b;
  logic [RunWidth-1:0] rem_a;
  logic [OffWidth-1:0] off_a;
  logic [RunWidth-1:0] n_b;
  logic [RunWidth-1:0] n_c;
  logic [CntWidth-1:0] consumed;
  logic                push_final;

  // a granted chunk leaves the queue in the next cycle, and meanwhile the one behind it is the
  // head, which keeps the arbiter's choice out of the queue's own path
  logic pop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q <= 1'b0;
    end else begin
      pop_q <= pop_i && !flush_i;
    end
  end

  assign pop      = pop_q && pcount_q != '0;
  assign free     = free_q;
  assign running  = state_q == StRun && active_q;

  // The keys and the frontier add a step below 256 to m_q. The low byte is added by a prefix
  // tree, and its carry selects m_up_q, the upper bits plus one, which is held beside m_q, so no
  // carry ripples into the chunk arbiter.
  function automatic logic [LowWidth:0] low_sum(logic [LowWidth-1:0] a, logic [LowWidth-1:0] b,
                                                logic carry_in);
    logic [LowWidth-1:0] generate_bits;
    logic [LowWidth-1:0] propagate_bits;
    logic [LowWidth-1:0] generate_next;
    logic [LowWidth-1:0] propagate_next;
    logic [LowWidth-1:0] carries;
    generate_bits     = a & b;
    propagate_bits    = a ^ b;
    generate_bits[0]  = generate_bits[0] | (propagate_bits[0] & carry_in);
    for (int unsigned span = 1; span < LowWidth; span = span * 2) begin
      generate_next  = generate_bits;
      propagate_next = propagate_bits;
      for (int unsigned i = span; i < LowWidth; i++) begin
        generate_next[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
        propagate_next[i] = propagate_bits[i] & propagate_bits[i-span];
      end
      generate_bits  = generate_next;
      propagate_bits = propagate_next;
    end
    carries = {generate_bits[LowWidth-2:0], carry_in};
    return {generate_bits[LowWidth-1], (a ^ b) ^ carries};
  endfunction

  function automatic logic [EWidth-1:0] m_plus(logic [EWidth-1:0] m, logic [UpWidth-1:0] m_up,
                                               logic [LowWidth-1:0] step, logic carry_in);
    logic [LowWidth:0] low;
    low = low_sum(m[LowWidth-1:0], step, carry_in);
    return {low[LowWidth] ? m_up : m[EWidth-1:LowWidth], low[LowWidth-1:0]};
  endfunction

  // the value count is added a cycle late, to keep the adder off the consumption path, and is
  // complete in m_now
  logic [LowWidth:0] m_low_sum;
  logic [UpWidth-1:0] m_up_now;

  assign m_low_sum = {1'b0, m_q[LowWidth-1:0]} + (LowWidth + 1)'(taken_q);
  assign m_now     = m_plus(m_q, m_up_q, LowWidth'(taken_q), 1'b0);
  assign m_up_now  = m_low_sum[LowWidth] ? m_up_q + 1'b1 : m_up_q;

  assign finished = m_q == eq_i && taken_q == '0;
  assign rem_a    = runs[0].len - used_q;
  assign off_a    = runs[0].off + OffWidth'(used_q);

  // The cycle's stop is a position counted from the start of the head run. The run ends and the
  // stop come from registers alone, and the values on hand are compared as used_q + cnt_q, so
  // the count of the cycle waits for one adder instead of a chain through the run lengths.
  localparam int unsigned SumWidth = RunWidth + 2;

  logic [SumWidth-1:0] end_a;
  logic [SumWidth-1:0] end_b;
  logic [SumWidth-1:0] stop;
  logic [SumWidth-1:0] reach;
  logic [SumWidth-1:0] stop_at;
  logic [SumWidth-1:0] limit;
  logic [SumWidth-1:0] have;
  logic [RunWidth-1:0] bound_a;
  logic [RunWidth-1:0] bound_b;
  logic [RunWidth-1:0] bound_c;
  logic                take_any;
  logic                reach_stop;

  assign take_any = running && run_valid[0];
  assign have     = SumWidth'(cnt_q);
  assign end_a    = SumWidth'(runs[0].len);
  assign end_b    = SumWidth'(runs[0].len) + SumWidth'(runs[1].len);
  assign reach    = SumWidth'(used_q) + have;

  // a run stops one value short of its end when no pending place is left for its chunk
  assign bound_a = (free == '0) ? rem_a - 1'b1 : rem_a;
  assign bound_b = (free == 2'd1) ? runs[1].len - 1'b1 : runs[1].len;
  assign bound_c = runs[2].len - 1'b1;

  // Every choice of the stop and of the values it leaves behind is at most two adders from the
  // registers. The adders are rippled, so a longer chain would not fit the cycle.
  logic [SumWidth-1:0] len_bc;
  logic [SumWidth-1:0] short_a;
  logic [SumWidth-1:0] short_b;
  logic [SumWidth-1:0] rem_short;
  logic [SumWidth-1:0] rem_wide;

  assign len_bc    = SumWidth'(runs[1].len) + SumWidth'(runs[2].len);
  assign short_a   = SumWidth'(runs[0].len) - 1'b1;
  assign short_b   = SumWidth'(runs[1].len) - 1'b1;
  assign rem_wide  = SumWidth'(rem_a);
  assign rem_short = SumWidth'(runs[0].len) + ~SumWidth'(used_q);

  // The choice is an and-or of one-hot terms, so that synthesis does not share an adder behind a
  // multiplexer on the free count.
  logic [4:0] stop_pick;

  assign stop_pick[0] = free == '0;
  assign stop_pick[1] = !stop_pick[0] && !run_valid[1];
  assign stop_pick[2] = !stop_pick[0] && run_valid[1] && free == 2'd1;
  assign stop_pick[3] = !stop_pick[0] && run_valid[1] && free != 2'd1 && !run_valid[2];
  assign stop_pick[4] = !stop_pick[0] && run_valid[1] && free != 2'd1 && run_valid[2];

  assign stop  = ({SumWidth{stop_pick[0]}} & short_a) |
                 ({SumWidth{stop_pick[1]}} & end_a) |
                 ({SumWidth{stop_pick[2]}} & (end_a + short_b)) |
                 ({SumWidth{stop_pick[3]}} & end_b) |
                 ({SumWidth{stop_pick[4]}} & (short_a + len_bc));
  assign limit = ({SumWidth{stop_pick[0]}} & rem_short) |
                 ({SumWidth{stop_pick[1]}} & rem_wide) |
                 ({SumWidth{stop_pick[2]}} & (rem_wide + short_b)) |
                 ({SumWidth{stop_pick[3]}} & (rem_wide + SumWidth'(runs[1].len))) |
                 ({SumWidth{stop_pick[4]}} & (rem_short + len_bc));

  assign reach_stop = reach <= stop;
  assign stop_at    = reach_stop ? reach : stop;

  always_comb begin
    comp_a   = take_any && free != '0 && reach >= end_a;
    comp_b   = comp_a && run_valid[1] && free >= 2'd2 && reach >= end_b;
    consumed = take_any ? CntWidth'(stop_at - SumWidth'(used_q)) : '0;
    n_b      = comp_b ? runs[1].len : comp_a ? RunWidth'(stop_at - end_a) : '0;
    n_c      = comp_b ? RunWidth'(stop_at - end_b) : '0;
  end

  assign push_final = running && finished && acc_mask_q != '0 && free != '0;
  assign advance    = comp_b ? 2'd2 : comp_a ? 2'd1 : 2'd0;

  // values placed in the chunks; each lane's value follows from the offsets alone, and its
  // enable compares the lane with bounds that do not wait for the value count
  logic [ChunkLanes-1:0]           lanes_a;
  logic [ChunkLanes-1:0]           fill_a;
  logic [ChunkLanes-1:0][ValW-1:0] data_a;
  logic [ChunkLanes-1:0]           lanes_b;
  logic [ChunkLanes-1:0][ValW-1:0] data_b;
  logic [ChunkLanes-1:0]           lanes_c;
  logic [ChunkLanes-1:0][ValW-1:0] data_c;
  logic [  SumWidth-1:0]           reach_b;

  assign reach_b = end_b - SumWidth'(used_q);

  always_comb begin
    lanes_a = '0;
    fill_a  = '0;
    data_a  = '0;
    lanes_b = '0;
    data_b  = '0;
    lanes_c = '0;
    data_c  = '0;
    for (int unsigned a = 0; a < ChunkLanes; a++) begin
      for (int unsigned t = 0; t < NumVals; t++) begin
        if (a == int'(off_a) + t) begin
          fill_a[a]  = 1'b1;
          data_a[a]  = vals_q[t];
          lanes_a[a] = take_any && SumWidth'(t) < have && RunWidth'(t) < bound_a;
        end
        if (t == int'(rem_a) + a) begin
          data_b[a] = vals_q[t];
        end
        if (t == int'(reach_b) + a) begin
          data_c[a] = vals_q[t];
        end
      end
      lanes_b[a] = comp_a && run_valid[1] && SumWidth'(a) + end_a < reach &&
                   RunWidth'(a) < bound_b;
      lanes_c[a] = comp_b && run_valid[2] && SumWidth'(a) + end_b < reach &&
                   RunWidth'(a) < bound_c;
    end
  end

  // the last chunk sorts as if the stream ran on to its break
  logic [LowWidth-1:0] step_a;
  logic [LowWidth-1:0] step_b;

  assign step_a = LowWidth'(taken_q) + LowWidth'(rem_a);
  assign step_b = step_a + LowWidth'(runs[1].len);

  entry_t entry_a;
  entry_t entry_b;
  entry_t entry_final;

  always_comb begin
    entry_a      = '0;
    entry_a.key  = KeyWidth'({m_plus(m_q, m_up_q, step_a, 1'b0), 3'(StreamId)});
    entry_a.col  = runs[0].col;
    entry_a.bank = runs[0].bank;
    entry_a.mask = acc_mask_q | lanes_a;
    // lanes outside the mask go out as zeros, so no stale value travels on
    for (int unsigned a = 0; a < ChunkLanes; a++) begin
      entry_a.data[a] = lanes_a[a] ? data_a[a] : acc_mask_q[a] ? acc_data_q[a] : '0;
    end

    entry_b      = '0;
    entry_b.key  = KeyWidth'({m_plus(m_q, m_up_q, step_b, 1'b0), 3'(StreamId)});
    entry_b.col  = runs[1].col;
    entry_b.bank = runs[1].bank;
    entry_b.mask = lanes_b;
    entry_b.data = data_b;

    entry_final      = '0;
    entry_final.key  = KeyWidth'({m_plus(m_q, m_up_q, step_a, 1'b0), 3'(StreamId)});
    entry_final.col  = runs[0].col;
    entry_final.bank = runs[0].bank;
    entry_final.mask = acc_mask_q;
    for (int unsigned a = 0; a < ChunkLanes; a++) begin
      entry_final.data[a] = acc_mask_q[a] ? acc_data_q[a] : '0;
    end
  end

  // remaining values move to the front; a beat that is not drained gives up exactly the limit,
  // so the shift does not wait for the count
  logic [NumVals-1:0][ValW-1:0] vals_left;
  logic                         drained;

  // a limit of NumVals or more leaves nothing, so the shift has only the levels below it
  localparam int unsigned ShiftLevels = $clog2(NumVals);

  always_comb begin
    vals_left = vals_q;
    if (take_any) begin
      for (int unsigned k = 0; k < ShiftLevels; k++) begin
        if (limit[k]) begin
          vals_left = vals_left >> (ValW * (1 << k));
        end
      end
      if (limit[SumWidth-1:ShiftLevels] != '0) begin
        vals_left = '0;
      end
    end
  end

  assign drained  = take_any ? reach_stop : cnt_q == '0;
  assign beat_pop = running && drained && beat_valid;

  // pending chunks after pop and pushes
  entry_t [PendDepth-1:0] pend_next;
  logic   [PendWidth-1:0] pcount_next;

  always_comb begin
    pend_next   = pend_q;
    pcount_next = pcount_q;
    if (pop) begin
      for (int unsigned i = 0; i + 1 < PendDepth; i++) begin
        pend_next[i] = pend_q[i+1];
      end
      pcount_next = pcount_next - 1'b1;
    end
    for (int unsigned i = 0; i < PendDepth; i++) begin
      if (comp_a && pcount_next == PendWidth'(i)) begin
        pend_next[i] = entry_a;
      end
      if (comp_b && pcount_next + 1'b1 == PendWidth'(i)) begin
        pend_next[i] = entry_b;
      end
      if (push_final && pcount_next == PendWidth'(i)) begin
        pend_next[i] = entry_final;
      end
    end
    pcount_next = pcount_next + PendWidth'(comp_a) + PendWidth'(comp_b) + PendWidth'(push_final);
  end

  // control registers
  typedef struct packed {
    logic [KeyWidth-1:0]   key;
    logic [ColWidth-1:0]   col;
    logic [BankWidth-1:0]  bank;
    logic [ChunkLanes-1:0] mask;
  } header_t;

  typedef struct packed {
    state_e                  state;
    logic                    active;
    logic [EWidth-1:0]       m;
    logic [UpWidth-1:0]      m_up;
    logic [CntWidth-1:0]     taken;
    logic [RunWidth-1:0]     used;
    logic [CntWidth-1:0]     cnt;
    logic [PendWidth-1:0]    pcount;
    logic [PendWidth-1:0]    free;
    logic [ChunkLanes-1:0]   acc_mask;
    header_t [PendDepth-1:0] header;
  } ctl_t;

  ctl_t ctl_now;
  ctl_t ctl_next;
  ctl_t ctl_shadow;

  header_t [PendDepth-1:0] pend_header;
  header_t [PendDepth-1:0] next_header;

  for (genvar i = 0; i < PendDepth; i++) begin : g_header
    assign pend_header[i] = '{pend_q[i].key, pend_q[i].col, pend_q[i].bank, pend_q[i].mask};
    assign next_header[i] = '{pend_next[i].key, pend_next[i].col, pend_next[i].bank,
                              pend_next[i].mask};
  end

  always_comb begin
    ctl_now.state    = state_q;
    ctl_now.active   = active_q;
    ctl_now.m        = m_q;
    ctl_now.m_up     = m_up_q;
    ctl_now.taken    = taken_q;
    ctl_now.used     = used_q;
    ctl_now.cnt      = cnt_q;
    ctl_now.pcount   = pcount_q;
    ctl_now.free     = free_q;
    ctl_now.acc_mask = acc_mask_q;
    ctl_now.header   = pend_header;

    ctl_next = ctl_now;
    if (flush_i) begin
      ctl_next.state    = StIdle;
      ctl_next.active   = 1'b0;
      ctl_next.m        = '0;
      ctl_next.m_up     = UpWidth'(1);
      ctl_next.taken    = '0;
      ctl_next.used     = '0;
      ctl_next.cnt      = '0;
      ctl_next.pcount   = '0;
      ctl_next.acc_mask = '0;
    end else if (state_q == StIdle) begin
      if (init_i) begin
        ctl_next.state    = StRun;
        ctl_next.active   = active_i;
        ctl_next.m        = '0;
        ctl_next.m_up     = UpWidth'(1);
        ctl_next.taken    = '0;
        ctl_next.used     = '0;
        ctl_next.cnt      = '0;
        ctl_next.pcount   = '0;
        ctl_next.acc_mask = '0;
      end
    end else if (state_q != StRun) begin
      ctl_next.state = StIdle;
    end else if (running) begin
      ctl_next.pcount = pcount_next;
      ctl_next.m      = m_now;
      ctl_next.m_up   = m_up_now;
      ctl_next.taken  = consumed;
      ctl_next.used   = comp_b ? n_c : comp_a ? n_b : take_any ? RunWidth'(stop_at) : used_q;
      ctl_next.cnt    = drained ? (beat_valid ? head_cnt : '0) :
                        take_any ? CntWidth'(reach - stop) : cnt_q;
      if (push_final) begin
        ctl_next.acc_mask = '0;
      end else if (comp_b) begin
        ctl_next.acc_mask = lanes_c;
      end else if (comp_a) begin
        ctl_next.acc_mask = lanes_b;
      end else begin
        ctl_next.acc_mask = acc_mask_q | lanes_a;
      end
      ctl_next.header = next_header;
    end

    // The places free to the next cycle are counted a cycle ahead, because the count steers
    // most of the placement and would otherwise start every path behind the pop.
    ctl_next.free = PendWidth'(PendDepth) - ctl_next.pcount +
                    PendWidth'(pop_i && !flush_i && ctl_next.pcount != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= StIdle;
      active_q   <= 1'b0;
      m_q        <= '0;
      m_up_q     <= UpWidth'(1);
      taken_q    <= '0;
      used_q     <= '0;
      acc_mask_q <= '0;
      cnt_q      <= '0;
      pcount_q   <= '0;
      free_q     <= PendWidth'(PendDepth);
    end else begin
      state_q    <= ctl_next.state;
      active_q   <= ctl_next.active;
      m_q        <= ctl_next.m;
      m_up_q     <= ctl_next.m_up;
      taken_q    <= ctl_next.taken;
      used_q     <= ctl_next.used;
      acc_mask_q <= ctl_next.acc_mask;
      cnt_q      <= ctl_next.cnt;
      pcount_q   <= ctl_next.pcount;
      free_q     <= ctl_next.free;
    end
  end

  // the control state and the chunk headers are duplicated and compared
  localparam int unsigned CtlWidth = $bits(ctl_t);
  localparam ctl_t CtlReset = '{
    state: StIdle,
    m_up: UpWidth'(1),
    free: PendWidth'(PendDepth),
    default: '0
  };

  mnc_tmr_copy #(
    .T         (logic [CtlWidth-1:0]),
    .ResetValue(CtlReset)
  ) u_shadow (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (ctl_next),
    .q_o   (ctl_shadow)
  );

  // data registers
  always_ff @(posedge clk_i) begin
    if (running) begin
      pend_q <= pend_next;
      if (comp_b) begin
        acc_data_q <= data_c;
      end else if (comp_a) begin
        acc_data_q <= data_b;
      end else begin
        // lanes past the values taken get overwritten later and stay out of the mask
        for (int unsigned a = 0; a < ChunkLanes; a++) begin
          if (fill_a[a]) begin
            acc_data_q[a] <= data_a[a];
          end
        end
      end
      vals_q <= drained ? beat_head.vals : vals_left;
    end
  end

  assign ready_o      = state_q == StRun && beat_ready && (!active_q || run_ready);
  assign head_valid_o = running && pcount_q > PendWidth'(pop);
  assign head_o       = pop ? pend_q[1] : pend_q[0];
  assign done_o       = state_q == StRun && (!active_q || (finished && acc_mask_q == '0 &&
                                                           pcount_q == '0 && !beat_valid));

  // Lower bound on the key of every chunk still to come, the unfinished last chunk included. Its
  // valid bit goes out apart from the key, so the end of the stream does not wait at the head of
  // the arbiter's key compare.
  assign frontier_o       = KeyWidth'({m_plus(m_q, m_up_q, LowWidth'(taken_q), 1'b1),
                                       3'(StreamId)});
  assign frontier_valid_o = running && !(finished && acc_mask_q == '0);

  // parity of the write address, bank and mask of the head chunk, which travels with it
  logic [ColWidth-1:0] head_addr;

  assign head_addr  = head_o.col - ColWidth'(2);
  assign head_par_o = ^{head_addr, head_o.bank, head_o.mask};

  // upsets in the state, the counters or a pending chunk
  logic [PendDepth-1:0] header_bad;

  for (genvar i = 0; i < PendDepth; i++) begin : g_check
    assign header_bad[i] = pcount_q > PendWidth'(i) && ctl_now.header[i] != ctl_shadow.header[i];
  end

  logic pend_over;

  if (PendDepth < 3) begin : g_over
    assign pend_over = pcount_q == 2'd3;
  end else begin : g_full
    assign pend_over = 1'b0;
  end

  assign err_o = !(state_q inside {StIdle, StRun}) || pend_over ||
                 ctl_now.state != ctl_shadow.state || ctl_now.active != ctl_shadow.active ||
                 ctl_now.m != ctl_shadow.m || ctl_now.m_up != ctl_shadow.m_up ||
                 ctl_now.taken != ctl_shadow.taken ||
                 ctl_now.used != ctl_shadow.used ||
                 ctl_now.cnt != ctl_shadow.cnt || ctl_now.pcount != ctl_shadow.pcount ||
                 ctl_now.free != ctl_shadow.free ||
                 ctl_now.acc_mask != ctl_shadow.acc_mask || |header_bad ||
                 (active_q && run_err);

  logic unused_count;
  assign unused_count = ^{beat_count, beat_unchecked};

  // verilog_format: off
`ifndef SYNTHESIS
  a_pend_bound: assert property (@(posedge clk_i) disable iff (!rst_ni) !pend_over);
  a_load_room: assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    load_i |-> beat_ready);
  a_no_overrun: assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    running |-> m_q <= eq_i);
  a_pop_valid: assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    pop_i |-> head_valid_o);
  a_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_q == PendWidth'(PendDepth) - pcount_q + PendWidth'(pop));
  a_m_up: assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_up_q == m_q[EWidth-1:LowWidth] + 1'b1);
  a_used_in_run: assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    running && run_valid[0] |-> used_q < runs[0].len);
`endif
  // verilog_format: on

endmodule
