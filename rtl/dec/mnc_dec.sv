module mnc_dec
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  localparam int unsigned ChBits = Cfg.ZMax * Cfg.ChWidth
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  mnc_ctrl_t                       ctrl_i,
  input  logic                            cmd_valid_i,
  output logic                            cmd_ready_o,
  input  mnc_blk_cmd_t                    cmd_i,
  output logic                            done_valid_o,
  input  logic                            done_ready_i,
  output mnc_dec_done_t                   done_o,
  output logic                            sched_cmd_valid_o,
  input  logic                            sched_cmd_ready_i,
  output mnc_sched_cmd_t                  sched_cmd_o,
  output logic [1:0][NumColsMax-1:0]      sched_col_active_o,
  input  logic                            edge_valid_i,
  output logic                            edge_ready_o,
  input  mnc_edge_t                       edge_i,
  output logic                            sched_stop_o,
  input  logic [1:0][1:0][NumColsMax-1:0] ch_active_i,
  output logic                            ch_rd_en_o,
  output logic                            ch_rd_slot_o,
  output logic [ColWidth-1:0]             ch_rd_col_o,
  input  logic [ChBits-1:0]               ch_rd_data_i,
  input  logic                            ch_rd_err_i,
  output logic                            hd_valid_o,
  input  logic                            hd_ready_i,
  output mnc_hd_ctl_t                     hd_ctl_o,
  output logic [Cfg.ZMax-1:0]             hd_bits_o,
  input  logic [1:0]                      abort_job_i,
  output logic [1:0]                      idle_job_o,
  output mnc_err_t                        err_o
);

  localparam int unsigned ZMax = Cfg.ZMax;
  localparam int unsigned DataWidth = ZMax * Cfg.PWidth;
  localparam int unsigned PosWidth = 5;
  localparam int unsigned CountWidth = $clog2(ZMax / 2 + 1);
  localparam int unsigned QAddrWidth = $clog2(Cfg.QFifoDepth);
  localparam int unsigned EdgeWidth = $clog2(EdgesBg1);

  logic [ZcWidth-1:0]         zc;
  logic                       dual;
  logic                       p_rd_en;
  logic [ColWidth-1:0]        p_rd_col;
  logic [1:0]                 src_p;
  logic [1:0]                 src_ch;
  logic [1:0]                 p_par_err;
  logic                       shift_in_valid;
  logic [DataWidth-1:0]       shift_in;
  logic [1:0][ShiftWidth-1:0] shift;
  logic                       shift_out_valid;
  logic [DataWidth-1:0]       shift_out;
  logic                       rec_rd_en;
  logic [LayerWidth-1:0]      rec_rd_layer;
  logic [EdgeWidth-1:0]       sign_rd_edge;
  logic [1:0]                 old_valid;
  logic [PosWidth-1:0]        old_pos;
  logic [1:0]                 rec_par_err;
  logic                       cnu_valid;
  logic                       cnu_first;
  logic [PosWidth-1:0]        cnu_pos;
  logic [ZMax-1:0]            hd_bits;
  logic                       q_valid;
  logic                       q_push;
  logic [QAddrWidth-1:0]      q_push_addr;
  logic                       norm;
  logic [1:0][AlphaWidth-1:0] alpha;
  logic [1:0]                 rec_we;
  logic [LayerWidth-1:0]      rec_wr_layer;
  logic                       q_pop;
  logic [QAddrWidth-1:0]      q_pop_addr;
  logic                       wr_valid;
  logic                       wr_first;
  logic [PosWidth-1:0]        wr_pos;
  logic [ColWidth-1:0]        wr_col;
  logic                       wr_ext;
  logic [EdgeWidth-1:0]       wr_edge;
  logic [1:0]                 wr_we;
  logic                       q_par_err;
  logic [1:0]                 flip;
  logic [1:0][CountWidth-1:0] fail_count;
  logic [1:0]                 ext_fail;
  logic [1:0]                 src_fwd;
  logic                       fwd_now;
  logic                       rec_hold;
  logic                       wr_residue;
  logic                       res_shift_valid;
  logic [ShiftWidth-1:0]      res_rot;
  logic                       res_wr_en;
  logic [QAddrWidth-1:0]      res_wr_addr;
  logic                       res_rd_en;
  logic [QAddrWidth-1:0]      res_rd_addr;
  logic [1:0]                 res_par_err;
  logic                       dp_check_err;

  mnc_dec_ctl #(
    .Cfg       (Cfg),
    .PosWidth  (PosWidth),
    .CountWidth(CountWidth)
  ) u_ctl (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .ctrl_i            (ctrl_i),
    .cmd_valid_i       (cmd_valid_i),
    .cmd_ready_o       (cmd_ready_o),
    .cmd_i             (cmd_i),
    .done_valid_o      (done_valid_o),
    .done_ready_i      (done_ready_i),
    .done_o            (done_o),
    .sched_cmd_valid_o (sched_cmd_valid_o),
    .sched_cmd_ready_i (sched_cmd_ready_i),
    .sched_cmd_o       (sched_cmd_o),
    .sched_col_active_o(sched_col_active_o),
    .edge_valid_i      (edge_valid_i),
    .edge_ready_o      (edge_ready_o),
    .edge_i            (edge_i),
    .sched_stop_o      (sched_stop_o),
    .ch_active_i       (ch_active_i),
    .ch_rd_en_o        (ch_rd_en_o),
    .ch_rd_slot_o      (ch_rd_slot_o),
    .ch_rd_col_o       (ch_rd_col_o),
    .ch_rd_err_i       (ch_rd_err_i),
    .hd_valid_o        (hd_valid_o),
    .hd_ready_i        (hd_ready_i),
    .hd_ctl_o          (hd_ctl_o),
    .hd_bits_o         (hd_bits_o),
    .abort_job_i       (abort_job_i),
    .idle_job_o        (idle_job_o),
    .err_o             (err_o),
    .zc_o              (zc),
    .dual_o            (dual),
    .p_rd_en_o         (p_rd_en),
    .p_rd_col_o        (p_rd_col),
    .src_p_o           (src_p),
    .src_ch_o          (src_ch),
    .src_fwd_o         (src_fwd),
    .fwd_now_o         (fwd_now),
    .p_par_err_i       (p_par_err),
    .shift_valid_o     (shift_in_valid),
    .shift_o           (shift),
    .shift_valid_i     (shift_out_valid),
    .rec_rd_en_o       (rec_rd_en),
    .rec_rd_layer_o    (rec_rd_layer),
    .sign_rd_edge_o    (sign_rd_edge),
    .old_valid_o       (old_valid),
    .old_pos_o         (old_pos),
    .rec_hold_o        (rec_hold),
    .rec_par_err_i     (rec_par_err),
    .cnu_valid_o       (cnu_valid),
    .cnu_first_o       (cnu_first),
    .cnu_pos_o         (cnu_pos),
    .hd_bits_i         (hd_bits),
    .q_valid_o         (q_valid),
    .q_push_o          (q_push),
    .q_push_addr_o     (q_push_addr),
    .norm_o            (norm),
    .alpha_o           (alpha),
    .rec_we_o          (rec_we),
    .rec_wr_layer_o    (rec_wr_layer),
    .q_pop_o           (q_pop),
    .q_pop_addr_o      (q_pop_addr),
    .wr_valid_o        (wr_valid),
    .wr_first_o        (wr_first),
    .wr_pos_o          (wr_pos),
    .wr_col_o          (wr_col),
    .wr_ext_o          (wr_ext),
    .wr_edge_o         (wr_edge),
    .wr_we_o           (wr_we),
    .wr_residue_o      (wr_residue),
    .res_shift_valid_o (res_shift_valid),
    .res_rot_o         (res_rot),
    .res_wr_en_o       (res_wr_en),
    .res_wr_addr_o     (res_wr_addr),
    .res_rd_en_o       (res_rd_en),
    .res_rd_addr_o     (res_rd_addr),
    .res_par_err_i     (res_par_err),
    .q_par_err_i       (q_par_err),
    .flip_i            (flip),
    .fail_count_i      (fail_count),
    .ext_fail_i        (ext_fail),
    .dp_check_err_i    (dp_check_err)
  );

  mnc_dec_dp #(
    .Cfg       (Cfg),
    .PosWidth  (PosWidth),
    .CountWidth(CountWidth)
  ) u_dp (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .zc_i          (zc),
    .dual_i        (dual),
    .p_rd_en_i     (p_rd_en),
    .p_rd_col_i    (p_rd_col),
    .shift_valid_i (shift_in_valid),
    .src_p_i       (src_p),
    .src_ch_i      (src_ch),
    .src_fwd_i     (src_fwd),
    .fwd_now_i     (fwd_now),
    .ch_data_i     (ch_rd_data_i),
    .p_par_err_o   (p_par_err),
    .shift_data_o  (shift_in),
    .rec_rd_en_i   (rec_rd_en),
    .rec_rd_layer_i(rec_rd_layer),
    .sign_rd_edge_i(sign_rd_edge),
    .old_valid_i   (old_valid),
    .old_pos_i     (old_pos),
    .rec_hold_i    (rec_hold),
    .rec_par_err_o (rec_par_err),
    .cnu_valid_i   (cnu_valid),
    .cnu_first_i   (cnu_first),
    .cnu_pos_i     (cnu_pos),
    .shift_data_i  (shift_out),
    .q_valid_i     (q_valid),
    .hd_bits_o     (hd_bits),
    .q_push_i      (q_push),
    .q_push_addr_i (q_push_addr),
    .norm_i        (norm),
    .alpha_i       (alpha),
    .rec_we_i      (rec_we),
    .rec_wr_layer_i(rec_wr_layer),
    .q_pop_i       (q_pop),
    .q_pop_addr_i  (q_pop_addr),
    .wr_valid_i    (wr_valid),
    .wr_first_i    (wr_first),
    .wr_pos_i      (wr_pos),
    .wr_col_i      (wr_col),
    .wr_ext_i      (wr_ext),
    .wr_edge_i     (wr_edge),
    .wr_we_i       (wr_we),
    .wr_residue_i  (wr_residue),
    .q_par_err_o   (q_par_err),
    .res_shift_valid_i(res_shift_valid),
    .res_rot_i     (res_rot),
    .res_wr_en_i   (res_wr_en),
    .res_wr_addr_i (res_wr_addr),
    .res_rd_en_i   (res_rd_en),
    .res_rd_addr_i (res_rd_addr),
    .res_par_err_o (res_par_err),
    .flip_o        (flip),
    .fail_count_o  (fail_count),
    .ext_fail_o    (ext_fail),
    .check_err_o   (dp_check_err)
  );

  mnc_shift #(
    .ZMax          (ZMax),
    .ElemWidth     (Cfg.PWidth),
    .RegisterOutput(1'b0),
    .CheckControl  (1'b1)
  ) u_shift (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(shift_in_valid),
    .data_i (shift_in),
    .zc_i   (zc),
    .split_i(dual),
    .shift_i(shift),
    .valid_o(shift_out_valid),
    .data_o (shift_out)
  );

`ifndef SYNTHESIS
  initial begin
    assert (ShiftLatency == 2)
    else $fatal(1, "the read pipeline is laid out for a two-cycle shifter");
    assert (ChReadLatency == 2)
    else $fatal(1, "the read pipeline is laid out for a two-cycle channel read");
  end

  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && !cmd_ready_o && !abort_job_i[cmd_i.job] |=> cmd_valid_i);
  a_edge_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sched_stop_o)
    edge_valid_i && !edge_ready_o |=> edge_valid_i && $stable(edge_i));
  a_dual_zc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && cmd_ready_o && cmd_i.dual |-> 32'(cmd_i.zc) <= ZMax / 2);
`endif

endmodule
