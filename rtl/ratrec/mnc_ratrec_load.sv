module mnc_ratrec_load
  import mnc_pkg::*;
  import mnc_ratrec_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    load_cmd_valid_i,
  output logic                    load_cmd_ready_o,
  input  mnc_blk_cmd_t            load_cmd_i,
  output logic                    load_done_valid_o,
  input  logic                    load_done_ready_i,
  output mnc_load_done_t          load_done_o,
  output logic                    llr_req_valid_o,
  input  logic                    llr_req_ready_i,
  output mnc_dma_req_t            llr_req_o,
  output logic                    harq_req_valid_o,
  input  logic                    harq_req_ready_i,
  output mnc_dma_req_t            harq_req_o,
  input  logic        [      1:0] abort_job_i,
  input  logic                    beat_take_i,
  input  logic                    llr_last_i,
  input  logic                    llr_err_i,
  input  logic                    harq_take_i,
  input  logic                    harq_last_i,
  input  logic                    harq_err_i,
  input  logic        [      2:0] phase_next_i,
  input  logic                    upset_i,
  input  logic                    load_uncorrectable_i,
  input  logic                    engines_done_i,
  input  logic                    buf_busy_i,
  input  logic                    split_valid_i,
  output logic                    cmd_start_o,
  output logic                    clear_start_o,
  output logic                    preload_done_o,
  output ctl_t                    ctl_o
);

  ctl_t ctl_q;
  ctl_t ctl_d;
  logic ctl_mismatch;

  // control fields
  state_e                  state_q;
  logic                    job_q;
  logic [CbWidth-1:0]      cb_q;
  logic                    slot_q;
  logic                    half_q;
  logic [NcbWidth-1:0]     len_q;
  logic [NcbWidth-1:0]     v_cur_q;
  logic [NcbWidth-1:0]     step_q;
  logic [2:0]              sidx_q;
  logic                    fatal_q;
  logic                    retry_q;
  logic                    aborted_q;
  logic                    req_pending_q;
  logic                    stream_open_q;
  logic [EWidth-1:0]       bytes_left_q;
  logic                    combine_q;
  logic                    harq_pending_q;
  logic                    harq_open_q;
  logic [NcbWidth-1:0]     harq_left_q;
  logic [NcbWidth-1:0]     kbase_q;
  logic [EWidth-1:0]       e_q;
  logic [NcbWidth-1:0]     ncb_q;
  mnc_addr_t               llr_addr_q;
  mnc_addr_t               harq_addr_q;

  assign state_q = ctl_q.state;
  assign job_q = ctl_q.job;
  assign cb_q = ctl_q.cb;
  assign slot_q = ctl_q.slot;
  assign half_q = ctl_q.half;
  assign len_q = ctl_q.len;
  assign v_cur_q = ctl_q.v_cur;
  assign step_q = ctl_q.step;
  assign sidx_q = ctl_q.sidx;
  assign fatal_q = ctl_q.fatal;
  assign retry_q = ctl_q.retry;
  assign aborted_q = ctl_q.aborted;
  assign req_pending_q = ctl_q.req_pending;
  assign stream_open_q = ctl_q.stream_open;
  assign bytes_left_q = ctl_q.bytes_left;
  assign combine_q = ctl_q.combine;
  assign harq_pending_q = ctl_q.harq_pending;
  assign harq_open_q = ctl_q.harq_open;
  assign harq_left_q = ctl_q.harq_left;
  assign kbase_q = ctl_q.kbase;
  assign e_q = ctl_q.e;
  assign ncb_q = ctl_q.ncb;
  assign llr_addr_q = ctl_q.llr_addr;
  assign harq_addr_q = ctl_q.harq_addr;

  // command
  logic                     cmd_take;
  logic                     cmd_drop;
  logic                     cmd_start;

  // no command is taken while the unit is in reset
  logic                     alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign load_cmd_ready_o = state_q == StIdle && alive_q;
  assign cmd_take         = load_cmd_valid_i && load_cmd_ready_o;
  assign cmd_drop         = cmd_take && abort_job_i[load_cmd_i.job];
  assign cmd_start        = cmd_take && !cmd_drop;

  logic [NcbWidth-1:0] cmd_kf;
  logic [NcbWidth-1:0] cmd_kfe;
  logic [NcbWidth-1:0] cmd_v0;

  always_comb begin
    cmd_kf  = NcbWidth'(load_cmd_i.kprime) - (NcbWidth'(load_cmd_i.zc) << 1);
    cmd_kfe = cmd_kf + NcbWidth'(load_cmd_i.filler);
    if (load_cmd_i.k0 < cmd_kf) begin
      cmd_v0 = load_cmd_i.k0;
    end else if (load_cmd_i.k0 < cmd_kfe) begin
      // fillers that reach Ncb wrap the start to position 0
      cmd_v0 = (cmd_kfe < load_cmd_i.ncb) ? cmd_kf : '0;
    end else begin
      cmd_v0 = load_cmd_i.k0 - NcbWidth'(load_cmd_i.filler);
    end
  end

  // E / Qm, then (E / Qm) mod (Ncb - F)
  logic              clear_start_q;
  logic              div_e_start;
  logic              div_e_busy;
  logic [EWidth-1:0] div_e_quo;
  logic              div_l_start;
  logic              div_l_busy;
  logic [EWidth-1:0] div_l_rem;
  logic              div_e_done;
  logic [EWidth-1:0] div_e_rem;
  logic              div_l_done;
  logic [EWidth-1:0] div_l_quo;

  assign div_e_start = cmd_start;

  // the clear starts once the block's parameters are registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_start_q <= 1'b0;
    end else begin
      clear_start_q <= cmd_start;
    end
  end
  assign div_l_start = state_q == StDivE && !div_e_busy && !aborted_q;

  mnc_ratrec_div #(
    .NumWidth(EWidth),
    .DenWidth(4),
    .QuoWidth(EWidth)
  ) u_div_e (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .start_i(div_e_start),
    .num_i  (load_cmd_i.e),
    .den_i  (load_cmd_i.qm),
    .busy_o (div_e_busy),
    .done_o (div_e_done),
    .quo_o  (div_e_quo),
    .rem_o  (div_e_rem)
  );

  mnc_ratrec_div #(
    .NumWidth(EWidth),
    .DenWidth(NcbWidth),
    .QuoWidth(EWidth)
  ) u_div_l (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .start_i(div_l_start),
    .num_i  (div_e_quo),
    .den_i  (len_q),
    .busy_o (div_l_busy),
    .done_o (div_l_done),
    .quo_o  (div_l_quo),
    .rem_o  (div_l_rem)
  );

  // byte counts and filler cuts of the next beat are registered with the counters they follow
  function automatic logic [ByteCntWidth-1:0] beat_share(logic [EWidth-1:0] left);
    return (left >= EWidth'(BeatBytes)) ? ByteCntWidth'(BeatBytes) : ByteCntWidth'(left);
  endfunction

  function automatic logic [ByteCntWidth-1:0] cut_at(logic [NcbWidth-1:0] edge_pos,
                                                     logic [NcbWidth-1:0] base);
    if (edge_pos <= base) return '0;
    if (edge_pos >= base + NcbWidth'(BeatBytes)) return ByteCntWidth'(BeatBytes);
    return ByteCntWidth'(edge_pos - base);
  endfunction

  // block sequencing
  logic quiet;

  assign quiet = !buf_busy_i && !div_e_busy && !div_l_busy;
  assign preload_done_o = state_q == StPreRun && engines_done_i && quiet && !split_valid_i &&
                        !harq_open_q &&
                        !harq_pending_q && !abort_job_i[job_q];

  // two positions below Ncb can add up past the position width, so the sum keeps its carry
  logic [NcbWidth:0] v_step;

  assign v_step = {1'b0, v_cur_q} + {1'b0, step_q};

  // next block control
  always_comb begin
    ctl_d = ctl_q;
    if (harq_req_valid_o && harq_req_ready_i) begin
      ctl_d.harq_pending = 1'b0;
    end
    if (harq_take_i && harq_last_i) begin
      ctl_d.harq_open = 1'b0;
    end
    if (harq_take_i) begin
      ctl_d.harq_left = (harq_left_q > NcbWidth'(BeatBytes)) ? harq_left_q - NcbWidth'(BeatBytes) :
                                                            '0;
      ctl_d.kbase = kbase_q + NcbWidth'(BeatBytes);
    end
    if (llr_req_valid_o && llr_req_ready_i) begin
      ctl_d.req_pending = 1'b0;
    end
    if (beat_take_i && llr_last_i) begin
      ctl_d.stream_open = 1'b0;
    end
    if (beat_take_i) begin
      ctl_d.bytes_left = (bytes_left_q > EWidth'(BeatBytes)) ? bytes_left_q - EWidth'(BeatBytes) :
                                                            '0;
      ctl_d.phase = phase_next_i;
    end
    if (load_uncorrectable_i && (state_q == StRun || state_q == StPreRun)) begin
      ctl_d.retry = 1'b1;
    end
    if (upset_i && state_q != StIdle && state_q != StDone) begin
      ctl_d.retry = 1'b1;
    end

    unique case (state_q)
      StIdle: begin
        if (cmd_start) begin
          ctl_d.state                     = StDivE;
          ctl_d.job                       = load_cmd_i.job;
          ctl_d.cb                        = load_cmd_i.cb;
          ctl_d.slot                      = load_cmd_i.slot;
          ctl_d.half                      = load_cmd_i.half && load_cmd_i.dual;
          ctl_d.dual                      = load_cmd_i.dual;
          ctl_d.bg                        = load_cmd_i.bg;
          ctl_d.zc                        = load_cmd_i.zc;
          ctl_d.qm                        = load_cmd_i.qm;
          ctl_d.kf                        = cmd_kf;
          ctl_d.kfe                       = cmd_kfe;
          ctl_d.len                       = load_cmd_i.ncb - NcbWidth'(load_cmd_i.filler);
          ctl_d.filler                    = NcbWidth'(load_cmd_i.filler);
          ctl_d.v_cur                     = cmd_v0;
          ctl_d.fatal                     = 1'b0;
          ctl_d.retry                     = 1'b0;
          ctl_d.aborted                   = 1'b0;
          ctl_d.req_pending               = 1'b1;
          ctl_d.stream_open               = 1'b1;
          ctl_d.bytes_left                = load_cmd_i.e;
          ctl_d.phase                     = '0;
          ctl_d.slot_job[load_cmd_i.slot] = load_cmd_i.job;
          ctl_d.combine                   = load_cmd_i.harq_combine;
          ctl_d.harq_pending              = load_cmd_i.harq_combine;
          ctl_d.harq_open                 = load_cmd_i.harq_combine;
          ctl_d.harq_left                 = load_cmd_i.ncb;
          ctl_d.kbase                     = '0;
          ctl_d.e                         = load_cmd_i.e;
          ctl_d.ncb                       = load_cmd_i.ncb;
          ctl_d.llr_addr                  = load_cmd_i.llr_addr;
          ctl_d.harq_addr                 = load_cmd_i.harq_addr;
        end
      end
      StDivE: begin
        if (abort_job_i[job_q]) begin
          ctl_d.state   = StDrain;
          ctl_d.aborted = 1'b1;
        end else if (!div_e_busy) begin
          ctl_d.state = StDivL;
          ctl_d.eq    = div_e_quo;
        end
      end
      StDivL: begin
        if (abort_job_i[job_q]) begin
          ctl_d.state   = StDrain;
          ctl_d.aborted = 1'b1;
        end else if (!div_l_busy) begin
          ctl_d.state = combine_q ? StPreInit : StStreams;
          ctl_d.step  = NcbWidth'(div_l_rem);
          ctl_d.sidx  = '0;
        end
      end
      StPreInit: begin
        ctl_d.state = abort_job_i[job_q] ? StDrain : StPreRun;
        if (abort_job_i[job_q]) begin
          ctl_d.aborted = 1'b1;
        end
      end
      StPreRun: begin
        if (abort_job_i[job_q]) begin
          ctl_d.state   = StDrain;
          ctl_d.aborted = 1'b1;
        end else if (harq_take_i && harq_err_i) begin
          ctl_d.state = StDrain;
          ctl_d.fatal = 1'b1;
        end else if (upset_i) begin
          ctl_d.state = StDrain;
          ctl_d.retry = 1'b1;
        end else if (preload_done_o) begin
          ctl_d.state = StStreams;
        end
      end
      StStreams: begin
        if (abort_job_i[job_q]) begin
          ctl_d.state   = StDrain;
          ctl_d.aborted = 1'b1;
        end else if (upset_i) begin
          ctl_d.state = StDrain;
          ctl_d.retry = 1'b1;
        end else begin
          ctl_d.v_cur = (v_step >= {1'b0, len_q}) ? NcbWidth'(v_step - {1'b0, len_q}) :
                                                    NcbWidth'(v_step);
          ctl_d.sidx  = sidx_q + 1'b1;
          if (sidx_q == 3'(NumStreams - 1)) begin
            ctl_d.state = StRun;
          end
        end
      end
      StRun: begin
        if (abort_job_i[job_q]) begin
          ctl_d.state   = StDrain;
          ctl_d.aborted = 1'b1;
        end else if (beat_take_i && llr_err_i) begin
          ctl_d.state = StDrain;
          ctl_d.fatal = 1'b1;
        end else if (upset_i) begin
          ctl_d.state = StDrain;
          ctl_d.retry = 1'b1;
        end else if (engines_done_i && quiet && !split_valid_i && !stream_open_q && !req_pending_q) begin
          ctl_d.state = StDone;
        end
      end
      StDrain: begin
        if (abort_job_i[job_q]) begin
          ctl_d.aborted = 1'b1;
        end
        if (quiet && !stream_open_q && !req_pending_q && !harq_open_q && !harq_pending_q) begin
          ctl_d.state = (aborted_q || abort_job_i[job_q]) ? StIdle : StDone;
        end
      end
      // job control ignores the done record of an aborted job, so it is dropped
      StDone: begin
        if (load_done_ready_i || abort_job_i[job_q]) begin
          ctl_d.state = StIdle;
        end
      end
      default: ctl_d.state = StIdle;
    endcase

    ctl_d.llr_bytes  = beat_share(ctl_d.bytes_left);
    ctl_d.harq_bytes = beat_share(EWidth'(ctl_d.harq_left));
    ctl_d.cut_lo     = cut_at(ctl_d.kf, ctl_d.kbase);
    ctl_d.cut_hi     = cut_at(ctl_d.kfe, ctl_d.kbase);
  end

  mnc_tmr_reg #(
    .T(logic [$bits(ctl_t)-1:0])
  ) u_ctl (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (ctl_d),
    .q_o       (ctl_q),
    .mismatch_o(ctl_mismatch)
  );


  // llr request
  always_comb begin
    llr_req_o       = '0;
    llr_req_o.addr  = llr_addr_q;
    llr_req_o.len   = LenWidth'(e_q);
    llr_req_o.job   = job_q;
    harq_req_o      = '0;
    harq_req_o.addr = harq_addr_q;
    harq_req_o.len  = LenWidth'(ncb_q);
    harq_req_o.job  = job_q;
  end

  // The LLR request waits for the last HARQ beat. Its bursts would otherwise hold reassembly
  // slots that are not drained during the preload, and a long region then finds no slot.
  assign llr_req_valid_o  = req_pending_q && !harq_open_q && !harq_pending_q;
  assign harq_req_valid_o = harq_pending_q;

  // completion
  always_comb begin
    load_done_o        = '0;
    load_done_o.job    = job_q;
    load_done_o.cb     = cb_q;
    load_done_o.slot   = slot_q;
    load_done_o.half   = half_q;
    load_done_o.status = StageOk;
    load_done_o.kind   = FaultNone;
    if (fatal_q) begin
      load_done_o.status = StageFatal;
      load_done_o.kind   = FaultSlvErr;
    end else if (retry_q) begin
      load_done_o.status = StageRetry;
      load_done_o.kind   = FaultEccUncorr;
    end
  end

  assign load_done_valid_o = state_q == StDone;

  assign cmd_start_o   = cmd_start;
  assign clear_start_o = clear_start_q;
  assign ctl_o         = ctl_q;

  logic unused_ports;
  assign unused_ports = ^{load_cmd_i, ctl_mismatch, div_e_done, div_e_rem, div_l_done, div_l_quo,
                          div_l_rem[EWidth-1:NcbWidth]};

endmodule
