module mnc_dec_ctl
  import mnc_pkg::*;
  import mnc_dec_pkg::*;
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
  output logic [1:0]                      src_fwd_o,
  output logic                            fwd_now_o,
  input  logic [1:0]                      p_par_err_i,
  output logic                            shift_valid_o,
  output logic [1:0][ShiftWidth-1:0]      shift_o,
  input  logic                            shift_valid_i,
  output logic                            rec_rd_en_o,
  output logic [LayerWidth-1:0]           rec_rd_layer_o,
  output logic [EdgeWidth-1:0]            sign_rd_edge_o,
  output logic [1:0]                      old_valid_o,
  output logic [PosWidth-1:0]             old_pos_o,
  output logic                            rec_hold_o,
  input  logic [1:0]                      rec_par_err_i,
  output logic                            cnu_valid_o,
  output logic                            cnu_first_o,
  output logic [PosWidth-1:0]             cnu_pos_o,
  input  logic [ZMax-1:0]                 hd_bits_i,
  output logic                            q_valid_o,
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
  output logic                            wr_ext_o,
  output logic [EdgeWidth-1:0]            wr_edge_o,
  output logic [1:0]                      wr_we_o,
  output logic                            wr_residue_o,
  output logic                            res_shift_valid_o,
  output logic [ShiftWidth-1:0]           res_rot_o,
  output logic                            res_wr_en_o,
  output logic [QAddrWidth-1:0]           res_wr_addr_o,
  output logic                            res_rd_en_o,
  output logic [QAddrWidth-1:0]           res_rd_addr_o,
  input  logic [1:0]                      res_par_err_i,
  input  logic                            q_par_err_i,
  input  logic [1:0]                      flip_i,
  input  logic [1:0][CountWidth-1:0]      fail_count_i,
  input  logic [1:0]                      ext_fail_i,
  input  logic                            dp_check_err_i
);

  // pipeline distances, in cycles after issue
  localparam int unsigned CnuStage = 2 + ShiftLatency;
  localparam int unsigned LandOffset = CnuStage;
  localparam int unsigned IterGap = 2;
  localparam int unsigned TimeWidth = 10;
  localparam int unsigned NumSlots = 4;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned HdDepth = 6;

  typedef struct packed {
    logic                       valid;
    logic                       readout;
    logic [ColWidth-1:0]        col;
    logic [ShiftWidth-1:0]      shift;
    logic [1:0][ShiftWidth-1:0] rot;
    logic [1:0]                 src_p;
    logic [1:0]                 src_ch;
    logic [1:0]                 src_fwd;
    logic                       fwd_now;
    logic                       residue;
    logic [QAddrWidth-1:0]      qaddr;
    logic [LayerWidth-1:0]      layer;
    logic [PosWidth-1:0]        pos;
    logic [EdgeWidth-1:0]       edge_index;
    logic                       first;
    logic                       last;
    logic                       iter_last;
    logic                       core_last;
    logic [1:0]                 deg_class;
    logic [1:0]                 half_active;
    logic [SlotWidth-1:0]       slot;
    logic [1:0]                 old_valid;
  } stage_t;

  // block command, state and done record
  mnc_dec_state_e       state_q;
  mnc_dec_block_t       cmd_q;
  logic [TimeWidth-1:0] now_q;
  logic                 block_start;
  logic                 flush;
  logic                 abort_now;
  logic [7:0]           parity_sources;
  logic                 check_err;
  logic                 ro_done;

  // edge issue, write sequencer and iteration results in lockstep
  logic                  lockstep_mismatch;
  logic                  head_valid;
  mnc_edge_t             head;
  logic                  head_move;
  logic                  head_drop;
  logic [ColWidth-1:0]   next_col;
  logic                  issue;
  logic                  sched_err;
  logic                  stall_last;
  logic [PosWidth-1:0]   issue_pos;
  logic [EdgeWidth-1:0]  issue_edge_index;
  logic [SlotWidth-1:0]  slot_q;
  logic [QAddrWidth-1:0] issue_addr_q;
  logic                  core_last;
  mnc_dec_read_e         look_class;
  logic [TimeWidth-1:0]  sb_land;
  logic [1:0]            layer_we;
  logic [LayerWidth-1:0] wr_layer;
  logic [SlotWidth-1:0]  wr_slot;
  logic                  wr_valid;
  logic [PosWidth-1:0]   wr_pos;
  logic [ColWidth-1:0]   wr_col;
  logic [ShiftWidth-1:0] wr_shift;
  logic                  wr_residue;
  logic                  decide;
  logic [1:0][1:0]       bin_next;
  logic                  finish;
  logic [1:0][IterWidth-1:0] iters;
  logic [1:0]            converged;

  // column lookup for the edge at the head of the stream or the read-out column
  logic [ColWidth-1:0]        ro_col;
  logic                       ro_issue;
  logic [ColWidth-1:0]        look_col;
  logic [ShiftWidth-1:0]      look_shift;
  logic                       look_par_err;
  logic                       look_check_err;
  logic [1:0][ShiftWidth-1:0] look_rot;
  logic [1:0]                 look_src_p;
  logic [1:0]                 look_src_ch;
  logic [1:0]                 look_src_fwd;
  logic                       look_forward;
  logic                       sb_pending;
  logic                       unbased;
  logic                       hazard;
  logic                       issue_residue;

  // The head edge is zero outside the run state and the read-out column is zero outside the
  // read-out, so the lookup needs no select by the voted block state.
  assign look_col      = ro_col | head.col;
  assign look_shift    = head.shift;
  assign hazard        = look_class == ReadStall;
  assign issue_residue = issue && look_class == ReadResidue;

  assign ch_rd_en_o   = (issue || ro_issue) && look_src_ch != 2'b00;
  assign ch_rd_slot_o = cmd_q.slot;
  assign ch_rd_col_o  = look_col;

  // read pipeline
  // Every stage carries a parity bit, which is passed on with the stage and
  // checked in every cycle, so an upset in a stage is found one cycle later.
  // A stage without an edge is zero, so its parity is defined.
  stage_t     s0;
  stage_t     s1_q;
  stage_t     s2_q;
  stage_t     s3_q;
  stage_t     s4_q;
  logic [4:1] stage_par_q;
  logic [1:0] s2_rec_valid;
  logic [1:0] s3_old_valid;
  logic       stage_err;

  always_comb begin
    s0.valid       = issue || ro_issue;
    s0.readout     = ro_issue;
    s0.col         = look_col;
    s0.shift       = head.shift;
    s0.rot         = look_rot;
    s0.src_p       = look_src_p;
    s0.src_ch      = look_src_ch;
    s0.src_fwd     = look_src_fwd;
    s0.fwd_now     = look_class == ReadForwardNow;
    s0.residue     = issue_residue;
    s0.qaddr       = issue_addr_q;
    s0.layer       = head.layer;
    s0.pos         = issue_pos;
    s0.edge_index  = issue_edge_index;
    s0.first       = head.layer_first;
    s0.last        = head.layer_last;
    s0.iter_last   = head.iter_last;
    s0.core_last   = core_last;
    s0.deg_class   = head.deg_class;
    s0.half_active = head.half_active;
    s0.slot        = slot_q;
    s0.old_valid   = '0;
  end

  assign s3_old_valid = cmd_q.dual ? s2_rec_valid : {2{s2_rec_valid[0]}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q        <= '0;
      s2_q        <= '0;
      s3_q        <= '0;
      s4_q        <= '0;
      stage_par_q <= '0;
    end else if (flush) begin
      s1_q        <= '0;
      s2_q        <= '0;
      s3_q        <= '0;
      s4_q        <= '0;
      stage_par_q <= '0;
    end else begin
      s1_q           <= s0.valid ? s0 : '0;
      s2_q           <= s1_q;
      s3_q           <= s2_q;
      s3_q.old_valid <= s3_old_valid;
      s4_q           <= s3_q;
      stage_par_q    <= {stage_par_q[3], stage_par_q[2] ^ ^s2_q.old_valid ^ ^s3_old_valid,
                         stage_par_q[1], s0.valid && ^s0};
    end
  end

  assign stage_err = (^s1_q != stage_par_q[1]) || (^s2_q != stage_par_q[2])
                  || (^s3_q != stage_par_q[3]) || (^s4_q != stage_par_q[4]);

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
  assign src_fwd_o      = s2_q.valid ? s2_q.src_fwd : 2'b00;
  assign fwd_now_o      = s2_q.fwd_now;
  assign shift_valid_o  = s2_q.valid;
  assign shift_o        = s2_q.rot;
  assign rec_rd_en_o    = s2_edge;
  assign rec_rd_layer_o = s2_q.layer;
  assign sign_rd_edge_o = s2_q.edge_index;
  assign old_valid_o    = s3_edge ? s3_q.old_valid : 2'b00;
  assign old_pos_o      = s3_q.pos;
  assign rec_hold_o     = s3_edge && s3_q.last;
  assign cnu_valid_o    = s4_edge;
  assign q_valid_o      = s4_q.valid;
  assign cnu_first_o    = s4_q.first;
  assign cnu_pos_o      = s4_q.pos;

  // write sequencer
  // A layer's pops start when its last edge is one stage before the check-node
  // update, so that its first write meets the normalization.
  logic norm;

  mnc_dec_lockstep #(
    .QFifoDepth(Cfg.QFifoDepth),
    .PosWidth  (PosWidth),
    .CountWidth(CountWidth),
    .TimeWidth (TimeWidth),
    .SlotWidth (SlotWidth),
    .IterGap   (IterGap)
  ) u_lockstep (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .start_i           (block_start),
    .flush_i           (flush),
    .run_i             (state_q == StRun),
    .now_i             (now_q),
    .dual_i            (cmd_q.dual),
    .bg_i              (cmd_q.bg),
    .zc_i              (cmd_q.zc),
    .max_iter_i        (cmd_q.max_iter),
    .early_term_i      (cmd_q.early_term),
    .thresh_i          (ctrl_i.thresh),
    .mismatch_o        (lockstep_mismatch),
    .edge_valid_i      (edge_valid_i),
    .edge_ready_o      (edge_ready_o),
    .edge_i            (edge_i),
    .head_valid_o      (head_valid),
    .head_o            (head),
    .head_move_o       (head_move),
    .head_drop_o       (head_drop),
    .next_col_o        (next_col),
    .class_i           (look_class),
    .land_i            (sb_land),
    .issue_o           (issue),
    .sched_err_o       (sched_err),
    .stall_last_o      (stall_last),
    .pos_o             (issue_pos),
    .edge_index_o      (issue_edge_index),
    .slot_o            (slot_q),
    .addr_o            (issue_addr_q),
    .core_last_o       (core_last),
    .push_i            (s4_edge),
    .push_col_i        (s4_q.col),
    .push_shift_i      (s4_q.shift),
    .push_edge_i       (s4_q.edge_index),
    .push_residue_i    (s4_q.residue),
    .push_addr_o       (q_push_addr_o),
    .last_i            (s3_edge && s3_q.last),
    .last_layer_i      (s3_q.layer),
    .last_half_active_i(s3_q.half_active),
    .last_slot_i       (s3_q.slot),
    .last_iter_last_i  (s3_q.iter_last),
    .last_core_last_i  (s3_q.core_last),
    .last_pos_i        (s3_q.pos),
    .pop_o             (q_pop_o),
    .pop_addr_o        (q_pop_addr_o),
    .pop_residue_o     (res_rd_en_o),
    .layer_o           (wr_layer),
    .slot_wr_o         (wr_slot),
    .we_o              (layer_we),
    .wr_valid_o        (wr_valid),
    .wr_first_o        (wr_first_o),
    .wr_pos_o          (wr_pos),
    .wr_col_o          (wr_col),
    .wr_ext_o          (wr_ext_o),
    .wr_shift_o        (wr_shift),
    .wr_edge_o         (wr_edge_o),
    .wr_residue_o      (wr_residue),
    .decide_o          (decide),
    .flip_i            (flip_i),
    .fail_count_i      (fail_count_i),
    .ext_fail_i        (ext_fail_i),
    .finish_o          (finish),
    .bin_next_o        (bin_next),
    .iters_o           (iters),
    .converged_o       (converged)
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
  assign wr_residue_o   = wr_residue;
  assign res_rd_addr_o  = q_pop_addr_o;

  // offset tables, scoreboard and read classes
  mnc_dec_look #(
    .PosWidth  (PosWidth),
    .TimeWidth (TimeWidth),
    .NumSlots  (NumSlots),
    .QAddrWidth(QAddrWidth),
    .LandOffset(LandOffset)
  ) u_look (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .start_i            (block_start),
    .flush_i            (flush),
    .zc_i               (cmd_q.zc),
    .dual_i             (cmd_q.dual),
    .now_i              (now_q),
    .readout_i          (state_q == StReadout),
    .look_col_i         (look_col),
    .look_shift_i       (look_shift),
    .look_pos_i         (issue_pos),
    .look_last_i        (head.layer_last),
    .read_class_o       (look_class),
    .forward_o          (look_forward),
    .rot_o              (look_rot),
    .src_p_o            (look_src_p),
    .src_ch_o           (look_src_ch),
    .src_fwd_o          (look_src_fwd),
    .par_err_o          (look_par_err),
    .check_err_o        (look_check_err),
    .pending_o          (sb_pending),
    .land_o             (sb_land),
    .unbased_o          (unbased),
    .head_col_i         (head.col),
    .head_move_i        (head_move),
    .head_drop_i        (head_drop),
    .next_col_i         (next_col),
    .issue_i            (issue),
    .issue_slot_i       (slot_q),
    .issue_half_active_i(head.half_active),
    .issue_addr_i       (issue_addr_q),
    .land_i             (wr_valid),
    .land_col_i         (wr_col),
    .land_slot_i        (wr_slot),
    .land_pos_i         (wr_pos),
    .land_shift_i       (wr_shift),
    .land_we_i          (layer_we),
    .rec_look_i         (s2_edge),
    .rec_look_layer_i   (s2_q.layer),
    .rec_valid_o        (s2_rec_valid),
    .rec_set_i          (norm),
    .rec_set_layer_i    (wr_layer),
    .res_shift_valid_o  (res_shift_valid_o),
    .res_rot_o          (res_rot_o),
    .res_wr_en_o        (res_wr_en_o),
    .res_wr_addr_o      (res_wr_addr_o)
  );

  // read-out of the information columns
  // A read-out that ends in a fault empties its FIFO, so no column of it is
  // sent after the done record.
  logic ro_check_err;

  mnc_dec_readout #(
    .ZMax   (ZMax),
    .HdDepth(HdDepth)
  ) u_readout (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .active_i   (state_q == StReadout),
    .flush_i    (abort_now || state_q == StReadout && flush),
    .bg_i       (cmd_q.bg),
    .hd_buf_i   (cmd_q.hd_buf),
    .in_flight_i({s4_q.valid && s4_q.readout, s3_q.valid && s3_q.readout,
                  s2_q.valid && s2_q.readout, s1_q.valid && s1_q.readout}),
    .issue_o    (ro_issue),
    .col_o      (ro_col),
    .col_valid_i(s4_q.valid && s4_q.readout),
    .col_i      (s4_q.col),
    .bits_i     (hd_bits_i),
    .done_o     (ro_done),
    .check_err_o(ro_check_err),
    .hd_valid_o (hd_valid_o),
    .hd_ready_i (hd_ready_i),
    .hd_ctl_o   (hd_ctl_o),
    .hd_bits_o  (hd_bits_o)
  );

  // faults
  // failing memory reads of the cycle, one bit per read and half
  always_comb begin
    parity_sources[0]   = (issue || ro_issue) && look_par_err;
    parity_sources[2:1] = s2_q.valid ? p_par_err_i & s2_q.src_p : 2'b00;
    parity_sources[4:3] = s3_edge ? rec_par_err_i & s3_q.old_valid : 2'b00;
    parity_sources[5]   = wr_valid && q_par_err_i;
    parity_sources[7:6] = (wr_valid && wr_residue) ? res_par_err_i & layer_we : 2'b00;
  end

  // The lookup takes the read-out column unselected, so an upset of it during the run is caught
  // here. The read shifter clears its valid when its control rank fails its check bit.
  assign check_err = lockstep_mismatch || stage_err || look_check_err || ro_check_err
                  || dp_check_err_i || state_q == StRun && ro_col != '0
                  || s3_q.valid && !shift_valid_i;
  assign abort_now = state_q != StIdle && abort_job_i[cmd_q.job];

  mnc_dec_block #(
    .TimeWidth(TimeWidth)
  ) u_block (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cmd_valid_i      (cmd_valid_i),
    .cmd_ready_o      (cmd_ready_o),
    .cmd_i            (cmd_i),
    .done_valid_o     (done_valid_o),
    .done_ready_i     (done_ready_i),
    .done_o           (done_o),
    .abort_job_i      (abort_job_i),
    .idle_job_o       (idle_job_o),
    .err_o            (err_o),
    .sched_cmd_valid_o(sched_cmd_valid_o),
    .sched_cmd_ready_i(sched_cmd_ready_i),
    .sched_cmd_o      (sched_cmd_o),
    .sched_stop_o     (sched_stop_o),
    .state_o          (state_q),
    .cmd_o            (cmd_q),
    .now_o            (now_q),
    .start_o          (block_start),
    .flush_o          (flush),
    .parity_i         (parity_sources),
    .check_err_i      (check_err),
    .sched_err_i      (sched_err),
    .ch_err_i         (s2_q.valid && s2_q.src_ch != 2'b00 && ch_rd_err_i),
    .finish_i         (finish),
    .ro_done_i        (ro_done),
    .converged_i      (converged),
    .iters_i          (iters),
    .alpha_table_i    (ctrl_i.alpha),
    .alpha_set_i      (s3_edge && s3_q.last),
    .alpha_class_i    (s3_q.deg_class),
    .bin_next_i       (bin_next),
    .alpha_o          (alpha_o)
  );

  assign zc_o               = cmd_q.zc;
  assign dual_o             = cmd_q.dual;
  assign sched_col_active_o = ch_active_i[cmd_q.slot];

  // fields carried for forwarding and left unread by the last stage
  logic unused_ctl;

  assign unused_ctl = ^{cmd_q.cb, ctrl_i.enable, ctrl_i.overlap, ctrl_i.dual_en, ctrl_i.cfg_ok,
                        ctrl_i.retry_limit, ctrl_i.wdog_limit, ctrl_i.sched_base, look_forward,
                        sb_pending, unbased, stall_last, s4_q.rot, s4_q.src_p, s4_q.src_ch,
                        s4_q.src_fwd, s4_q.fwd_now, s4_q.qaddr, s4_q.layer, s4_q.last,
                        s4_q.iter_last, s4_q.core_last, s4_q.deg_class, s4_q.half_active,
                        s4_q.slot, s4_q.old_valid};

`ifndef SYNTHESIS
  logic [1:0] flush_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_history_q <= '1;
    end else begin
      flush_history_q <= {flush_history_q[0], flush};
    end
  end

  a_edge_col :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StRun && head_valid |-> head.col < ColWidth'(NumColsMax)
      && head.layer < LayerWidth'(NumLayersMax));
  a_no_repeated_column :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StRun && head_valid |-> !unbased);
  a_land_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue && sb_pending && look_class == ReadFresh |-> sb_land == now_q
      || sb_land - now_q >= TimeWidth'(1 << (TimeWidth - 1)));
  a_look_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StReadout || ro_col != '0 |-> !head_valid);
  a_shift_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flush && flush_history_q == 2'b00 |-> shift_valid_i == s3_q.valid);
  a_decide_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) norm |-> !decide);
  a_push_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) q_push_o |-> q_push_addr_o == s4_q.qaddr);

  // a residue is stored before its edge's write reads it
  logic [Cfg.QFifoDepth-1:0] res_stored_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_stored_q <= '0;
    end else if (flush) begin
      res_stored_q <= '0;
    end else begin
      if (res_rd_en_o) begin
        res_stored_q[res_rd_addr_o] <= 1'b0;
      end
      if (res_wr_en_o) begin
        res_stored_q[res_wr_addr_o] <= 1'b1;
      end
    end
  end

  a_residue_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    res_rd_en_o |-> res_stored_q[res_rd_addr_o]);

  // stalled reads, for the monitor and the cover points
  logic read_stall;

  assign read_stall = state_q == StRun && head_valid && !head.err && hazard;

  // read classes per iteration, for the testbench
  // read by the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  mnc_dec_paths_t path_last;
  /* verilator lint_on UNUSEDSIGNAL */

  mnc_dec_paths u_paths (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .start_i   (block_start),
    .issue_i   (issue),
    .class_i   (look_class),
    .iter_end_i(head.iter_last),
    .held_i    (read_stall),
    .run_i     (state_q == StRun),
    .bg_i      (cmd_q.bg),
    .zc_i      (cmd_q.zc),
    .dual_i    (cmd_q.dual),
    .last_o    (path_last)
  );

  // read classes per base graph and mode
  // Each point is written out, because the coverage tool merges the points of a generate loop
  // into one.
  c_fresh_bg1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    issue && look_class == ReadFresh && !cmd_q.bg && !cmd_q.dual);
  c_fresh_bg2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    issue && look_class == ReadFresh && cmd_q.bg && !cmd_q.dual);
  c_fresh_bg1_dual :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    issue && look_class == ReadFresh && !cmd_q.bg && cmd_q.dual);
  c_fresh_bg2_dual :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    issue && look_class == ReadFresh && cmd_q.bg && cmd_q.dual);

  c_forward_held_bg1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    issue && look_class == ReadForwardHeld && !cmd_q.bg && !cmd_q.dual);
  c_forward_held_bg2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    issue && look_class == ReadForwardHeld && cmd_q.bg && !cmd_q.dual);
  c_forward_held_bg1_dual :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    issue && look_class == ReadForwardHeld && !cmd_q.bg && cmd_q.dual);
  c_forward_held_bg2_dual :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    issue && look_class == ReadForwardHeld && cmd_q.bg && cmd_q.dual);

  c_forward_now_bg1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    issue && look_class == ReadForwardNow && !cmd_q.bg && !cmd_q.dual);
  c_forward_now_bg2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    issue && look_class == ReadForwardNow && cmd_q.bg && !cmd_q.dual);
  c_forward_now_bg1_dual :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    issue && look_class == ReadForwardNow && !cmd_q.bg && cmd_q.dual);
  c_forward_now_bg2_dual :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    issue && look_class == ReadForwardNow && cmd_q.bg && cmd_q.dual);

  c_residue_bg1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    issue && look_class == ReadResidue && !cmd_q.bg && !cmd_q.dual);
  c_residue_bg2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    issue && look_class == ReadResidue && cmd_q.bg && !cmd_q.dual);
  c_residue_bg1_dual :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    issue && look_class == ReadResidue && !cmd_q.bg && cmd_q.dual);
  c_residue_bg2_dual :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    issue && look_class == ReadResidue && cmd_q.bg && cmd_q.dual);

  c_stall_bg1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    read_stall && !cmd_q.bg && !cmd_q.dual);
  c_stall_bg2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    read_stall && cmd_q.bg && !cmd_q.dual);
  c_stall_bg1_dual :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    read_stall && !cmd_q.bg && cmd_q.dual);
  c_stall_bg2_dual :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    read_stall && cmd_q.bg && cmd_q.dual);

  // corners of the classes
  c_fresh_landed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    issue && look_class == ReadFresh && sb_pending);
  c_residue_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StRun && head_valid && stall_last && !hazard);
  c_forward_one_half :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    issue && look_forward && cmd_q.dual && look_src_fwd != 2'b11);
`endif

endmodule
