module mnc_ratrec
  import mnc_pkg::*;
  import mnc_ratrec_pkg::*;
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
  localparam int unsigned MaxVals = BeatBytes;

  typedef struct packed {
    logic [KeyWidth-1:0]            key;
    logic [ColWidth-1:0]            col;
    logic [BankWidth-1:0]           bank;
    logic [ChunkLanes-1:0]          mask;
    logic [ChunkLanes-1:0][ChW:0]   data;
  } entry_t;

  // block control fields
  ctl_t                     ctl_q;
  state_e                   state_q;
  logic                     job_q;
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
  logic      [  EWidth-1:0] eq_q;
  logic      [         2:0] sidx_q;
  logic                     req_pending_q;
  logic                     stream_open_q;
  logic      [         2:0] phase_q;
  logic      [         1:0] slot_job_q;
  logic                     harq_pending_q;
  logic                     harq_open_q;
  logic      [ByteCntWidth-1:0] llr_bytes_q;
  logic      [ByteCntWidth-1:0] harq_bytes_q;
  logic      [ByteCntWidth-1:0] cut_lo_q;
  logic      [ByteCntWidth-1:0] cut_hi_q;

  assign state_q = ctl_q.state;
  assign job_q = ctl_q.job;
  assign slot_q = ctl_q.slot;
  assign half_q = ctl_q.half;
  assign dual_q = ctl_q.dual;
  assign bg_q = ctl_q.bg;
  assign zc_q = ctl_q.zc;
  assign qm_q = ctl_q.qm;
  assign kf_q = ctl_q.kf;
  assign kfe_q = ctl_q.kfe;
  assign len_q = ctl_q.len;
  assign filler_q = ctl_q.filler;
  assign v_cur_q = ctl_q.v_cur;
  assign eq_q = ctl_q.eq;
  assign sidx_q = ctl_q.sidx;
  assign req_pending_q = ctl_q.req_pending;
  assign stream_open_q = ctl_q.stream_open;
  assign phase_q = ctl_q.phase;
  assign slot_job_q = ctl_q.slot_job;
  assign harq_pending_q = ctl_q.harq_pending;
  assign harq_open_q = ctl_q.harq_open;
  assign llr_bytes_q = ctl_q.llr_bytes;
  assign harq_bytes_q = ctl_q.harq_bytes;
  assign cut_lo_q = ctl_q.cut_lo;
  assign cut_hi_q = ctl_q.cut_hi;

  // the other fields serve the load control alone
  logic unused_ctl;
  assign unused_ctl = ^ctl_q;

  // block control
  logic cmd_start;
  logic clear_start_q;
  logic preload_done;
  logic split_valid;


  // beats from the dma, behind registered handshakes
  logic           llr_valid;
  logic           llr_ready;
  mnc_dma_rdata_t llr_beat;
  logic           llr_perr;
  logic           harq_valid;
  logic           harq_ready;
  mnc_dma_rdata_t harq_beat;
  logic           harq_perr;

  mnc_ratrec_skid #(
    .T       (mnc_dma_rdata_t),
    .VoteBits(2)
  ) u_llr_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (llr_data_valid_i),
    .in_ready_o (llr_data_ready_o),
    .in_data_i  (llr_data_i),
    .out_valid_o(llr_valid),
    .out_ready_i(llr_ready),
    .out_data_o (llr_beat),
    .out_perr_o (llr_perr)
  );

  mnc_ratrec_skid #(
    .T       (mnc_dma_rdata_t),
    .VoteBits(2)
  ) u_harq_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (harq_data_valid_i),
    .in_ready_o (harq_data_ready_o),
    .in_data_i  (harq_data_i),
    .out_valid_o(harq_valid),
    .out_ready_i(harq_ready),
    .out_data_o (harq_beat),
    .out_perr_o (harq_perr)
  );

  // split stage registers
  typedef struct packed {
    logic [NumStreams-1:0][MaxVals-1:0][ChW:0]   vals;
    logic [NumStreams-1:0][ByteCntWidth-1:0]     cnt;
    logic [1:0][NumStreams-1:0][ByteCntWidth-1:0] cnt_copy;
  } split_t;

  split_t                                  split_q;
  logic                                    split_valid_d;
  logic                                    split_ready;
  logic                                    split_take;
  logic                                    split_load;
  logic                                    unused_split_mismatch;
  logic   [NumStreams-1:0][ByteCntWidth-1:0] split_cnt;

  // checking copy of the split stage
  typedef struct packed {
    logic [NumStreams-1:0][MaxVals-1:0][ChW:0] vals;
    logic [NumStreams-1:0][ByteCntWidth-1:0]   cnt;
  } split_copy_t;

  split_copy_t                                        split_copy_q;
  logic        [NumStreams-1:0][     MaxVals-1:0][ChW:0] check_vals;
  logic        [NumStreams-1:0][ByteCntWidth-1:0]        check_cnt;
  logic                                               split_mismatch_q;

  // stream engines
  logic   [NumStreams-1:0]                            init;
  logic   [NumStreams-1:0]                            active;
  logic                                               engines_ready;
  logic                                               engines_done;
  logic                                               engines_err;
  logic                                               engines_flush;
  logic                                               beat_take;
  logic                                               beat_load;
  logic   [  NcbWidth-1:0]                            init_k;
  logic   [NumStreams-1:0][     MaxVals-1:0][  ChW:0] gather_vals;
  logic   [NumStreams-1:0][ByteCntWidth-1:0]          gather_cnt;
  entry_t                                             grant_entry;
  logic                                               grant_par;
  logic                                               load_perr;
  logic                                               llr_perr_q;
  logic                                               harq_perr_q;
  logic                                               grant_valid;
  logic                                               grant_ready;
  logic                                               grant_en;

  logic                                               in_preload;
  logic                                               harq_take;
  logic                                               upset;

  assign in_preload = state_q == StPreInit || state_q == StPreRun;

  // The split's source and the engines' value count follow the state a cycle late, to keep the
  // state decode off the chunk arbiter and the split register. Neither is used in the first
  // cycle of a state that changes them, because StPreRun always follows StPreInit and StRun
  // follows StStreams, and no stream runs before its init.
  typedef struct packed {
    logic              preload;
    logic [EWidth-1:0] eq;
  } mode_t;

  mode_t mode_q;
  mode_t mode_d;
  logic  unused_mode_mismatch;

  assign mode_d.preload = in_preload;
  assign mode_d.eq      = in_preload ? EWidth'(len_q) : eq_q;

  mnc_tmr_reg #(
    .T(mode_t)
  ) u_mode (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (mode_d),
    .q_o       (mode_q),
    .mismatch_o(unused_mode_mismatch)
  );

  // a beat with a parity error may still be loaded, because the block is flushed a cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      llr_perr_q  <= 1'b0;
      harq_perr_q <= 1'b0;
    end else begin
      llr_perr_q  <= beat_take && llr_perr && state_q != StDrain;
      harq_perr_q <= harq_take && harq_perr && state_q != StDrain;
    end
  end

  assign upset = engines_err || llr_perr_q || harq_perr_q || load_perr || split_mismatch_q;
  assign engines_flush = cmd_start || preload_done ||
                         (state_q != StIdle && state_q != StDrain && state_q != StDone &&
                          (abort_job_i[job_q] || (beat_take && llr_beat.err) ||
                           (harq_take && harq_beat.err) || upset));
  assign init_k = (v_cur_q < kf_q) ? v_cur_q : v_cur_q + filler_q;
  assign grant_en = state_q == StRun || state_q == StPreRun;

  for (genvar s = 0; s < NumStreams; s++) begin : g_init
    assign init[s]   = state_q == StPreInit || (state_q == StStreams && sidx_q == 3'(s));
    assign active[s] = in_preload ? s == 0 : 4'(s) < qm_q;
  end

  mnc_ratrec_engines #(
    .Cfg    (Cfg),
    .entry_t(entry_t)
  ) u_engines (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (engines_flush),
    .zc_i         (zc_q),
    .dual_i       (dual_q),
    .half_i       (half_q),
    .skip_en_i    (filler_q != '0),
    .kf_i         (kf_q),
    .len_i        (len_q),
    .kb_col_i     (bg_q ? ColWidth'(InfoColsBg2) : ColWidth'(InfoColsBg1)),
    .eq_i         (mode_q.eq),
    .init_i       (init),
    .active_i     (active),
    .v_i          (in_preload ? '0 : v_cur_q),
    .k_i          (in_preload ? ((kf_q != '0) ? '0 : filler_q) : init_k),
    .ready_o      (engines_ready),
    .load_i       (beat_load),
    .vals_i       (split_q.vals),
    .cnt_i        (split_cnt),
    .grant_en_i   (grant_en),
    .grant_valid_o(grant_valid),
    .grant_ready_i(grant_ready),
    .grant_o      (grant_entry),
    .grant_par_o  (grant_par),
    .done_o       (engines_done),
    .err_o        (engines_err)
  );

  // byte p of the block goes to stream p mod Qm
  logic [2:0] phase_next;
  logic [2:0] unused_check_phase;

  mnc_ratrec_split #(
    .Cfg       (Cfg),
    .NumStreams(NumStreams)
  ) u_split (
    .preload_i   (mode_q.preload),
    .qm_i        (qm_q),
    .phase_i     (phase_q),
    .llr_bytes_i (llr_bytes_q),
    .harq_bytes_i(harq_bytes_q),
    .cut_lo_i    (cut_lo_q),
    .cut_hi_i    (cut_hi_q),
    .llr_data_i  (llr_beat.data),
    .harq_data_i (harq_beat.data),
    .vals_o      (gather_vals),
    .cnt_o       (gather_cnt),
    .phase_next_o(phase_next)
  );

  // The saturation and the gather are built twice, because the values get their parity inside
  // the split. The copy keeps its hierarchy so that synthesis cannot merge it with the split, and
  // it is registered beside split_q and compared a cycle later, to keep the comparison off the
  // split path.
  (* keep_hierarchy *)
  mnc_ratrec_split #(
    .Cfg       (Cfg),
    .NumStreams(NumStreams)
  ) u_split_check (
    .preload_i   (mode_q.preload),
    .qm_i        (qm_q),
    .phase_i     (phase_q),
    .llr_bytes_i (llr_bytes_q),
    .harq_bytes_i(harq_bytes_q),
    .cut_lo_i    (cut_lo_q),
    .cut_hi_i    (cut_hi_q),
    .llr_data_i  (llr_beat.data),
    .harq_data_i (harq_beat.data),
    .vals_o      (check_vals),
    .cnt_o       (check_cnt),
    .phase_next_o(unused_check_phase)
  );

  // split stage, a register between the split and the engines; the values carry their parity,
  // the counts and the valid flag are held three times

  assign split_take  = split_valid && engines_ready && !abort_job_i[job_q] &&
                       (state_q == StRun || state_q == StPreRun);
  assign split_ready = !split_valid || split_take;

  assign llr_ready  = (state_q == StRun && split_ready) ||
                      (state_q == StDrain && stream_open_q && !req_pending_q);
  assign harq_ready = (state_q == StPreRun && split_ready) ||
                      (state_q == StDrain && harq_open_q && !harq_pending_q);
  assign beat_take  = llr_valid && llr_ready;
  assign harq_take  = harq_valid && harq_ready;
  assign split_load = !abort_job_i[job_q] &&
                      ((beat_take && state_q == StRun && !llr_beat.err) ||
                       (harq_take && state_q == StPreRun && !harq_beat.err));
  assign beat_load  = split_take;

  always_comb begin
    split_valid_d = split_valid;
    if (engines_flush) begin
      split_valid_d = 1'b0;
    end else if (split_load) begin
      split_valid_d = 1'b1;
    end else if (split_take) begin
      split_valid_d = 1'b0;
    end
  end

  mnc_tmr_reg #(
    .T(logic)
  ) u_split_valid (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (split_valid_d),
    .q_o       (split_valid),
    .mismatch_o(unused_split_mismatch)
  );

  always_ff @(posedge clk_i) begin
    if (split_load) begin
      split_q.vals     <= gather_vals;
      split_q.cnt      <= gather_cnt;
      split_q.cnt_copy <= {2{gather_cnt}};
    end
  end

  assign split_cnt = (split_q.cnt & split_q.cnt_copy[0]) | (split_q.cnt & split_q.cnt_copy[1]) |
                     (split_q.cnt_copy[0] & split_q.cnt_copy[1]);

  always_ff @(posedge clk_i) begin
    if (split_load) begin
      split_copy_q.vals <= check_vals;
      split_copy_q.cnt  <= check_cnt;
    end
  end

  // the counts are compared after their vote, so a flip of one count copy stays masked
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_mismatch_q <= 1'b0;
    end else begin
      split_mismatch_q <= split_valid &&
                          (split_q.vals != split_copy_q.vals || split_cnt != split_copy_q.cnt);
    end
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
    .rmw_par_i            (grant_par),
    .rmw_busy_o           (rmw_busy),
    .load_job_i           (job_q),
    .slot_job_i           (slot_job_q),
    .load_uncorrectable_o (load_uncorrectable),
    .load_perr_o          (load_perr),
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

  // load control
  mnc_ratrec_load u_load (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .load_cmd_valid_i    (load_cmd_valid_i),
    .load_cmd_ready_o    (load_cmd_ready_o),
    .load_cmd_i          (load_cmd_i),
    .load_done_valid_o   (load_done_valid_o),
    .load_done_ready_i   (load_done_ready_i),
    .load_done_o         (load_done_o),
    .llr_req_valid_o     (llr_req_valid_o),
    .llr_req_ready_i     (llr_req_ready_i),
    .llr_req_o           (llr_req_o),
    .harq_req_valid_o    (harq_req_valid_o),
    .harq_req_ready_i    (harq_req_ready_i),
    .harq_req_o          (harq_req_o),
    .abort_job_i         (abort_job_i),
    .beat_take_i         (beat_take),
    .llr_last_i          (llr_beat.last),
    .llr_err_i           (llr_beat.err),
    .harq_take_i         (harq_take),
    .harq_last_i         (harq_beat.last),
    .harq_err_i          (harq_beat.err),
    .phase_next_i        (phase_next),
    .upset_i             (upset),
    .load_uncorrectable_i(load_uncorrectable),
    .engines_done_i      (engines_done),
    .buf_busy_i          (clear_busy || rmw_busy),
    .split_valid_i       (split_valid),
    .cmd_start_o         (cmd_start),
    .clear_start_o       (clear_start_q),
    .preload_done_o      (preload_done),
    .ctl_o               (ctl_q)
  );

  // harq write-back
  logic [1:0] wb_idle_job;
  logic       wb_busy_dual;
  logic       wb_busy_half;

  logic           wb_beat_valid;
  logic           wb_beat_ready;
  mnc_dma_wdata_t wb_beat;
  mnc_dma_wdata_t wb_out;
  logic           wb_beat_perr;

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
    .data_valid_o      (wb_beat_valid),
    .data_ready_i      (wb_beat_ready),
    .data_o            (wb_beat),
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
    .beat_perr_i       (wb_data_valid_o && wb_data_ready_i && wb_beat_perr),
    .busy_dual_o       (wb_busy_dual),
    .busy_half_o       (wb_busy_half),
    .abort_job_i       (abort_job_i),
    .idle_job_o        (wb_idle_job)
  );

  mnc_ratrec_skid #(
    .T       (mnc_dma_wdata_t),
    .VoteBits(1)
  ) u_wb_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (wb_beat_valid),
    .in_ready_o (wb_beat_ready),
    .in_data_i  (wb_beat),
    .out_valid_o(wb_data_valid_o),
    .out_ready_i(wb_data_ready_i),
    .out_data_o (wb_out),
    .out_perr_o (wb_beat_perr)
  );

  // a word that failed its parity is written as zeros
  always_comb begin
    wb_data_o = wb_out;
    if (wb_beat_perr) begin
      wb_data_o.data = '0;
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < 2; j++) begin
      idle_job_o[j] = (state_q == StIdle || job_q != j[0]) && wb_idle_job[j];
    end
  end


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
    cmd_wait_q |-> (load_cmd_valid_i && load_cmd_i == cmd_prev_q) || abort_job_i[cmd_prev_q.job]);
  a_done_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_wait_q |-> load_done_valid_o && load_done_o == done_prev_q);
  a_req_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_wait_q |-> llr_req_valid_o && llr_req_o == req_prev_q);
  a_data_in_stream: assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_take |-> stream_open_q);
  a_harq_in_stream: assert property (@(posedge clk_i) disable iff (!rst_ni)
    harq_take |-> harq_open_q);
  // A write-back never reads the half of a slot that is being loaded. The busy flag is not
  // enough, because an aborted write-back stays busy for its zero beats after its last read.
  a_wb_not_loading: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_rd_valid && state_q != StIdle && state_q != StDone && wb_rd_slot == slot_q |->
    dual_q && wb_busy_dual && wb_busy_half != half_q);
  a_qm_legal: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_start |-> load_cmd_i.qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8});
  a_ncb_legal: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_start |-> NcbWidth'(load_cmd_i.kprime) + NcbWidth'(load_cmd_i.filler) -
                  (NcbWidth'(load_cmd_i.zc) << 1) <= load_cmd_i.ncb);
  a_dec_not_loading: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ch_rd_en_i && state_q != StIdle && state_q != StDone |-> ch_rd_slot_i != slot_q);
  a_stream_complete: assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StRun && engines_done && beat_take |-> llr_beat.err);

  // chunk writes held off by the clear of the slot, in the preload and the load
  c_slot_write_held_preload: cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StPreRun && grant_valid && !grant_ready);
  c_slot_write_held_load: cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StRun && grant_valid && !grant_ready);
  // write-back beats held off by the DMA
  c_wb_data_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
    wb_data_valid_o && !wb_data_ready_i);
`endif
// verilog_format: on

endmodule
