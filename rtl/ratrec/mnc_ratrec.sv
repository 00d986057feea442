module mnc_ratrec
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  localparam int unsigned ChBits = Cfg.ZMax * Cfg.ChWidth
) (
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  input  logic                                               load_cmd_valid_i,
  output logic                                               load_cmd_ready_o,
  input  mnc_blk_cmd_t                                       load_cmd_i,
  output logic                                               load_done_valid_o,
  input  logic                                               load_done_ready_i,
  output mnc_load_done_t                                     load_done_o,
  input  logic                                               wb_cmd_valid_i,
  output logic                                               wb_cmd_ready_o,
  input  mnc_blk_cmd_t                                       wb_cmd_i,
  output logic                                               wb_done_valid_o,
  input  logic                                               wb_done_ready_i,
  output mnc_load_done_t                                     wb_done_o,
  output logic                                               llr_req_valid_o,
  input  logic                                               llr_req_ready_i,
  output mnc_dma_req_t                                       llr_req_o,
  input  logic                                               llr_data_valid_i,
  output logic                                               llr_data_ready_o,
  input  mnc_dma_rdata_t                                     llr_data_i,
  output logic                                               harq_req_valid_o,
  input  logic                                               harq_req_ready_i,
  output mnc_dma_req_t                                       harq_req_o,
  input  logic                                               harq_data_valid_i,
  output logic                                               harq_data_ready_o,
  input  mnc_dma_rdata_t                                     harq_data_i,
  output logic                                               wb_req_valid_o,
  input  logic                                               wb_req_ready_i,
  output mnc_dma_req_t                                       wb_req_o,
  output logic                                               wb_data_valid_o,
  input  logic                                               wb_data_ready_i,
  output mnc_dma_wdata_t                                     wb_data_o,
  input  logic                                               wb_resp_valid_i,
  output logic                                               wb_resp_ready_o,
  input  mnc_dma_wresp_t                                     wb_resp_i,
  input  logic                                               ch_rd_en_i,
  input  logic                                               ch_rd_slot_i,
  input  logic           [ColWidth-1:0]                      ch_rd_col_i,
  output logic           [  ChBits-1:0]                      ch_rd_data_o,
  output logic                                               ch_rd_err_o,
  output logic           [         1:0][1:0][NumColsMax-1:0] ch_active_o,
  input  logic           [         1:0]                      abort_job_i,
  output logic           [         1:0]                      idle_job_o,
  output mnc_err_t                                           err_o
);

  localparam int unsigned ChW = Cfg.ChWidth;
  localparam int unsigned ChunkLanes = 32;
  localparam int unsigned HalfLanes = Cfg.ZMax / 2;
  localparam int unsigned HalfBanks = (HalfLanes + ChunkLanes - 1) / ChunkLanes;
  localparam int unsigned BankWidth = $clog2(2 * HalfBanks);
  localparam int unsigned KeyWidth = EWidth + 4;
  localparam int unsigned NumStreams = 8;
  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned MaxVals = BeatBytes;
  localparam int unsigned ByteCntWidth = $clog2(BeatBytes + 1);

  typedef struct packed {
    logic [KeyWidth-1:0]            key;
    logic [ColWidth-1:0]            col;
    logic [BankWidth-1:0]           bank;
    logic [ChunkLanes-1:0]          mask;
    logic [ChunkLanes-1:0][ChW-1:0] data;
  } entry_t;

  // most values a stream can take from one beat, over the Qm that have it
  function automatic int unsigned stream_vals(int unsigned s);
    if (s == 0) return 16;
    if (s == 1) return 8;
    if (s < 4) return 4;
    if (s < 6) return 3;
    return 2;
  endfunction

  typedef enum logic [3:0] {
    StIdle,
    StDivE,
    StDivL,
    StPreInit,
    StPreRun,
    StStreams,
    StRun,
    StDrain,
    StDone
  } state_e;

  state_e                   state_q;
  logic                     job_q;
  logic      [ CbWidth-1:0] cb_q;
  logic                     slot_q;
  logic                     half_q;
  logic                     dual_q;
  logic                     bg_q;
  logic      [ ZcWidth-1:0] zc_q;
  logic      [         3:0] qm_q;
  logic      [NcbWidth-1:0] kf_q;
  logic      [NcbWidth-1:0] kfe_q;
  logic      [NcbWidth-1:0] len_q;
  logic      [NcbWidth-1:0] filler_q;
  logic      [NcbWidth-1:0] v_cur_q;
  logic      [NcbWidth-1:0] step_q;
  logic      [  EWidth-1:0] eq_q;
  logic      [         2:0] sidx_q;
  logic                     fatal_q;
  logic                     retry_q;
  logic                     aborted_q;
  logic                     req_pending_q;
  logic                     stream_open_q;
  logic      [  EWidth-1:0] bytes_left_q;
  logic      [         2:0] phase_q;
  logic      [         1:0] slot_job_q;
  logic                     combine_q;
  logic                     harq_pending_q;
  logic                     harq_open_q;
  logic      [NcbWidth-1:0] harq_left_q;
  logic      [NcbWidth-1:0] kbase_q;
  logic      [  EWidth-1:0] e_q;
  logic      [NcbWidth-1:0] ncb_q;
  mnc_addr_t                llr_addr_q;
  mnc_addr_t                harq_addr_q;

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
      cmd_v0 = cmd_kf;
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

  // stream engines
  logic   [NumStreams-1:0]                            init;
  logic   [NumStreams-1:0]                            ready;
  logic   [NumStreams-1:0]                            empty;
  logic   [NumStreams-1:0]                            head_valid;
  entry_t [NumStreams-1:0]                            head;
  logic   [NumStreams-1:0]                            pop;
  logic   [NumStreams-1:0][    KeyWidth-1:0]          frontier;
  logic   [NumStreams-1:0]                            done;
  logic                                               engines_flush;
  logic                                               beat_take;
  logic                                               beat_load;
  logic   [  NcbWidth-1:0]                            init_k;
  logic   [NumStreams-1:0][     MaxVals-1:0][ChW-1:0] gather_vals;
  logic   [NumStreams-1:0][ByteCntWidth-1:0]          gather_cnt;

  logic                                               in_preload;
  logic                                               harq_take;
  logic                                               preload_done;

  assign in_preload = state_q == StPreInit || state_q == StPreRun;
  assign engines_flush = cmd_start || preload_done ||
                         (state_q != StIdle && state_q != StDrain && state_q != StDone &&
                          (abort_job_i[job_q] || (beat_take && llr_data_i.err) ||
                           (harq_take && harq_data_i.err)));
  assign init_k = (v_cur_q < kf_q) ? v_cur_q : v_cur_q + filler_q;

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    localparam int unsigned NumVals = stream_vals(s);
    localparam int unsigned CntWidth = $clog2(NumVals + 1);

    logic [NumVals-1:0][ChW-1:0] vals;

    assign init[s] = state_q == StPreInit || (state_q == StStreams && sidx_q == 3'(s));
    assign vals    = gather_vals[s][NumVals-1:0];

    mnc_ratrec_stream #(
      .Cfg     (Cfg),
      .StreamId(s),
      .NumVals (NumVals),
      .entry_t (entry_t)
    ) u_stream (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (engines_flush),
      .zc_i        (zc_q),
      .dual_i      (dual_q),
      .half_i      (half_q),
      .skip_en_i   (filler_q != '0),
      .kf_i        (kf_q),
      .len_i       (len_q),
      .kb_col_i    (bg_q ? ColWidth'(InfoColsBg2) : ColWidth'(InfoColsBg1)),
      .eq_i        (in_preload ? EWidth'(len_q) : eq_q),
      .init_i      (init[s]),
      .active_i    (in_preload ? s == 0 : s < qm_q),
      .v_i         (in_preload ? '0 : v_cur_q),
      .k_i         (in_preload ? '0 : init_k),
      .ready_o     (ready[s]),
      .load_i      (beat_load),
      .vals_i      (vals),
      .cnt_i       (CntWidth'(gather_cnt[s])),
      .empty_o     (empty[s]),
      .head_valid_o(head_valid[s]),
      .head_o      (head[s]),
      .pop_i       (pop[s]),
      .frontier_o  (frontier[s]),
      .done_o      (done[s])
    );
  end

  // byte p of the block goes to stream p mod Qm
  logic [ByteCntWidth-1:0] beat_bytes;
  logic [ByteCntWidth-1:0] cut_lo;
  logic [ByteCntWidth-1:0] cut_hi;
  logic [             2:0] phase_next;

  always_comb begin
    if (in_preload) begin
      beat_bytes = (harq_left_q >= NcbWidth'(BeatBytes)) ? ByteCntWidth'(BeatBytes) :
                                                           ByteCntWidth'(harq_left_q);
    end else begin
      beat_bytes = (bytes_left_q >= EWidth'(BeatBytes)) ? ByteCntWidth'(BeatBytes) :
                                                          ByteCntWidth'(bytes_left_q);
    end
  end

  // filler bytes of the stored region that fall into this beat
  always_comb begin
    if (kf_q <= kbase_q) begin
      cut_lo = '0;
    end else if (kf_q >= kbase_q + NcbWidth'(BeatBytes)) begin
      cut_lo = ByteCntWidth'(BeatBytes);
    end else begin
      cut_lo = ByteCntWidth'(kf_q - kbase_q);
    end
    if (kfe_q <= kbase_q) begin
      cut_hi = '0;
    end else if (kfe_q >= kbase_q + NcbWidth'(BeatBytes)) begin
      cut_hi = ByteCntWidth'(BeatBytes);
    end else begin
      cut_hi = ByteCntWidth'(kfe_q - kbase_q);
    end
  end

  mnc_ratrec_split #(
    .Cfg       (Cfg),
    .NumStreams(NumStreams)
  ) u_split (
    .preload_i   (in_preload),
    .qm_i        (in_preload ? 4'd1 : qm_q),
    .phase_i     (in_preload ? 3'd0 : phase_q),
    .bytes_i     (beat_bytes),
    .cut_lo_i    (cut_lo),
    .cut_hi_i    (cut_hi),
    .data_i      (in_preload ? harq_data_i.data : llr_data_i.data),
    .vals_o      (gather_vals),
    .cnt_o       (gather_cnt),
    .phase_next_o(phase_next)
  );

  assign llr_data_ready_o  = (state_q == StRun && &ready && &empty) ||
                             (state_q == StDrain && stream_open_q && !req_pending_q);
  assign harq_data_ready_o = (state_q == StPreRun && &ready && &empty) ||
                             (state_q == StDrain && harq_open_q && !harq_pending_q);
  assign beat_take = llr_data_valid_i && llr_data_ready_o;
  assign harq_take = harq_data_valid_i && harq_data_ready_o;
  assign beat_load         = !abort_job_i[job_q] &&
                             ((beat_take && state_q == StRun && !llr_data_i.err) ||
                              (harq_take && state_q == StPreRun && !harq_data_i.err));

  // oldest chunk first, once no stream can still make an older one
  entry_t                grant_entry;
  logic                  grant_valid;
  logic                  grant_ready;
  logic   [         2:0] grant_idx;
  logic   [KeyWidth-1:0] frontier_min;

  always_comb begin
    grant_valid  = 1'b0;
    grant_idx    = '0;
    grant_entry  = head[0];
    frontier_min = '1;
    for (int unsigned s = 0; s < NumStreams; s++) begin
      if (frontier[s] < frontier_min) begin
        frontier_min = frontier[s];
      end
      if (head_valid[s] && (!grant_valid || head[s].key < grant_entry.key)) begin
        grant_valid = 1'b1;
        grant_idx   = 3'(s);
        grant_entry = head[s];
      end
    end
    if (grant_entry.key >= frontier_min || (state_q != StRun && state_q != StPreRun)) begin
      grant_valid = 1'b0;
    end
  end

  always_comb begin
    pop = '0;
    pop[grant_idx] = grant_valid && grant_ready;
  end

  // channel-buffer slots
  logic                           clear_busy;
  logic                           rmw_busy;
  logic                           load_uncorrectable;
  logic                           wb_rd_valid;
  logic                           wb_rd_ready;
  logic                           wb_rd_slot;
  logic                           wb_rd_job;
  logic [  ColWidth-1:0]          wb_rd_col;
  logic [ BankWidth-1:0]          wb_rd_bank;
  logic [ChunkLanes-1:0][ChW-1:0] wb_rd_data;
  logic                           wb_rd_uncorrectable;

  mnc_ratrec_buf #(
    .Cfg    (Cfg),
    .entry_t(entry_t)
  ) u_buf (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .slot_i               (slot_q),
    .dual_i               (dual_q),
    .half_i               (half_q),
    .bg_i                 (bg_q),
    .zc_i                 (zc_q),
    .fill_start_i         (kf_q),
    .fill_end_i           (kfe_q),
    .clear_start_i        (clear_start_q),
    .clear_busy_o         (clear_busy),
    .rmw_valid_i          (grant_valid),
    .rmw_ready_o          (grant_ready),
    .rmw_i                (grant_entry),
    .rmw_busy_o           (rmw_busy),
    .load_job_i           (job_q),
    .slot_job_i           (slot_job_q),
    .load_uncorrectable_o (load_uncorrectable),
    .ch_rd_en_i           (ch_rd_en_i),
    .ch_rd_slot_i         (ch_rd_slot_i),
    .ch_rd_col_i          (ch_rd_col_i),
    .ch_rd_data_o         (ch_rd_data_o),
    .ch_rd_err_o          (ch_rd_err_o),
    .wb_rd_valid_i        (wb_rd_valid),
    .wb_rd_ready_o        (wb_rd_ready),
    .wb_rd_slot_i         (wb_rd_slot),
    .wb_rd_job_i          (wb_rd_job),
    .wb_rd_col_i          (wb_rd_col),
    .wb_rd_bank_i         (wb_rd_bank),
    .wb_rd_data_o         (wb_rd_data),
    .wb_rd_uncorrectable_o(wb_rd_uncorrectable),
    .err_o                (err_o),
    .ch_active_o          (ch_active_o)
  );

  // block sequencing
  logic engines_done;
  logic quiet;

  assign engines_done = &done;
  assign quiet = !clear_busy && !rmw_busy && !div_e_busy && !div_l_busy;
  assign preload_done = state_q == StPreRun && engines_done && quiet && !harq_open_q &&
                        !harq_pending_q && !abort_job_i[job_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      job_q          <= 1'b0;
      cb_q           <= '0;
      slot_q         <= 1'b0;
      half_q         <= 1'b0;
      dual_q         <= 1'b0;
      bg_q           <= 1'b0;
      zc_q           <= '0;
      qm_q           <= '0;
      kf_q           <= '0;
      kfe_q          <= '0;
      len_q          <= '0;
      filler_q       <= '0;
      v_cur_q        <= '0;
      step_q         <= '0;
      eq_q           <= '0;
      sidx_q         <= '0;
      fatal_q        <= 1'b0;
      retry_q        <= 1'b0;
      aborted_q      <= 1'b0;
      req_pending_q  <= 1'b0;
      stream_open_q  <= 1'b0;
      bytes_left_q   <= '0;
      phase_q        <= '0;
      slot_job_q     <= '0;
      combine_q      <= 1'b0;
      harq_pending_q <= 1'b0;
      harq_open_q    <= 1'b0;
      harq_left_q    <= '0;
      kbase_q        <= '0;
      e_q            <= '0;
      ncb_q          <= '0;
      llr_addr_q     <= '0;
      harq_addr_q    <= '0;
    end else begin
      if (harq_req_valid_o && harq_req_ready_i) begin
        harq_pending_q <= 1'b0;
      end
      if (harq_take && harq_data_i.last) begin
        harq_open_q <= 1'b0;
      end
      if (harq_take) begin
        harq_left_q <= (harq_left_q > NcbWidth'(BeatBytes)) ? harq_left_q - NcbWidth'(BeatBytes) :
                                                              '0;
        kbase_q <= kbase_q + NcbWidth'(BeatBytes);
      end
      if (llr_req_valid_o && llr_req_ready_i) begin
        req_pending_q <= 1'b0;
      end
      if (beat_take && llr_data_i.last) begin
        stream_open_q <= 1'b0;
      end
      if (beat_take) begin
        bytes_left_q <= (bytes_left_q > EWidth'(BeatBytes)) ? bytes_left_q - EWidth'(BeatBytes) :
                                                              '0;
        phase_q <= phase_next;
      end
      if (load_uncorrectable && (state_q == StRun || state_q == StPreRun)) begin
        retry_q <= 1'b1;
      end

      unique case (state_q)
        StIdle: begin
          if (cmd_start) begin
            state_q                     <= StDivE;
            job_q                       <= load_cmd_i.job;
            cb_q                        <= load_cmd_i.cb;
            slot_q                      <= load_cmd_i.slot;
            half_q                      <= load_cmd_i.half && load_cmd_i.dual;
            dual_q                      <= load_cmd_i.dual;
            bg_q                        <= load_cmd_i.bg;
            zc_q                        <= load_cmd_i.zc;
            qm_q                        <= load_cmd_i.qm;
            kf_q                        <= cmd_kf;
            kfe_q                       <= cmd_kfe;
            len_q                       <= load_cmd_i.ncb - NcbWidth'(load_cmd_i.filler);
            filler_q                    <= NcbWidth'(load_cmd_i.filler);
            v_cur_q                     <= cmd_v0;
            fatal_q                     <= 1'b0;
            retry_q                     <= 1'b0;
            aborted_q                   <= 1'b0;
            req_pending_q               <= 1'b1;
            stream_open_q               <= 1'b1;
            bytes_left_q                <= load_cmd_i.e;
            phase_q                     <= '0;
            slot_job_q[load_cmd_i.slot] <= load_cmd_i.job;
            combine_q                   <= load_cmd_i.harq_combine;
            harq_pending_q              <= load_cmd_i.harq_combine;
            harq_open_q                 <= load_cmd_i.harq_combine;
            harq_left_q                 <= load_cmd_i.ncb;
            kbase_q                     <= '0;
            e_q                         <= load_cmd_i.e;
            ncb_q                       <= load_cmd_i.ncb;
            llr_addr_q                  <= load_cmd_i.llr_addr;
            harq_addr_q                 <= load_cmd_i.harq_addr;
          end
        end
        StDivE: begin
          if (abort_job_i[job_q]) begin
            state_q   <= StDrain;
            aborted_q <= 1'b1;
          end else if (!div_e_busy) begin
            state_q <= StDivL;
            eq_q    <= div_e_quo;
          end
        end
        StDivL: begin
          if (abort_job_i[job_q]) begin
            state_q   <= StDrain;
            aborted_q <= 1'b1;
          end else if (!div_l_busy) begin
            state_q <= combine_q ? StPreInit : StStreams;
            step_q  <= NcbWidth'(div_l_rem);
            sidx_q  <= '0;
          end
        end
        StPreInit: begin
          state_q <= abort_job_i[job_q] ? StDrain : StPreRun;
          if (abort_job_i[job_q]) begin
            aborted_q <= 1'b1;
          end
        end
        StPreRun: begin
          if (abort_job_i[job_q]) begin
            state_q   <= StDrain;
            aborted_q <= 1'b1;
          end else if (harq_take && harq_data_i.err) begin
            state_q <= StDrain;
            fatal_q <= 1'b1;
          end else if (preload_done) begin
            state_q <= StStreams;
          end
        end
        StStreams: begin
          if (abort_job_i[job_q]) begin
            state_q   <= StDrain;
            aborted_q <= 1'b1;
          end else begin
            v_cur_q <= (v_cur_q + step_q >= len_q) ? v_cur_q + step_q - len_q : v_cur_q + step_q;
            sidx_q  <= sidx_q + 1'b1;
            if (sidx_q == 3'(NumStreams - 1)) begin
              state_q <= StRun;
            end
          end
        end
        StRun: begin
          if (abort_job_i[job_q]) begin
            state_q   <= StDrain;
            aborted_q <= 1'b1;
          end else if (beat_take && llr_data_i.err) begin
            state_q <= StDrain;
            fatal_q <= 1'b1;
          end else if (engines_done && quiet && !stream_open_q && !req_pending_q) begin
            state_q <= StDone;
          end
        end
        StDrain: begin
          if (abort_job_i[job_q]) begin
            aborted_q <= 1'b1;
          end
          if (quiet && !stream_open_q && !req_pending_q && !harq_open_q && !harq_pending_q) begin
            state_q <= (aborted_q || abort_job_i[job_q]) ? StIdle : StDone;
          end
        end
        // job control ignores the done record of an aborted job, so it is dropped
        StDone: begin
          if (load_done_ready_i || abort_job_i[job_q]) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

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

  assign llr_req_valid_o  = req_pending_q;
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

  // harq write-back
  logic [1:0] wb_idle_job;
  logic       wb_busy;
  logic       wb_busy_slot;
  logic       wb_busy_dual;
  logic       wb_busy_half;

  mnc_ratrec_wb #(
    .Cfg    (Cfg),
    .req_t  (mnc_dma_req_t),
    .wdata_t(mnc_dma_wdata_t),
    .wresp_t(mnc_dma_wresp_t)
  ) u_wb (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cmd_valid_i       (wb_cmd_valid_i),
    .cmd_ready_o       (wb_cmd_ready_o),
    .cmd_i             (wb_cmd_i),
    .done_valid_o      (wb_done_valid_o),
    .done_ready_i      (wb_done_ready_i),
    .done_o            (wb_done_o),
    .req_valid_o       (wb_req_valid_o),
    .req_ready_i       (wb_req_ready_i),
    .req_o             (wb_req_o),
    .data_valid_o      (wb_data_valid_o),
    .data_ready_i      (wb_data_ready_i),
    .data_o            (wb_data_o),
    .resp_valid_i      (wb_resp_valid_i),
    .resp_ready_o      (wb_resp_ready_o),
    .resp_i            (wb_resp_i),
    .rd_valid_o        (wb_rd_valid),
    .rd_ready_i        (wb_rd_ready),
    .rd_slot_o         (wb_rd_slot),
    .rd_job_o          (wb_rd_job),
    .rd_col_o          (wb_rd_col),
    .rd_bank_o         (wb_rd_bank),
    .rd_data_i         (wb_rd_data),
    .rd_uncorrectable_i(wb_rd_uncorrectable),
    .busy_o            (wb_busy),
    .busy_slot_o       (wb_busy_slot),
    .busy_dual_o       (wb_busy_dual),
    .busy_half_o       (wb_busy_half),
    .abort_job_i       (abort_job_i),
    .idle_job_o        (wb_idle_job)
  );

  always_comb begin
    for (int unsigned j = 0; j < 2; j++) begin
      idle_job_o[j] = (state_q == StIdle || job_q != j[0]) && wb_idle_job[j];
    end
  end

  logic unused_ports;
  assign unused_ports = ^{div_e_done, div_e_rem, div_l_done, div_l_quo,
                          div_l_rem[EWidth-1:NcbWidth]};

  // verilog_format: off
`ifndef SYNTHESIS
  // previous cycle's handshakes for the stability checks
  logic           cmd_wait_q;
  mnc_blk_cmd_t   cmd_prev_q;
  logic           done_wait_q;
  mnc_load_done_t done_prev_q;
  logic           req_wait_q;
  mnc_dma_req_t   req_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_wait_q  <= 1'b0;
      done_wait_q <= 1'b0;
      req_wait_q  <= 1'b0;
    end else begin
      cmd_wait_q  <= load_cmd_valid_i && !load_cmd_ready_o;
      done_wait_q <= load_done_valid_o && !load_done_ready_i && !abort_job_i[job_q];
      req_wait_q  <= llr_req_valid_o && !llr_req_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    cmd_prev_q  <= load_cmd_i;
    done_prev_q <= load_done_o;
    req_prev_q  <= llr_req_o;
  end

  a_cmd_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_wait_q |-> load_cmd_valid_i && load_cmd_i == cmd_prev_q);
  a_done_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_wait_q |-> load_done_valid_o && load_done_o == done_prev_q);
  a_req_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_wait_q |-> llr_req_valid_o && llr_req_o == req_prev_q);
  a_data_in_stream: assert property (@(posedge clk_i) disable iff (!rst_ni)
    llr_data_valid_i && llr_data_ready_o |-> stream_open_q);
    a_harq_in_stream: assert property (@(posedge clk_i) disable iff (!rst_ni)
    harq_data_valid_i && harq_data_ready_o |-> harq_open_q);
  // job control never loads the half of a slot that a write-back still reads
  a_wb_not_loading: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_busy && state_q != StIdle && state_q != StDone && wb_busy_slot == slot_q |->
    dual_q && wb_busy_dual && wb_busy_half != half_q);
  a_qm_legal: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_start |-> load_cmd_i.qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8});
  a_ncb_legal: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_start |-> NcbWidth'(load_cmd_i.kprime) + NcbWidth'(load_cmd_i.filler) -
                  (NcbWidth'(load_cmd_i.zc) << 1) <= load_cmd_i.ncb);
  a_dec_not_loading: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ch_rd_en_i && state_q != StIdle && state_q != StDone |-> ch_rd_slot_i != slot_q);
  a_stream_complete: assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StRun && engines_done && beat_take |-> llr_data_i.err);
`endif
// verilog_format: on

endmodule
