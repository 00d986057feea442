module mnc_dec_ctl
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  parameter int unsigned PosWidth = 5,
  parameter int unsigned CountWidth = 8,
  localparam int unsigned ZMax = Cfg.ZMax,
  localparam int unsigned QAddrWidth = $clog2(Cfg.QFifoDepth),
  localparam int unsigned EdgeWidth = $clog2(EdgesBg1)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  mnc_ctrl_t                       ctrl_i,
  // job control
  input  logic                            cmd_valid_i,
  output logic                            cmd_ready_o,
  input  mnc_blk_cmd_t                    cmd_i,
  output logic                            done_valid_o,
  input  logic                            done_ready_i,
  output mnc_dec_done_t                   done_o,
  // schedule
  output logic                            sched_cmd_valid_o,
  input  logic                            sched_cmd_ready_i,
  output mnc_sched_cmd_t                  sched_cmd_o,
  output logic [1:0][NumColsMax-1:0]      sched_col_active_o,
  input  logic                            edge_valid_i,
  output logic                            edge_ready_o,
  input  mnc_edge_t                       edge_i,
  output logic                            sched_stop_o,
  // channel buffer
  input  logic [1:0][1:0][NumColsMax-1:0] ch_active_i,
  output logic                            ch_rd_en_o,
  output logic                            ch_rd_slot_o,
  output logic [ColWidth-1:0]             ch_rd_col_o,
  input  logic                            ch_rd_err_i,
  // hard decisions
  output logic                            hd_valid_o,
  input  logic                            hd_ready_i,
  output mnc_hd_ctl_t                     hd_ctl_o,
  output logic [ZMax-1:0]                 hd_bits_o,
  input  logic [1:0]                      abort_job_i,
  output logic [1:0]                      idle_job_o,
  output mnc_err_t                        err_o,
  // datapath control
  output logic [ZcWidth-1:0]              zc_o,
  output logic                            dual_o,
  output logic                            p_rd_en_o,
  output logic [ColWidth-1:0]             p_rd_col_o,
  output logic [1:0]                      src_p_o,
  output logic [1:0]                      src_ch_o,
  input  logic [1:0]                      p_par_err_i,
  output logic                            shift_valid_o,
  output logic [1:0][ShiftWidth-1:0]      shift_o,
  input  logic                            shift_valid_i,
  output logic                            rec_rd_en_o,
  output logic [LayerWidth-1:0]           rec_rd_layer_o,
  output logic [EdgeWidth-1:0]            sign_rd_edge_o,
  output logic [1:0]                      old_valid_o,
  output logic [PosWidth-1:0]             old_pos_o,
  input  logic [1:0]                      rec_par_err_i,
  output logic                            cnu_valid_o,
  output logic                            cnu_first_o,
  output logic [PosWidth-1:0]             cnu_pos_o,
  input  logic [ZMax-1:0]                 hd_bits_i,
  output logic                            q_push_o,
  output logic [QAddrWidth-1:0]           q_push_addr_o,
  output logic                            norm_o,
  output logic [1:0][AlphaWidth-1:0]      alpha_o,
  output logic [1:0]                      rec_we_o,
  output logic [LayerWidth-1:0]           rec_wr_layer_o,
  output logic                            q_pop_o,
  output logic [QAddrWidth-1:0]           q_pop_addr_o,
  output logic                            wr_valid_o,
  output logic                            wr_first_o,
  output logic [PosWidth-1:0]             wr_pos_o,
  output logic [ColWidth-1:0]             wr_col_o,
  output logic [EdgeWidth-1:0]            wr_edge_o,
  output logic [1:0]                      wr_we_o,
  input  logic                            q_par_err_i,
  input  logic [1:0]                      flip_i,
  input  logic [1:0][CountWidth-1:0]      fail_count_i
);

  // pipeline distances, in cycles after issue
  localparam int unsigned CnuStage = 2 + ShiftLatency;
  localparam int unsigned LandOffset = CnuStage;
  localparam int unsigned IterGap = 2;
  localparam int unsigned TimeWidth = 10;
  localparam int unsigned NumSlots = 4;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned HdDepth = 6;
  localparam int unsigned HdCountWidth = $clog2(HdDepth + 1);

  typedef enum logic [2:0] {
    StIdle,
    StStart,
    StRun,
    StReadout,
    StDone
  } state_e;

  typedef struct packed {
    logic                       valid;
    logic                       readout;
    logic [ColWidth-1:0]        col;
    logic [ShiftWidth-1:0]      shift;
    logic [1:0][ShiftWidth-1:0] rot;
    logic [1:0]                 src_p;
    logic [1:0]                 src_ch;
    logic [LayerWidth-1:0]      layer;
    logic [PosWidth-1:0]        pos;
    logic [EdgeWidth-1:0]       edge_index;
    logic                       first;
    logic                       last;
    logic                       iter_last;
    logic [1:0]                 deg_class;
    logic [1:0]                 half_active;
    logic [SlotWidth-1:0]       slot;
    logic [1:0]                 old_valid;
  } stage_t;

  typedef struct packed {
    logic                 job;
    logic [CbWidth-1:0]   cb;
    logic                 bg;
    logic [ZcWidth-1:0]   zc;
    logic [IterWidth-1:0] max_iter;
    logic                 early_term;
    logic                 slot;
    logic                 dual;
    logic                 hd_buf;
  } block_t;

  typedef struct packed {
    mnc_hd_ctl_t     ctl;
    logic [ZMax-1:0] bits;
  } hd_t;

  state_e               state_q;
  block_t               cmd_q;
  logic                 abort_pending_q;
  logic [TimeWidth-1:0] now_q;
  logic                 block_start;
  logic                 start_q;
  logic                 flush;

  // block command
  logic cmd_fire;
  logic abort_now;

  assign cmd_ready_o = state_q == StIdle && !abort_job_i[cmd_i.job];
  assign cmd_fire    = cmd_valid_i && cmd_ready_o;
  assign block_start = state_q == StStart && start_q;
  assign abort_now   = state_q != StIdle && abort_job_i[cmd_q.job];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else if (cmd_fire) begin
      cmd_q <= '{
        job: cmd_i.job,
        cb: cmd_i.cb,
        bg: cmd_i.bg,
        zc: cmd_i.zc,
        max_iter: cmd_i.max_iter,
        early_term: cmd_i.early_term,
        slot: cmd_i.slot,
        dual: cmd_i.dual,
        hd_buf: cmd_i.hd_buf
      };
    end
  end

  // block state is cleared in the first start cycle, once the command is held
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
    end else begin
      start_q <= cmd_fire;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + TimeWidth'(1);
    end
  end

  assign zc_o               = cmd_q.zc;
  assign dual_o             = cmd_q.dual;
  assign sched_cmd_valid_o  = state_q == StStart;
  assign sched_cmd_o.bg     = cmd_q.bg;
  assign sched_cmd_o.zc     = cmd_q.zc;
  assign sched_cmd_o.dual   = cmd_q.dual;
  assign sched_col_active_o = ch_active_i[cmd_q.slot];
  assign sched_stop_o       = !(state_q == StStart || state_q == StRun);

  for (genvar j = 0; j < 2; j++) begin : g_idle
    assign idle_job_o[j] = state_q == StIdle || cmd_q.job != 1'(j);
  end

  // edge buffer
  // Edges wait in a two-entry buffer, so that edge_ready does not depend on
  // the hazard check of the edge it takes. It is emptied outside StRun, which
  // drops the edges of an iteration that is not run.
  logic       head_valid;
  mnc_edge_t  head;
  logic       buf_ready;
  logic [1:0] buf_count;
  logic       issue;

  mnc_fifo #(
    .T    (mnc_edge_t),
    .Depth(2)
  ) u_edge_buf (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (state_q != StRun),
    .in_valid_i (edge_valid_i),
    .in_ready_o (buf_ready),
    .in_data_i  (edge_i),
    .out_valid_o(head_valid),
    .out_ready_i(issue),
    .out_data_o (head),
    .count_o    (buf_count)
  );

  assign edge_ready_o = (state_q == StRun) ? buf_ready : 1'b1;

  // column lookup for the edge at the head of the stream or the read-out column
  logic [ColWidth-1:0]        ro_col_q;
  logic [ColWidth-1:0]        look_col;
  logic [1:0]                 look_written;
  logic [1:0][ShiftWidth-1:0] look_offset;
  logic                       look_par_err;
  logic [ShiftWidth-1:0]      look_shift;
  logic [1:0][ShiftWidth-1:0] look_rot;
  logic [1:0]                 look_src_p;
  logic [1:0]                 look_src_ch;

  assign look_col   = (state_q == StReadout) ? ro_col_q : head.col;
  assign look_shift = (state_q == StReadout) ? '0 : head.shift;

  // rotation still to apply is (s - r) mod Zc, both below Zc
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      int unsigned t;
      logic [ShiftWidth:0] diff;
      t = (h == 1 && cmd_q.dual) ? 1 : 0;
      diff = {1'b0, look_shift} - {1'b0, look_offset[t]};
      if (!look_written[t]) begin
        look_rot[h] = look_shift;
      end else if (diff[ShiftWidth]) begin
        look_rot[h] = diff[ShiftWidth-1:0] + ShiftWidth'(cmd_q.zc);
      end else begin
        look_rot[h] = diff[ShiftWidth-1:0];
      end
      look_src_p[h]  = look_written[t];
      look_src_ch[h] = !look_written[t] && look_col >= ColWidth'(2);
    end
  end

  // issue
  logic                        ro_issue;
  logic                        hazard;
  logic                        unbased;
  logic                        last_gate_q;
  logic [TimeWidth-1:0]        last_earliest_q;
  logic [TimeWidth-1:0]        last_wait;
  logic                        stall_last;
  logic                        stall_credit;
  logic [PosWidth-1:0]         pos_q;
  logic [PosWidth-1:0]         issue_pos;
  logic [EdgeWidth-1:0]        edge_index_q;
  logic                        iter_start_q;
  logic [EdgeWidth-1:0]        issue_edge_index;
  logic [SlotWidth-1:0]        slot_q;
  logic                        first_iter_q;
  logic                        sched_err;

  assign last_wait    = now_q - last_earliest_q;
  assign stall_last   = head.layer_last && last_gate_q && last_wait[TimeWidth-1];
  assign sched_err    = state_q == StRun && head_valid && head.err;
  assign issue        = state_q == StRun && head_valid && !head.err && !hazard
                     && !stall_last && !stall_credit;
  assign issue_pos    = head.layer_first ? '0 : pos_q + PosWidth'(1);
  assign issue_edge_index = iter_start_q ? '0 : edge_index_q + EdgeWidth'(1);

  assign ch_rd_en_o   = (issue || ro_issue) && look_src_ch != 2'b00;
  assign ch_rd_slot_o = cmd_q.slot;
  assign ch_rd_col_o  = look_col;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_gate_q     <= 1'b0;
      last_earliest_q <= '0;
      pos_q           <= '0;
      edge_index_q    <= '0;
      iter_start_q    <= 1'b1;
      slot_q          <= '0;
      first_iter_q    <= 1'b0;
    end else if (block_start) begin
      last_gate_q  <= 1'b0;
      iter_start_q <= 1'b1;
      slot_q       <= '0;
      first_iter_q <= 1'b1;
    end else begin
      // the gate opens for good once its cycle is reached, so a long gap in
      // the edge stream cannot wrap the cycle comparison
      if (last_gate_q && !last_wait[TimeWidth-1]) begin
        last_gate_q <= 1'b0;
      end
      if (issue) begin
        pos_q        <= issue_pos;
        edge_index_q <= issue_edge_index;
        iter_start_q <= head.iter_last;
        if (head.iter_last) begin
          first_iter_q <= 1'b0;
        end
        if (head.layer_last) begin
          last_gate_q     <= 1'b1;
          last_earliest_q <= now_q + TimeWidth'(issue_pos) + TimeWidth'(1)
                         + (head.iter_last ? TimeWidth'(IterGap) : '0);
          slot_q          <= slot_q + SlotWidth'(1);
        end
      end
    end
  end

  // read pipeline
  stage_t s0;
  stage_t s1_q;
  stage_t s2_q;
  stage_t s3_q;
  stage_t s4_q;
  logic [1:0] s2_rec_valid;

  always_comb begin
    s0.valid       = issue || ro_issue;
    s0.readout     = ro_issue;
    s0.col         = look_col;
    s0.shift       = head.shift;
    s0.rot         = look_rot;
    s0.src_p       = look_src_p;
    s0.src_ch      = look_src_ch;
    s0.layer       = head.layer;
    s0.pos         = issue_pos;
    s0.edge_index  = issue_edge_index;
    s0.first       = head.layer_first;
    s0.last        = head.layer_last;
    s0.iter_last   = head.iter_last;
    s0.deg_class   = head.deg_class;
    s0.half_active = head.half_active;
    s0.slot        = slot_q;
    s0.old_valid   = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
      s4_q <= '0;
    end else if (flush) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
      s4_q <= '0;
    end else begin
      s1_q <= s0;
      s2_q <= s1_q;
      s3_q <= s2_q;
      s3_q.old_valid <= cmd_q.dual ? s2_rec_valid : {2{s2_rec_valid[0]}};
      s4_q <= s3_q;
    end
  end

  logic s2_edge;
  logic s3_edge;
  logic s4_edge;

  assign s2_edge = s2_q.valid && !s2_q.readout;
  assign s3_edge = s3_q.valid && !s3_q.readout;
  assign s4_edge = s4_q.valid && !s4_q.readout;

  assign p_rd_en_o      = s1_q.valid && s1_q.src_p != 2'b00;
  assign p_rd_col_o     = s1_q.col;
  assign src_p_o        = s2_q.src_p;
  assign src_ch_o       = s2_q.src_ch;
  assign shift_valid_o  = s2_q.valid;
  assign shift_o        = s2_q.rot;
  assign rec_rd_en_o    = s2_edge;
  assign rec_rd_layer_o = s2_q.layer;
  assign sign_rd_edge_o = s2_q.edge_index;
  assign old_valid_o    = s3_edge ? s3_q.old_valid : 2'b00;
  assign old_pos_o      = s3_q.pos;
  assign cnu_valid_o    = s4_edge;
  assign cnu_first_o    = s4_q.first;
  assign cnu_pos_o      = s4_q.pos;

  // write sequencer
  // A layer's pops start when its last edge is one stage before the check-node
  // update, so that its first write meets the normalization.
  logic [1:0]            running;
  logic [1:0]            layer_we;
  logic [LayerWidth-1:0] wr_layer;
  logic [SlotWidth-1:0]  wr_slot;
  logic                  wr_valid;
  logic [PosWidth-1:0]   wr_pos;
  logic [ColWidth-1:0]   wr_col;
  logic [ShiftWidth-1:0] wr_shift;
  logic                  norm;
  logic                  count;
  logic [1:0]            count_we;
  logic                  count_core;
  logic                  decide;

  mnc_dec_wseq #(
    .QFifoDepth(Cfg.QFifoDepth),
    .PosWidth  (PosWidth),
    .SlotWidth (SlotWidth)
  ) u_wseq (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .flush_i           (flush),
    .dual_i            (cmd_q.dual),
    .running_i         (running),
    .issue_i           (issue),
    .full_o            (stall_credit),
    .push_i            (s4_edge),
    .push_col_i        (s4_q.col),
    .push_shift_i      (s4_q.shift),
    .push_edge_i       (s4_q.edge_index),
    .push_addr_o       (q_push_addr_o),
    .last_i            (s3_edge && s3_q.last),
    .last_layer_i      (s3_q.layer),
    .last_half_active_i(s3_q.half_active),
    .last_slot_i       (s3_q.slot),
    .last_iter_last_i  (s3_q.iter_last),
    .last_pos_i        (s3_q.pos),
    .pop_o             (q_pop_o),
    .pop_addr_o        (q_pop_addr_o),
    .layer_o           (wr_layer),
    .slot_o            (wr_slot),
    .we_o              (layer_we),
    .wr_valid_o        (wr_valid),
    .wr_first_o        (wr_first_o),
    .wr_pos_o          (wr_pos),
    .wr_col_o          (wr_col),
    .wr_shift_o        (wr_shift),
    .wr_edge_o         (wr_edge_o),
    .count_o           (count),
    .count_we_o        (count_we),
    .count_core_o      (count_core),
    .decide_o          (decide)
  );

  assign q_push_o       = s4_edge;
  assign norm           = s4_edge && s4_q.last;
  assign norm_o         = norm;
  assign rec_we_o       = layer_we;
  assign rec_wr_layer_o = wr_layer;
  assign wr_valid_o     = wr_valid;
  assign wr_pos_o       = wr_pos;
  assign wr_col_o       = wr_col;
  assign wr_we_o        = layer_we;

  // The alpha of a layer is registered when its last edge is one stage before
  // the check-node update, from the bin that holds in the next cycle, because
  // it fans out to every lane's normalization. Full mode takes half 0's bin
  // for every lane.
  logic [1:0][1:0]            bin_next;
  logic [1:0][AlphaWidth-1:0] alpha_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alpha_q <= '0;
    end else if (s3_edge && s3_q.last) begin
      alpha_q[0] <= ctrl_i.alpha[s3_q.deg_class][bin_next[0]];
      alpha_q[1] <= ctrl_i.alpha[s3_q.deg_class][cmd_q.dual ? bin_next[1] : bin_next[0]];
    end
  end

  assign alpha_o = alpha_q;

  // offset tables and scoreboard
  mnc_dec_tables u_tables (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .clear_i         (block_start),
    .look_col_i      (look_col),
    .written_o       (look_written),
    .offset_o        (look_offset),
    .par_err_o       (look_par_err),
    .update_i        (wr_valid),
    .update_col_i    (wr_col),
    .update_we_i     (layer_we),
    .update_offset_i (wr_shift),
    .rec_look_layer_i(s2_q.layer),
    .rec_valid_o     (s2_rec_valid),
    .rec_set_i       (norm),
    .rec_set_layer_i (wr_layer),
    .rec_set_we_i    (layer_we)
  );

  logic                 sb_pending;
  logic [TimeWidth-1:0] sb_land;

  mnc_dec_sb #(
    .PosWidth (PosWidth),
    .TimeWidth(TimeWidth),
    .NumSlots (NumSlots)
  ) u_sb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (block_start || flush),
    .now_i       (now_q),
    .look_col_i  (head.col),
    .pending_o   (sb_pending),
    .land_o      (sb_land),
    .hazard_o    (hazard),
    .unbased_o   (unbased),
    .issue_i     (issue),
    .issue_col_i (head.col),
    .issue_slot_i(slot_q),
    .issue_pos_i (issue_pos),
    .base_set_i  (issue && head.layer_last),
    .base_slot_i (slot_q),
    .base_time_i (now_q + TimeWidth'(LandOffset)),
    .land_i      (wr_valid),
    .land_col_i  (wr_col),
    .land_slot_i (wr_slot),
    .land_pos_i  (wr_pos)
  );

  // iteration results
  logic [1:0]                 flip_seen;
  logic [1:0][CountWidth-1:0] fail_count;
  logic [1:0][IterWidth-1:0]  iters;
  logic [1:0]                 converged;
  logic                       finish;

  always_comb begin
    if (cmd_q.dual) begin
      flip_seen = flip_i & layer_we & {2{wr_valid}};
    end else begin
      flip_seen = {1'b0, wr_valid && layer_we[0] && flip_i != 2'b00};
    end
    fail_count[0] = count_we[0] ? fail_count_i[0] : '0;
    fail_count[1] = (cmd_q.dual ? count_we[1] : count_we[0]) ? fail_count_i[1] : '0;
  end

  mnc_dec_iter #(
    .CountWidth(CountWidth)
  ) u_iter (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (block_start),
    .dual_i        (cmd_q.dual),
    .zc_i          (cmd_q.zc),
    .max_iter_i    (cmd_q.max_iter),
    .early_term_i  (cmd_q.early_term),
    .thresh_i      (ctrl_i.thresh),
    .layer_i       (issue && head.layer_last && first_iter_q),
    .layer_active_i(cmd_q.dual ? head.half_active : {1'b0, head.half_active[0]}),
    .layers_done_i (issue && head.iter_last && first_iter_q),
    .flip_i        (flip_seen),
    .fail_i        (count),
    .fail_count_i  (fail_count),
    .fail_core_i   (count_core),
    .decide_i      (decide),
    .running_o     (running),
    .finish_o      (finish),
    .bin_next_o    (bin_next),
    .iters_o       (iters),
    .converged_o   (converged)
  );

  // read-out of the information columns, credited against the output FIFO
  logic [ColWidth-1:0]     info_cols;
  logic                    ro_all_issued;
  logic [HdCountWidth-1:0] hd_count;
  logic [2:0]              ro_in_flight;
  logic                    hd_push;
  logic                    hd_in_ready;
  hd_t                     hd_in;
  hd_t                     hd_out;

  assign info_cols     = cmd_q.bg ? ColWidth'(InfoColsBg2) : ColWidth'(InfoColsBg1);
  assign ro_all_issued = ro_col_q == info_cols;
  assign ro_in_flight  = 3'(s1_q.valid && s1_q.readout) + 3'(s2_q.valid && s2_q.readout)
                       + 3'(s3_q.valid && s3_q.readout) + 3'(s4_q.valid && s4_q.readout);
  assign ro_issue      = state_q == StReadout && !ro_all_issued
                      && 32'(hd_count) + 32'(ro_in_flight) < HdDepth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ro_col_q <= '0;
    end else if (state_q != StReadout) begin
      ro_col_q <= '0;
    end else if (ro_issue) begin
      ro_col_q <= ro_col_q + ColWidth'(1);
    end
  end

  assign hd_push         = s4_q.valid && s4_q.readout;
  assign hd_in.ctl.buf_sel = cmd_q.hd_buf;
  assign hd_in.ctl.col   = s4_q.col;
  assign hd_in.ctl.last  = s4_q.col == info_cols - ColWidth'(1);
  assign hd_in.bits      = hd_bits_i;

  mnc_fifo #(
    .T    (hd_t),
    .Depth(HdDepth)
  ) u_hd_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (abort_now),
    .in_valid_i (hd_push),
    .in_ready_o (hd_in_ready),
    .in_data_i  (hd_in),
    .out_valid_o(hd_valid_o),
    .out_ready_i(hd_ready_i),
    .out_data_o (hd_out),
    .count_o    (hd_count)
  );

  assign hd_ctl_o  = hd_out.ctl;
  assign hd_bits_o = hd_out.bits;

  // faults
  logic       fault;
  mnc_fault_e fault_kind;
  logic       parity_fault;
  logic       stopped;
  logic       done_fault_q;
  mnc_fault_e done_kind_q;

  always_comb begin
    parity_fault = (issue || ro_issue) && look_par_err;
    parity_fault |= s2_q.valid && (p_par_err_i & s2_q.src_p) != 2'b00;
    parity_fault |= s3_edge && (rec_par_err_i & s3_q.old_valid) != 2'b00;
    parity_fault |= wr_valid && q_par_err_i;
    fault = state_q inside {StRun, StReadout}
         && (parity_fault || sched_err || (s2_q.valid && s2_q.src_ch != 2'b00 && ch_rd_err_i));
    if (parity_fault) begin
      fault_kind = FaultParity;
    end else if (sched_err) begin
      fault_kind = FaultSchedErr;
    end else begin
      fault_kind = FaultEccUncorr;
    end
  end

  assign stopped = finish;
  assign flush   = abort_now || fault || (state_q == StRun && stopped) || block_start;

  // state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= StIdle;
      abort_pending_q <= 1'b0;
      done_fault_q    <= 1'b0;
      done_kind_q     <= FaultNone;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (cmd_fire) begin
            state_q         <= StStart;
            abort_pending_q <= 1'b0;
            done_fault_q    <= 1'b0;
            done_kind_q     <= FaultNone;
          end
        end
        StStart: begin
          // the schedule command is never withdrawn, so an abort waits for its handshake
          if (abort_job_i[cmd_q.job]) begin
            abort_pending_q <= 1'b1;
          end
          if (sched_cmd_ready_i) begin
            state_q <= (abort_pending_q || abort_job_i[cmd_q.job]) ? StIdle : StRun;
          end
        end
        StRun: begin
          if (abort_now) begin
            state_q <= StIdle;
          end else if (fault) begin
            state_q      <= StDone;
            done_fault_q <= 1'b1;
            done_kind_q  <= fault_kind;
          end else if (stopped) begin
            state_q <= StReadout;
          end
        end
        StReadout: begin
          if (abort_now) begin
            state_q <= StIdle;
          end else if (fault) begin
            state_q      <= StDone;
            done_fault_q <= 1'b1;
            done_kind_q  <= fault_kind;
          end else if (ro_all_issued && ro_in_flight == '0 && !hd_valid_o) begin
            state_q <= StDone;
          end
        end
        StDone: begin
          if (abort_now || done_ready_i) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // fields carried for forwarding and left unread by the last stage
  logic unused_stage;
  logic unused_cmd;
  logic unused_count;

  assign unused_stage = ^s4_q;
  assign unused_count = ^buf_count;
  assign unused_cmd   = ^{cmd_i, ctrl_i.enable, ctrl_i.overlap, ctrl_i.dual_en, ctrl_i.cfg_ok,
                          ctrl_i.retry_limit, ctrl_i.wdog_limit, ctrl_i.sched_base};

  // done record
  assign done_valid_o = state_q == StDone && !abort_now;

  always_comb begin
    done_o           = '0;
    done_o.job       = cmd_q.job;
    done_o.cb        = cmd_q.cb;
    done_o.slot      = cmd_q.slot;
    done_o.dual      = cmd_q.dual;
    done_o.status    = done_fault_q ? StageRetry : StageOk;
    done_o.kind      = done_fault_q ? done_kind_q : FaultNone;
    done_o.converged = cmd_q.dual ? converged : {1'b0, converged[0]};
    done_o.iters     = iters;
  end

  // error events, parity of the decoder's own memories only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o               <= '0;
      err_o.valid         <= fault && parity_fault;
      err_o.job           <= cmd_q.job;
      err_o.uncorrectable <= fault && parity_fault;
      err_o.kind          <= (fault && parity_fault) ? FaultParity : FaultNone;
    end
  end

`ifndef SYNTHESIS
  logic [1:0] flush_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_history_q <= '1;
    end else begin
      flush_history_q <= {flush_history_q[0], flush};
    end
  end

  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_cmd_valid_o && !sched_cmd_ready_i |=> $stable(sched_cmd_o) && sched_cmd_valid_o);
  a_done_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_now)
    done_valid_o && !done_ready_i |=> $stable(done_o) && done_valid_o);
  a_hd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_now)
    hd_valid_o && !hd_ready_i |=> $stable(hd_ctl_o) && hd_valid_o);
  a_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_ready_i |=> !done_valid_o);
  a_edge_col :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StRun && head_valid |-> head.col < ColWidth'(NumColsMax)
      && head.layer < LayerWidth'(NumLayersMax));
  a_no_repeated_column :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StRun && head_valid |-> !unbased);
  a_degree_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue && !head.layer_first |-> pos_q != '1);
  // the Q FIFO pops a layer's first entry two cycles after its last issue
  a_layer_degree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue && head.layer_last |-> issue_pos >= PosWidth'(2));
  a_land_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue && sb_pending |-> sb_land == now_q
      || sb_land - now_q >= TimeWidth'(1 << (TimeWidth - 1)));
  a_hd_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hd_push |-> hd_in_ready);
  a_shift_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flush && flush_history_q == 2'b00 |-> shift_valid_i == s4_q.valid);
  a_decide_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) norm |-> !decide);
`endif

endmodule
