module mnc_ratrec_run
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  parameter type run_t = logic,
  localparam int unsigned ChunkLanes = 32,
  localparam int unsigned OffWidth = $clog2(ChunkLanes),
  localparam int unsigned RunWidth = OffWidth + 1,
  localparam int unsigned HalfLanes = Cfg.ZMax / 2,
  localparam int unsigned HalfBanks = (HalfLanes + ChunkLanes - 1) / ChunkLanes,
  localparam int unsigned BankWidth = $clog2(2 * HalfBanks),
  localparam int unsigned Depth = 4,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                flush_i,
  input  logic   [ ZcWidth-1:0]               zc_i,
  input  logic                                dual_i,
  input  logic                                half_i,
  input  logic                                skip_en_i,
  input  logic   [NcbWidth-1:0]               kf_i,
  input  logic   [NcbWidth-1:0]               len_i,
  input  logic   [ColWidth-1:0]               kb_col_i,
  input  logic                                init_i,
  input  logic   [NcbWidth-1:0]               v_i,
  input  logic   [NcbWidth-1:0]               k_i,
  output logic                                ready_o,
  output logic   [         2:0]               run_valid_o,
  output run_t   [         2:0]               run_o,
  input  logic   [         1:0]               advance_i,
  output logic                                err_o
);

  localparam int unsigned DivSteps = 7;
  localparam int unsigned StepWidth = $clog2(DivSteps + 1);

  // Distances to the breaks ahead, kept so that a run is a minimum of registers. Each distance
  // carries a flag set when it exceeds one chunk and a lane, so the run compares six bits alone.
  typedef struct packed {
    logic [ColWidth-1:0]  col;
    logic [BankWidth-1:0] bank;
    logic [OffWidth-1:0]  off;
    logic [ZcWidth-1:0]   to_col;
    logic                 col_far;
    logic [ZcWidth-1:0]   to_half;
    logic                 half_far;
    logic                 half_open;
    logic [NcbWidth-1:0]  to_skip;
    logic                 skip_far;
    logic                 skip_open;
    logic [NcbWidth-1:0]  to_wrap;
    logic                 wrap_far;
  } pos_t;

  typedef enum logic [2:0] {
    StIdle   = 3'b001,
    StDivide = 3'b010,
    StRun    = 3'b100
  } state_e;

  state_e                                state_q;
  logic   [ StepWidth-1:0]               step_q;
  logic   [  NcbWidth-1:0]               v_q;
  logic   [  NcbWidth-1:0]               rem_q;
  logic   [  DivSteps-1:0]               quo_q;
  pos_t                                  pos_q;
  pos_t                                  pos_shadow;
  run_t   [     Depth-1:0]               queue_q;
  logic   [     Depth-1:0]               queue_par_q;
  logic   [CountWidth-1:0]               count_q;
  logic   [ BankWidth-1:0]               base;

  assign base = (dual_i && half_i) ? BankWidth'(HalfBanks) : '0;

  // a distance counts only up to one past a chunk, so that a clipped distance never ties a run
  localparam int unsigned Far = ChunkLanes + 1;

  function automatic logic far_of(logic [NcbWidth-1:0] distance);
    return |distance[NcbWidth-1:RunWidth] || distance[RunWidth-1:0] > RunWidth'(Far);
  endfunction

  function automatic logic [RunWidth-1:0] clip(logic far, logic [RunWidth-1:0] low);
    return far ? RunWidth'(Far) : low;
  endfunction

  logic [RunWidth-1:0] d_chunk;
  logic [RunWidth-1:0] d_col;
  logic [RunWidth-1:0] d_half;
  logic [RunWidth-1:0] d_skip;
  logic [RunWidth-1:0] d_wrap;
  logic [RunWidth-1:0] run_len;
  logic                at_wrap;
  logic                at_skip;
  logic                at_col;
  logic                at_half;
  logic                at_chunk;
  pos_t                pos_next;
  logic [ColWidth-1:0] wrap_col;

  // with K' = 2 Zc the fillers start at position 0, so v = 0 lies at column K_b
  assign wrap_col = (skip_en_i && kf_i == '0) ? kb_col_i : ColWidth'(2);

  // A run is subtracted from the low bits of a distance alone. The upper bits are decremented
  // beside the run's compares and taken on a borrow, so no borrow ripples after the run length.
  localparam int unsigned UpperWidth = NcbWidth - RunWidth;

  function automatic logic [NcbWidth-1:0] less_run(logic [NcbWidth-1:0] distance,
                                                   logic [UpperWidth-1:0] upper_dec,
                                                   logic [RunWidth-1:0] length);
    logic [RunWidth:0] low;
    low = {1'b0, distance[RunWidth-1:0]} - {1'b0, length};
    return {low[RunWidth] ? upper_dec : distance[NcbWidth-1:RunWidth], low[RunWidth-1:0]};
  endfunction

  // the upper bits stay nonzero after a borrow when they held two or more
  function automatic logic far_after(logic [NcbWidth-1:0] distance, logic [RunWidth-1:0] length);
    logic [RunWidth:0] low;
    logic              upper_left;
    low        = {1'b0, distance[RunWidth-1:0]} - {1'b0, length};
    upper_left = low[RunWidth] ? |distance[NcbWidth-1:RunWidth+1] :
                                 |distance[NcbWidth-1:RunWidth];
    return upper_left || low[RunWidth-1:0] > RunWidth'(Far);
  endfunction

  logic [UpperWidth-1:0] col_upper_dec;
  logic [UpperWidth-1:0] half_upper_dec;
  logic [UpperWidth-1:0] skip_upper_dec;
  logic [UpperWidth-1:0] wrap_upper_dec;

  assign col_upper_dec  = UpperWidth'(pos_q.to_col >> RunWidth) - 1'b1;
  assign half_upper_dec = UpperWidth'(pos_q.to_half >> RunWidth) - 1'b1;
  assign skip_upper_dec = pos_q.to_skip[NcbWidth-1:RunWidth] - 1'b1;
  assign wrap_upper_dec = pos_q.to_wrap[NcbWidth-1:RunWidth] - 1'b1;

  // every pair is compared at once, and a distance that no other undercuts ends the run
  always_comb begin
    d_chunk  = RunWidth'(ChunkLanes) - RunWidth'(pos_q.off);
    d_col    = clip(pos_q.col_far, pos_q.to_col[RunWidth-1:0]);
    d_half   = pos_q.half_open ? clip(pos_q.half_far, pos_q.to_half[RunWidth-1:0]) : RunWidth'(Far);
    d_skip   = pos_q.skip_open ? clip(pos_q.skip_far, pos_q.to_skip[RunWidth-1:0]) : RunWidth'(Far);
    d_wrap   = clip(pos_q.wrap_far, pos_q.to_wrap[RunWidth-1:0]);
    at_wrap  = d_wrap <= d_chunk && d_wrap <= d_col && d_wrap <= d_half && d_wrap <= d_skip;
    at_skip  = d_skip <= d_chunk && d_skip <= d_col && d_skip <= d_half && d_skip <= d_wrap;
    at_col   = d_col <= d_chunk && d_col <= d_half && d_col <= d_skip && d_col <= d_wrap;
    at_half  = d_half <= d_chunk && d_half <= d_col && d_half <= d_skip && d_half <= d_wrap;
    at_chunk = !(at_wrap || at_skip || at_col || at_half);
    run_len  = ({RunWidth{at_wrap}} & d_wrap) |
               ({RunWidth{!at_wrap && at_skip}} & d_skip) |
               ({RunWidth{!at_wrap && !at_skip && at_col}} & d_col) |
               ({RunWidth{!at_wrap && !at_skip && !at_col && at_half}} & d_half) |
               ({RunWidth{at_chunk}} & d_chunk);

    pos_next           = pos_q;
    pos_next.bank      = pos_q.bank + 1'b1;
    pos_next.off       = '0;
    pos_next.to_col    = ZcWidth'(less_run(NcbWidth'(pos_q.to_col), col_upper_dec, run_len));
    pos_next.col_far   = far_after(NcbWidth'(pos_q.to_col), run_len);
    pos_next.to_half   = ZcWidth'(less_run(NcbWidth'(pos_q.to_half), half_upper_dec, run_len));
    pos_next.half_far  = far_after(NcbWidth'(pos_q.to_half), run_len);
    pos_next.half_open = pos_q.half_open && !at_half;
    pos_next.to_skip   = less_run(pos_q.to_skip, skip_upper_dec, run_len);
    pos_next.skip_far  = far_after(pos_q.to_skip, run_len);
    pos_next.skip_open = pos_q.skip_open && !at_skip;
    pos_next.to_wrap   = less_run(pos_q.to_wrap, wrap_upper_dec, run_len);
    pos_next.wrap_far  = far_after(pos_q.to_wrap, run_len);
    if (at_wrap || at_skip || at_col) begin
      pos_next.bank      = base;
      pos_next.to_col    = zc_i;
      pos_next.col_far   = far_of(NcbWidth'(zc_i));
      pos_next.to_half   = ZcWidth'(HalfLanes);
      pos_next.half_far  = far_of(NcbWidth'(HalfLanes));
      pos_next.half_open = !dual_i && zc_i > ZcWidth'(HalfLanes);
    end
    if (at_wrap) begin
      pos_next.col       = wrap_col;
      pos_next.to_skip   = kf_i;
      pos_next.skip_far  = far_of(kf_i);
      pos_next.skip_open = skip_en_i && kf_i != '0;
      pos_next.to_wrap   = len_i;
      pos_next.wrap_far  = far_of(len_i);
    end else if (at_skip) begin
      pos_next.col = kb_col_i;
    end else if (at_col) begin
      pos_next.col = pos_q.col + 1'b1;
    end else if (at_half) begin
      pos_next.bank = BankWidth'(HalfBanks);
    end
  end

  // start position from the division of k by Zc
  function automatic pos_t pos_of(logic [NcbWidth-1:0] v, logic [ColWidth-1:0] col,
                                  logic [ZcWidth-1:0] lane);
    pos_t               p;
    logic [ZcWidth-1:0] upper;
    p.col       = col;
    upper       = lane - ZcWidth'(HalfLanes);
    p.to_col    = zc_i - lane;
    p.col_far   = far_of(NcbWidth'(p.to_col));
    p.to_half   = ZcWidth'(HalfLanes) - lane;
    p.half_far  = far_of(NcbWidth'(p.to_half));
    p.half_open = !dual_i && lane < ZcWidth'(HalfLanes) && zc_i > ZcWidth'(HalfLanes);
    p.to_skip   = kf_i - v;
    p.skip_far  = far_of(p.to_skip);
    p.skip_open = skip_en_i && v < kf_i;
    p.to_wrap   = len_i - v;
    p.wrap_far  = far_of(p.to_wrap);
    if (dual_i || lane < ZcWidth'(HalfLanes)) begin
      p.bank = base + BankWidth'(lane >> OffWidth);
      p.off  = lane[OffWidth-1:0];
    end else begin
      p.bank = BankWidth'(HalfBanks) + BankWidth'(upper >> OffWidth);
      p.off  = upper[OffWidth-1:0];
    end
    return p;
  endfunction

  // last step of the start division
  logic [NcbWidth-1:0] rem_last;
  logic [DivSteps-1:0] quo_last;
  logic                div_last;

  assign div_last = state_q == StDivide && step_q == StepWidth'(1);

  always_comb begin
    rem_last = rem_q;
    quo_last = {quo_q[DivSteps-2:0], 1'b0};
    if (rem_q >= NcbWidth'(zc_i)) begin
      rem_last = rem_q - NcbWidth'(zc_i);
      quo_last = {quo_q[DivSteps-2:0], 1'b1};
    end
  end

  // run queue, up to two taken and one made a cycle
  run_t                  run_new;
  logic                  push;
  logic [CountWidth-1:0] count_left;
  run_t [   Depth-1:0]   queue_next;
  logic [   Depth-1:0]   queue_par_next;

  always_comb begin
    run_new      = '0;
    run_new.len  = run_len;
    run_new.col  = pos_q.col;
    run_new.bank = pos_q.bank;
    run_new.off  = pos_q.off;
  end

  assign push       = state_q == StRun && count_q < CountWidth'(Depth);
  assign count_left = count_q - CountWidth'(advance_i);

  // Each place is formed for every advance from registers alone. The advance, which comes late
  // from the placement stage, then picks one of the three.
  run_t [2:0][Depth-1:0] queue_by;
  logic [2:0][Depth-1:0] queue_par_by;
  logic                  run_new_par;

  assign run_new_par = ^run_new;

  always_comb begin
    for (int unsigned shift = 0; shift < 3; shift++) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        queue_by[shift][i]     = queue_q[i];
        queue_par_by[shift][i] = queue_par_q[i];
        if (i + shift < Depth) begin
          queue_by[shift][i]     = queue_q[i+shift];
          queue_par_by[shift][i] = queue_par_q[i+shift];
        end
        if (push && count_q == CountWidth'(i + shift)) begin
          queue_by[shift][i]     = run_new;
          queue_par_by[shift][i] = run_new_par;
        end
      end
    end
  end

  always_comb begin
    unique case (advance_i)
      2'd1: begin
        queue_next     = queue_by[1];
        queue_par_next = queue_par_by[1];
      end
      2'd2: begin
        queue_next     = queue_by[2];
        queue_par_next = queue_par_by[2];
      end
      default: begin
        queue_next     = queue_by[0];
        queue_par_next = queue_par_by[0];
      end
    endcase
  end

  // division and queue control, triplicated and voted
  typedef struct packed {
    state_e                state;
    logic [StepWidth-1:0]  step;
    logic [CountWidth-1:0] count;
    logic [NcbWidth-1:0]   rem;
    logic [DivSteps-1:0]   quo;
    logic [NcbWidth-1:0]   v;
  } ctl_t;

  ctl_t ctl_q;
  ctl_t ctl_d;
  logic ctl_mismatch;

  always_comb begin
    ctl_d = ctl_q;
    if (flush_i) begin
      ctl_d.state = StIdle;
      ctl_d.count = '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (init_i) begin
            ctl_d.state = StDivide;
            ctl_d.step  = StepWidth'(DivSteps);
            ctl_d.count = '0;
            ctl_d.rem   = k_i;
            ctl_d.quo   = '0;
            ctl_d.v     = v_i;
          end
        end
        StDivide: begin
          ctl_d.step = step_q - 1'b1;
          if (rem_q >= NcbWidth'(zc_i) << (step_q - 1'b1)) begin
            ctl_d.rem = rem_q - (NcbWidth'(zc_i) << (step_q - 1'b1));
            ctl_d.quo = {quo_q[DivSteps-2:0], 1'b1};
          end else begin
            ctl_d.quo = {quo_q[DivSteps-2:0], 1'b0};
          end
          if (step_q == StepWidth'(1)) begin
            ctl_d.state = StRun;
          end
        end
        StRun: begin
          ctl_d.count = count_left + CountWidth'(push);
        end
        default: ctl_d.state = StIdle;
      endcase
    end
  end

  localparam int unsigned CtlWidth = $bits(ctl_t);
  localparam ctl_t CtlReset = '{state: StIdle, default: '0};

  mnc_tmr_reg #(
    .T         (logic [CtlWidth-1:0]),
    .ResetValue(CtlReset)
  ) u_ctl (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (ctl_d),
    .q_o       (ctl_q),
    .mismatch_o(ctl_mismatch)
  );

  assign state_q = ctl_q.state;
  assign step_q  = ctl_q.step;
  assign count_q = ctl_q.count;
  assign rem_q   = ctl_q.rem;
  assign quo_q   = ctl_q.quo;
  assign v_q     = ctl_q.v;

  // restoring division of k by Zc, then one run a cycle
  pos_t pos_d;
  logic pos_en;

  assign pos_en = div_last || push;

  // pos_of reads the block inputs as well as its arguments, so it is called from a process
  always_comb begin
    pos_d = pos_next;
    if (div_last) begin
      pos_d = pos_of(v_q, ColWidth'(quo_last) + ColWidth'(2), ZcWidth'(rem_last));
    end
  end

  always_ff @(posedge clk_i) begin
    if (pos_en) begin
      pos_q <= pos_d;
    end
    if (state_q == StRun) begin
      queue_q     <= queue_next;
      queue_par_q <= queue_par_next;
    end
  end

  // the position is duplicated and compared
  mnc_tmr_copy #(
    .T(logic [$bits(pos_t)-1:0])
  ) u_pos_shadow (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (pos_en ? pos_d : pos_q),
    .q_o   (pos_shadow)
  );

  assign ready_o = state_q == StRun;

  for (genvar i = 0; i < 3; i++) begin : g_out
    assign run_valid_o[i] = state_q == StRun && count_q > CountWidth'(i);
    assign run_o[i]       = queue_q[i];
  end

  // an upset in the position, the queue or the state shows as a parity or one-hot error
  logic [Depth-1:0] queue_bad;

  for (genvar i = 0; i < Depth; i++) begin : g_check
    assign queue_bad[i] = count_q > CountWidth'(i) && (^queue_q[i] != queue_par_q[i]);
  end

  assign err_o = !(state_q inside {StIdle, StDivide, StRun}) || count_q > CountWidth'(Depth) ||
                 (state_q == StRun && pos_q != pos_shadow) || |queue_bad;

  logic unused_div;
  assign unused_div = ^{ctl_mismatch, quo_q[DivSteps-1], rem_last[NcbWidth-1:ZcWidth]};

  // verilog_format: off
`ifndef SYNTHESIS
  a_advance_valid: assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    advance_i != '0 |-> run_valid_o[advance_i - 1'b1]);
  a_count_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q <= CountWidth'(Depth));
  a_pos_in_buffer: assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    state_q == StRun |-> pos_q.to_wrap != '0 && pos_q.to_col != '0);
  a_far_flags: assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    state_q == StRun |-> pos_q.col_far == far_of(NcbWidth'(pos_q.to_col)) &&
                         pos_q.wrap_far == far_of(pos_q.to_wrap) &&
                         (!pos_q.half_open || pos_q.half_far == far_of(NcbWidth'(pos_q.to_half))) &&
                         (!pos_q.skip_open || pos_q.skip_far == far_of(pos_q.to_skip)));
  a_run_nonzero: assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    push |-> run_len != '0 && run_len <= RunWidth'(ChunkLanes));
`endif
  // verilog_format: on

endmodule
