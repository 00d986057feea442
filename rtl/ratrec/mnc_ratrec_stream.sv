module mnc_ratrec_stream
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  parameter int unsigned StreamId = 0,
  parameter int unsigned NumVals = 16,
  parameter type entry_t = logic,
  localparam int unsigned ValW = Cfg.ChWidth,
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
  output logic                            empty_o,
  output logic                            head_valid_o,
  output entry_t                          head_o,
  input  logic                            pop_i,
  output logic   [KeyWidth-1:0]           frontier_o,
  output logic                            done_o
);

  localparam int unsigned DivSteps = 7;
  localparam int unsigned StepWidth = $clog2(DivSteps + 1);

  typedef struct packed {
    logic [NcbWidth-1:0]  v;
    logic [ColWidth-1:0]  col;
    logic [ZcWidth-1:0]   lane;
    logic [BankWidth-1:0] bank;
    logic [OffWidth-1:0]  off;
  } pos_t;

  typedef struct packed {
    logic [RunWidth-1:0] run;
    pos_t                next;
  } step_t;

  // block geometry, passed to the functions so that they see every change
  typedef struct packed {
    logic [ZcWidth-1:0]   zc;
    logic                 dual;
    logic                 skip_en;
    logic [NcbWidth-1:0]  kf;
    logic [NcbWidth-1:0]  len;
    logic [ColWidth-1:0]  kb_col;
    logic [BankWidth-1:0] base;
  } geom_t;

  typedef enum logic [1:0] {
    StIdle,
    StDivide,
    StRun
  } state_e;

  state_e                            state_q;
  logic                              active_q;
  logic   [ StepWidth-1:0]           step_q;
  logic   [  NcbWidth-1:0]           rem_q;
  logic   [  DivSteps-1:0]           quo_q;
  pos_t                              pos_q;
  logic   [    EWidth-1:0]           m_q;
  logic   [ChunkLanes-1:0]           acc_mask_q;
  logic   [ChunkLanes-1:0][ValW-1:0] acc_data_q;
  logic   [   NumVals-1:0][ValW-1:0] vals_q;
  logic   [  CntWidth-1:0]           cnt_q;
  entry_t [           1:0]           pend_q;
  logic   [           1:0]           pcount_q;

  geom_t                             geom;

  always_comb begin
    geom.zc      = zc_i;
    geom.dual    = dual_i;
    geom.skip_en = skip_en_i;
    geom.kf      = kf_i;
    geom.len     = len_i;
    geom.kb_col  = kb_col_i;
    geom.base    = (dual_i && half_i) ? BankWidth'(HalfBanks) : '0;
  end

  // distance to the next break and the position after it
  function automatic step_t step_of(pos_t p, geom_t g);
    logic  [NcbWidth-1:0] r_wrap;
    logic  [NcbWidth-1:0] r_skip;
    logic  [ ZcWidth-1:0] r_col;
    logic  [ ZcWidth-1:0] r_half;
    logic  [RunWidth-1:0] r_chunk;
    logic  [RunWidth-1:0] run;
    step_t                s;
    r_chunk = RunWidth'(ChunkLanes) - RunWidth'(p.off);
    r_col   = g.zc - p.lane;
    r_half  = (!g.dual && p.lane < ZcWidth'(HalfLanes)) ? ZcWidth'(HalfLanes) - p.lane : '1;
    r_skip  = (g.skip_en && p.v < g.kf) ? g.kf - p.v : '1;
    r_wrap  = g.len - p.v;
    run     = r_chunk;
    if (r_col < ZcWidth'(run)) run = RunWidth'(r_col);
    if (r_half < ZcWidth'(run)) run = RunWidth'(r_half);
    if (r_skip < NcbWidth'(run)) run = RunWidth'(r_skip);
    if (r_wrap < NcbWidth'(run)) run = RunWidth'(r_wrap);
    s.run       = run;
    s.next.v    = p.v + NcbWidth'(run);
    s.next.col  = p.col;
    s.next.lane = p.lane + ZcWidth'(run);
    s.next.bank = p.bank + 1'b1;
    s.next.off  = '0;
    if (r_wrap == NcbWidth'(run)) begin
      s.next.v    = '0;
      s.next.col  = ColWidth'(2);
      s.next.lane = '0;
      s.next.bank = g.base;
    end else if (r_skip == NcbWidth'(run)) begin
      s.next.col  = g.kb_col;
      s.next.lane = '0;
      s.next.bank = g.base;
    end else if (r_col == ZcWidth'(run)) begin
      s.next.col  = p.col + 1'b1;
      s.next.lane = '0;
      s.next.bank = g.base;
    end else if (r_half == ZcWidth'(run)) begin
      s.next.bank = BankWidth'(HalfBanks);
    end
    return s;
  endfunction

  // lane to bank and offset
  function automatic pos_t pos_of(logic [NcbWidth-1:0] v, logic [ColWidth-1:0] col,
                                  logic [ZcWidth-1:0] lane, logic dual, logic [BankWidth-1:0] base);
    pos_t               p;
    logic [ZcWidth-1:0] upper;
    p.v    = v;
    p.col  = col;
    p.lane = lane;
    upper  = lane - ZcWidth'(HalfLanes);
    if (dual || lane < ZcWidth'(HalfLanes)) begin
      p.bank = base + BankWidth'(lane >> OffWidth);
      p.off  = lane[OffWidth-1:0];
    end else begin
      p.bank = BankWidth'(HalfBanks) + BankWidth'(upper >> OffWidth);
      p.off  = upper[OffWidth-1:0];
    end
    return p;
  endfunction

  // a beat can end one chunk, fill a short one and start the next
  step_t step_a;
  step_t step_b;
  step_t step_c;
  assign step_a = step_of(pos_q, geom);
  assign step_b = step_of(step_a.next, geom);
  assign step_c = step_of(step_b.next, geom);

  // consumption
  logic [         1:0] free;
  logic                pop;
  logic                running;
  logic                finished;
  logic                comp_a;
  logic                comp_b;
  logic [RunWidth-1:0] n_a;
  logic [RunWidth-1:0] n_b;
  logic [RunWidth-1:0] n_c;
  logic [  RunWidth:0] rem_b;
  logic [  RunWidth:0] rem_c;
  logic [CntWidth-1:0] consumed;
  logic                push_final;

  assign pop      = pop_i && pcount_q != '0;
  assign free     = 2'd2 - pcount_q + 2'(pop);
  assign running  = state_q == StRun && active_q;
  assign finished = m_q == eq_i;

  always_comb begin
    comp_a = 1'b0;
    comp_b = 1'b0;
    n_a    = '0;
    n_b    = '0;
    n_c    = '0;
    rem_b  = '0;
    rem_c  = '0;
    if (running && cnt_q != '0) begin
      if (RunWidth'(cnt_q) >= step_a.run && free != '0) begin
        comp_a = 1'b1;
        n_a    = step_a.run;
      end else if (RunWidth'(cnt_q) >= step_a.run) begin
        n_a = step_a.run - 1'b1;
      end else begin
        n_a = RunWidth'(cnt_q);
      end
      if (comp_a) begin
        rem_b = (RunWidth + 1)'(cnt_q) - (RunWidth + 1)'(step_a.run);
        if (rem_b >= (RunWidth + 1)'(step_b.run) && free == 2'd2) begin
          comp_b = 1'b1;
          n_b    = step_b.run;
        end else if (rem_b >= (RunWidth + 1)'(step_b.run)) begin
          n_b = step_b.run - 1'b1;
        end else begin
          n_b = RunWidth'(rem_b);
        end
      end
      if (comp_b) begin
        rem_c = rem_b - (RunWidth + 1)'(step_b.run);
        if (rem_c >= (RunWidth + 1)'(step_c.run)) begin
          n_c = step_c.run - 1'b1;
        end else begin
          n_c = RunWidth'(rem_c);
        end
      end
    end
  end

  assign consumed   = CntWidth'(n_a) + CntWidth'(n_b) + CntWidth'(n_c);
  assign push_final = running && finished && acc_mask_q != '0 && free != '0;

  // values placed in the chunks
  logic [ChunkLanes-1:0]           lanes_a;
  logic [ChunkLanes-1:0][ValW-1:0] data_a;
  logic [ChunkLanes-1:0]           lanes_b;
  logic [ChunkLanes-1:0][ValW-1:0] data_b;
  logic [ChunkLanes-1:0]           lanes_c;
  logic [ChunkLanes-1:0][ValW-1:0] data_c;

  always_comb begin
    lanes_a = '0;
    data_a  = '0;
    lanes_b = '0;
    data_b  = '0;
    lanes_c = '0;
    data_c  = '0;
    for (int unsigned a = 0; a < ChunkLanes; a++) begin
      for (int unsigned t = 0; t < NumVals; t++) begin
        if (a == int'(pos_q.off) + t && t < int'(n_a)) begin
          lanes_a[a] = 1'b1;
          data_a[a]  = vals_q[t];
        end
        if (t == int'(step_a.run) + a && a < int'(n_b)) begin
          lanes_b[a] = 1'b1;
          data_b[a]  = vals_q[t];
        end
        if (t == int'(step_a.run) + int'(step_b.run) + a && a < int'(n_c)) begin
          lanes_c[a] = 1'b1;
          data_c[a]  = vals_q[t];
        end
      end
    end
  end

  entry_t entry_a;
  entry_t entry_b;
  entry_t entry_final;

  always_comb begin
    entry_a      = '0;
    entry_a.key  = KeyWidth'({m_q + EWidth'(step_a.run), 3'(StreamId)});
    entry_a.col  = pos_q.col;
    entry_a.bank = pos_q.bank;
    entry_a.mask = acc_mask_q | lanes_a;
    for (int unsigned a = 0; a < ChunkLanes; a++) begin
      entry_a.data[a] = lanes_a[a] ? data_a[a] : acc_data_q[a];
    end

    entry_b          = '0;
    entry_b.key      = KeyWidth'({m_q + EWidth'(step_a.run) + EWidth'(step_b.run), 3'(StreamId)});
    entry_b.col      = step_a.next.col;
    entry_b.bank     = step_a.next.bank;
    entry_b.mask     = lanes_b;
    entry_b.data     = data_b;

    // the last chunk sorts as if the stream ran on to its break
    entry_final      = '0;
    entry_final.key  = KeyWidth'({eq_i + EWidth'(step_a.run), 3'(StreamId)});
    entry_final.col  = pos_q.col;
    entry_final.bank = pos_q.bank;
    entry_final.mask = acc_mask_q;
    entry_final.data = acc_data_q;
  end

  // remaining values move to the front
  logic [NumVals-1:0][ValW-1:0] vals_left;

  always_comb begin
    vals_left = '0;
    for (int unsigned t = 0; t < NumVals; t++) begin
      for (int unsigned u = 0; u < NumVals; u++) begin
        if (u == t + int'(consumed)) begin
          vals_left[t] = vals_q[u];
        end
      end
    end
  end

  // pending chunks after pop and pushes
  entry_t [1:0] pend_next;
  logic   [1:0] pcount_next;

  always_comb begin
    pend_next   = pend_q;
    pcount_next = pcount_q;
    if (pop) begin
      pend_next[0] = pend_q[1];
      pcount_next  = pcount_next - 1'b1;
    end
    if (comp_a) begin
      pend_next[pcount_next[0]] = entry_a;
      pcount_next               = pcount_next + 1'b1;
    end
    if (comp_b) begin
      pend_next[1] = entry_b;
      pcount_next  = pcount_next + 1'b1;
    end
    if (push_final) begin
      pend_next[pcount_next[0]] = entry_final;
      pcount_next               = pcount_next + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= StIdle;
      active_q   <= 1'b0;
      step_q     <= '0;
      rem_q      <= '0;
      quo_q      <= '0;
      m_q        <= '0;
      acc_mask_q <= '0;
      cnt_q      <= '0;
      pcount_q   <= '0;
    end else if (flush_i) begin
      state_q    <= StIdle;
      active_q   <= 1'b0;
      acc_mask_q <= '0;
      cnt_q      <= '0;
      pcount_q   <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (init_i) begin
            state_q    <= active_i ? StDivide : StRun;
            active_q   <= active_i;
            step_q     <= StepWidth'(DivSteps);
            rem_q      <= k_i;
            quo_q      <= '0;
            m_q        <= '0;
            acc_mask_q <= '0;
            cnt_q      <= '0;
            pcount_q   <= '0;
          end
        end
        StDivide: begin
          if (rem_q >= NcbWidth'(zc_i) << (step_q - 1'b1)) begin
            rem_q <= rem_q - (NcbWidth'(zc_i) << (step_q - 1'b1));
            quo_q <= {quo_q[DivSteps-2:0], 1'b1};
          end else begin
            quo_q <= {quo_q[DivSteps-2:0], 1'b0};
          end
          step_q <= step_q - 1'b1;
          if (step_q == StepWidth'(1)) begin
            state_q <= StRun;
          end
        end
        StRun: begin
          pcount_q <= pcount_next;
          m_q      <= m_q + EWidth'(consumed);
          if (load_i) begin
            cnt_q <= cnt_i;
          end else begin
            cnt_q <= cnt_q - consumed;
          end
          if (push_final) begin
            acc_mask_q <= '0;
          end else if (comp_b) begin
            acc_mask_q <= lanes_c;
          end else if (comp_a) begin
            acc_mask_q <= lanes_b;
          end else begin
            acc_mask_q <= acc_mask_q | lanes_a;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // first cycle of the run takes the divided position
  logic div_last;
  assign div_last = state_q == StDivide && step_q == StepWidth'(1);

  logic [NcbWidth-1:0] rem_last;
  logic [DivSteps-1:0] quo_last;

  always_comb begin
    rem_last = rem_q;
    quo_last = {quo_q[DivSteps-2:0], 1'b0};
    if (rem_q >= NcbWidth'(zc_i)) begin
      rem_last = rem_q - NcbWidth'(zc_i);
      quo_last = {quo_q[DivSteps-2:0], 1'b1};
    end
  end

  // data and position registers
  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && init_i) begin
      pos_q.v <= v_i;
    end else if (div_last) begin
      pos_q <= pos_of(pos_q.v, ColWidth'(quo_last) + ColWidth'(2), ZcWidth'(rem_last), geom.dual,
                      geom.base);
    end else if (running) begin
      if (comp_b) begin
        pos_q      <= step_b.next;
        pos_q.v    <= step_b.next.v + NcbWidth'(n_c);
        pos_q.lane <= step_b.next.lane + ZcWidth'(n_c);
        pos_q.off  <= OffWidth'(n_c);
      end else if (comp_a) begin
        pos_q      <= step_a.next;
        pos_q.v    <= step_a.next.v + NcbWidth'(n_b);
        pos_q.lane <= step_a.next.lane + ZcWidth'(n_b);
        pos_q.off  <= OffWidth'(n_b);
      end else begin
        pos_q.v    <= pos_q.v + NcbWidth'(n_a);
        pos_q.lane <= pos_q.lane + ZcWidth'(n_a);
        pos_q.off  <= pos_q.off + OffWidth'(n_a);
      end
    end
    if (running) begin
      pend_q <= pend_next;
      if (comp_b) begin
        acc_data_q <= data_c;
      end else if (comp_a) begin
        acc_data_q <= data_b;
      end else begin
        for (int unsigned a = 0; a < ChunkLanes; a++) begin
          if (lanes_a[a]) begin
            acc_data_q[a] <= data_a[a];
          end
        end
      end
    end
    if (load_i) begin
      vals_q <= vals_i;
    end else if (running) begin
      vals_q <= vals_left;
    end
  end

  assign ready_o = state_q == StRun;
  assign empty_o = running ? (consumed == cnt_q) : 1'b1;
  assign head_valid_o = running && pcount_q != '0;
  assign head_o = pend_q[0];
  assign done_o       = state_q == StRun && (!active_q || (finished && acc_mask_q == '0 &&
                                                            pcount_q == '0));

  // lower bound on the key of every chunk still to come
  always_comb begin
    if (!running) begin
      frontier_o = '1;
    end else if (!finished) begin
      frontier_o = KeyWidth'({m_q + 1'b1, 3'(StreamId)});
    end else if (acc_mask_q != '0) begin
      frontier_o = entry_final.key;
    end else begin
      frontier_o = '1;
    end
  end

  logic unused_div;
  assign unused_div = ^{quo_q[DivSteps-1], rem_last[NcbWidth-1:ZcWidth], step_c.next};

  // verilog_format: off
`ifndef SYNTHESIS
  a_pend_bound: assert property (@(posedge clk_i) disable iff (!rst_ni) pcount_q <= 2'd2);
  a_load_empty: assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    load_i |-> empty_o);
  a_no_overrun: assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    running |-> m_q <= eq_i);
  a_pop_valid: assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    pop_i |-> head_valid_o);
  a_pos_in_buffer: assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    running |-> pos_q.v < len_i && pos_q.lane < zc_i);
`endif
// verilog_format: on

endmodule
