module mnc_top
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  parameter type apb_req_t = mnc_apb_req_t,
  parameter type apb_resp_t = mnc_apb_resp_t,
  parameter type axi_req_t = mnc_axi_req_t,
  parameter type axi_resp_t = mnc_axi_resp_t
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  input  apb_req_t  apb_req_i,
  output apb_resp_t apb_resp_o,
  output axi_req_t  axi_req_o,
  input  axi_resp_t axi_resp_i,
  output logic      irq_o
);

  localparam int unsigned ChBits     = Cfg.ZMax * Cfg.ChWidth;
  localparam int unsigned NumErrSrcs = Cfg.HasEncoder ? 8 : 5;

  logic rst_sync_n;

  mnc_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_sync_n)
  );

  // ports stay quiet until the synchronized release
  apb_req_t  apb_req_gated;
  apb_resp_t apb_resp_int;
  axi_req_t  axi_req_int;
  axi_resp_t axi_resp_gated;

  always_comb begin
    apb_req_gated         = apb_req_i;
    apb_req_gated.psel    = apb_req_i.psel && rst_sync_n;
    apb_req_gated.penable = apb_req_i.penable && rst_sync_n;

    apb_resp_o        = apb_resp_int;
    apb_resp_o.pready = apb_resp_int.pready && rst_sync_n;

    axi_req_o          = axi_req_int;
    axi_req_o.aw_valid = axi_req_int.aw_valid && rst_sync_n;
    axi_req_o.w_valid  = axi_req_int.w_valid && rst_sync_n;
    axi_req_o.ar_valid = axi_req_int.ar_valid && rst_sync_n;
    axi_req_o.b_ready  = axi_req_int.b_ready && rst_sync_n;
    axi_req_o.r_ready  = axi_req_int.r_ready && rst_sync_n;

    axi_resp_gated          = axi_resp_i;
    axi_resp_gated.aw_ready = axi_resp_i.aw_ready && rst_sync_n;
    axi_resp_gated.w_ready  = axi_resp_i.w_ready && rst_sync_n;
    axi_resp_gated.ar_ready = axi_resp_i.ar_ready && rst_sync_n;
    axi_resp_gated.b_valid  = axi_resp_i.b_valid && rst_sync_n;
    axi_resp_gated.r_valid  = axi_resp_i.r_valid && rst_sync_n;
  end

  // registers and job control
  mnc_ctrl_t       ctrl;
  logic            desc_pending;
  logic            desc_req;
  logic            desc_valid;
  mnc_desc_entry_t desc;
  logic            record_valid;
  logic            record_ready;
  mnc_record_t     record;
  logic            log_valid;
  mnc_log_entry_t  log_entry;
  logic            halted;
  logic            halt_clear;
  logic            jobs_busy;
  logic            sched_load;
  logic            sched_busy;
  logic            sched_ready;
  logic            sched_load_err;

  // stage streams
  logic             load_cmd_valid;
  logic             load_cmd_ready;
  mnc_blk_cmd_t     load_cmd;
  logic             load_done_valid;
  logic             load_done_ready;
  mnc_load_done_t   load_done;
  logic             wb_cmd_valid;
  logic             wb_cmd_ready;
  mnc_blk_cmd_t     wb_cmd;
  logic             wb_done_valid;
  logic             wb_done_ready;
  mnc_load_done_t   wb_done;
  logic             dec_cmd_valid;
  logic             dec_cmd_ready;
  mnc_blk_cmd_t     dec_cmd;
  logic             dec_done_valid;
  logic             dec_done_ready;
  mnc_dec_done_t    dec_done;
  logic             unload_cmd_valid;
  logic             unload_cmd_ready;
  mnc_blk_cmd_t     unload_cmd;
  logic             verdict_valid;
  logic             verdict_ready;
  mnc_verdict_t     verdict;
  logic             commit_valid;
  logic             commit_ready;
  mnc_commit_t      commit;
  logic             unload_done_valid;
  logic             unload_done_ready;
  mnc_unload_done_t unload_done;

  // encode stage streams
  logic             tbin_cmd_valid;
  logic             tbin_cmd_ready;
  mnc_blk_cmd_t     tbin_cmd;
  logic             tbin_done_valid;
  logic             tbin_done_ready;
  mnc_load_done_t   tbin_done;
  logic             enc_cmd_valid;
  logic             enc_cmd_ready;
  mnc_blk_cmd_t     enc_cmd;
  logic             enc_done_valid;
  logic             enc_done_ready;
  mnc_load_done_t   enc_done;
  logic             rm_cmd_valid;
  logic             rm_cmd_ready;
  mnc_blk_cmd_t     rm_cmd;
  logic             rm_done_valid;
  logic             rm_done_ready;
  mnc_unload_done_t rm_done;

  logic [1:0]                  abort_job;
  logic [1:0]                  idle_dma;
  logic [1:0]                  idle_ratrec;
  logic [1:0]                  idle_dec;
  logic [1:0]                  idle_crc;
  logic [1:0]                  idle_encode;
  mnc_err_t [NumErrSrcs-1:0]   unit_err;

  // dma clients
  logic         [NumRdClients-1:0] rd_req_valid;
  logic         [NumRdClients-1:0] rd_req_ready;
  mnc_dma_req_t [NumRdClients-1:0] rd_req;
  logic           [NumRdClients-1:0] rd_data_valid;
  logic           [NumRdClients-1:0] rd_data_ready;
  mnc_dma_rdata_t [NumRdClients-1:0] rd_data;
  logic           [NumWrClients-1:0] wr_req_valid;
  logic           [NumWrClients-1:0] wr_req_ready;
  mnc_dma_req_t   [NumWrClients-1:0] wr_req;
  logic           [NumWrClients-1:0] wr_data_valid;
  logic           [NumWrClients-1:0] wr_data_ready;
  mnc_dma_wdata_t [NumWrClients-1:0] wr_data;
  logic           [NumWrClients-1:0] wr_resp_valid;
  logic           [NumWrClients-1:0] wr_resp_ready;
  mnc_dma_wresp_t [NumWrClients-1:0] wr_resp;

  // decoder links
  logic                                    sched_cmd_valid;
  logic                                    sched_cmd_ready;
  mnc_sched_cmd_t                          sched_cmd;
  logic [1:0][NumColsMax-1:0]              sched_col_active;
  logic                                    edge_valid;
  logic                                    edge_ready;
  mnc_edge_t                               edge_data;
  logic                                    sched_stop;

  // encoder port of the schedule
  logic                                    enc_sched_cmd_valid;
  logic                                    enc_sched_cmd_ready;
  mnc_sched_cmd_t                          enc_sched_cmd;
  logic                                    enc_sched_edge_valid;
  logic                                    enc_sched_edge_ready;
  mnc_edge_t                               enc_sched_edge;
  logic                                    enc_sched_stop;
  logic [1:0][1:0][NumColsMax-1:0]         ch_active;
  logic                                    ch_rd_en;
  logic                                    ch_rd_slot;
  logic [ColWidth-1:0]                     ch_rd_col;
  logic [ChBits-1:0]                       ch_rd_data;
  logic                                    ch_rd_err;
  logic                                    hd_valid;
  logic                                    hd_ready;
  mnc_hd_ctl_t                             hd_ctl;
  logic [Cfg.ZMax-1:0]                     hd_bits;

  mnc_regs #(
    .Cfg       (Cfg),
    .apb_req_t (apb_req_t),
    .apb_resp_t(apb_resp_t)
  ) u_regs (
    .clk_i           (clk_i),
    .rst_ni          (rst_sync_n),
    .apb_req_i       (apb_req_gated),
    .apb_resp_o      (apb_resp_int),
    .ctrl_o          (ctrl),
    .desc_pending_o  (desc_pending),
    .desc_req_i      (desc_req),
    .desc_valid_o    (desc_valid),
    .desc_o          (desc),
    .record_valid_i  (record_valid),
    .record_ready_o  (record_ready),
    .record_i        (record),
    .log_valid_i     (log_valid),
    .log_i           (log_entry),
    .halted_i        (halted),
    .halt_clear_o    (halt_clear),
    .busy_i          (jobs_busy),
    .sched_load_o    (sched_load),
    .sched_busy_i    (sched_busy),
    .sched_ready_i   (sched_ready),
    .sched_load_err_i(sched_load_err),
    .irq_o           (irq_o)
  );

  mnc_fault #(
    .Cfg       (Cfg),
    .NumErrSrcs(NumErrSrcs)
  ) u_fault (
    .clk_i              (clk_i),
    .rst_ni             (rst_sync_n),
    .ctrl_i             (ctrl),
    .desc_pending_i     (desc_pending),
    .desc_req_o         (desc_req),
    .desc_valid_i       (desc_valid),
    .desc_i             (desc),
    .record_valid_o     (record_valid),
    .record_ready_i     (record_ready),
    .record_o           (record),
    .log_valid_o        (log_valid),
    .log_o              (log_entry),
    .halted_o           (halted),
    .halt_clear_i       (halt_clear),
    .busy_o             (jobs_busy),
    .sched_ready_i      (sched_ready),
    .load_cmd_valid_o   (load_cmd_valid),
    .load_cmd_ready_i   (load_cmd_ready),
    .load_cmd_o         (load_cmd),
    .load_done_valid_i  (load_done_valid),
    .load_done_ready_o  (load_done_ready),
    .load_done_i        (load_done),
    .wb_cmd_valid_o     (wb_cmd_valid),
    .wb_cmd_ready_i     (wb_cmd_ready),
    .wb_cmd_o           (wb_cmd),
    .wb_done_valid_i    (wb_done_valid),
    .wb_done_ready_o    (wb_done_ready),
    .wb_done_i          (wb_done),
    .dec_cmd_valid_o    (dec_cmd_valid),
    .dec_cmd_ready_i    (dec_cmd_ready),
    .dec_cmd_o          (dec_cmd),
    .dec_done_valid_i   (dec_done_valid),
    .dec_done_ready_o   (dec_done_ready),
    .dec_done_i         (dec_done),
    .unload_cmd_valid_o (unload_cmd_valid),
    .unload_cmd_ready_i (unload_cmd_ready),
    .unload_cmd_o       (unload_cmd),
    .verdict_valid_i    (verdict_valid),
    .verdict_ready_o    (verdict_ready),
    .verdict_i          (verdict),
    .commit_valid_o     (commit_valid),
    .commit_ready_i     (commit_ready),
    .commit_o           (commit),
    .unload_done_valid_i(unload_done_valid),
    .unload_done_ready_o(unload_done_ready),
    .unload_done_i      (unload_done),
    .tbin_cmd_valid_o   (tbin_cmd_valid),
    .tbin_cmd_ready_i   (tbin_cmd_ready),
    .tbin_cmd_o         (tbin_cmd),
    .tbin_done_valid_i  (tbin_done_valid),
    .tbin_done_ready_o  (tbin_done_ready),
    .tbin_done_i        (tbin_done),
    .enc_cmd_valid_o    (enc_cmd_valid),
    .enc_cmd_ready_i    (enc_cmd_ready),
    .enc_cmd_o          (enc_cmd),
    .enc_done_valid_i   (enc_done_valid),
    .enc_done_ready_o   (enc_done_ready),
    .enc_done_i         (enc_done),
    .rm_cmd_valid_o     (rm_cmd_valid),
    .rm_cmd_ready_i     (rm_cmd_ready),
    .rm_cmd_o           (rm_cmd),
    .rm_done_valid_i    (rm_done_valid),
    .rm_done_ready_o    (rm_done_ready),
    .rm_done_i          (rm_done),
    .abort_job_o        (abort_job),
    .idle_job_i         (idle_dma & idle_ratrec & idle_dec & idle_crc & idle_encode),
    .err_i              (unit_err)
  );

  mnc_dma #(
    .Cfg       (Cfg),
    .axi_req_t (axi_req_t),
    .axi_resp_t(axi_resp_t)
  ) u_dma (
    .clk_i          (clk_i),
    .rst_ni         (rst_sync_n),
    .axi_req_o      (axi_req_int),
    .axi_resp_i     (axi_resp_gated),
    .rd_req_valid_i (rd_req_valid),
    .rd_req_ready_o (rd_req_ready),
    .rd_req_i       (rd_req),
    .rd_data_valid_o(rd_data_valid),
    .rd_data_ready_i(rd_data_ready),
    .rd_data_o      (rd_data),
    .wr_req_valid_i (wr_req_valid),
    .wr_req_ready_o (wr_req_ready),
    .wr_req_i       (wr_req),
    .wr_data_valid_i(wr_data_valid),
    .wr_data_ready_o(wr_data_ready),
    .wr_data_i      (wr_data),
    .wr_resp_valid_o(wr_resp_valid),
    .wr_resp_ready_i(wr_resp_ready),
    .wr_resp_o      (wr_resp),
    .abort_job_i    (abort_job),
    .idle_job_o     (idle_dma),
    .err_o          (unit_err[0])
  );

  mnc_ratrec #(
    .Cfg(Cfg)
  ) u_ratrec (
    .clk_i               (clk_i),
    .rst_ni              (rst_sync_n),
    .load_cmd_valid_i    (load_cmd_valid),
    .load_cmd_ready_o    (load_cmd_ready),
    .load_cmd_i          (load_cmd),
    .load_done_valid_o   (load_done_valid),
    .load_done_ready_i   (load_done_ready),
    .load_done_o         (load_done),
    .wb_cmd_valid_i      (wb_cmd_valid),
    .wb_cmd_ready_o      (wb_cmd_ready),
    .wb_cmd_i            (wb_cmd),
    .wb_done_valid_o     (wb_done_valid),
    .wb_done_ready_i     (wb_done_ready),
    .wb_done_o           (wb_done),
    .llr_req_valid_o     (rd_req_valid[RdClientLlr]),
    .llr_req_ready_i     (rd_req_ready[RdClientLlr]),
    .llr_req_o           (rd_req[RdClientLlr]),
    .llr_data_valid_i    (rd_data_valid[RdClientLlr]),
    .llr_data_ready_o    (rd_data_ready[RdClientLlr]),
    .llr_data_i          (rd_data[RdClientLlr]),
    .harq_req_valid_o    (rd_req_valid[RdClientHarq]),
    .harq_req_ready_i    (rd_req_ready[RdClientHarq]),
    .harq_req_o          (rd_req[RdClientHarq]),
    .harq_data_valid_i   (rd_data_valid[RdClientHarq]),
    .harq_data_ready_o   (rd_data_ready[RdClientHarq]),
    .harq_data_i         (rd_data[RdClientHarq]),
    .wb_req_valid_o      (wr_req_valid[WrClientHarq]),
    .wb_req_ready_i      (wr_req_ready[WrClientHarq]),
    .wb_req_o            (wr_req[WrClientHarq]),
    .wb_data_valid_o     (wr_data_valid[WrClientHarq]),
    .wb_data_ready_i     (wr_data_ready[WrClientHarq]),
    .wb_data_o           (wr_data[WrClientHarq]),
    .wb_resp_valid_i     (wr_resp_valid[WrClientHarq]),
    .wb_resp_ready_o     (wr_resp_ready[WrClientHarq]),
    .wb_resp_i           (wr_resp[WrClientHarq]),
    .ch_rd_en_i          (ch_rd_en),
    .ch_rd_slot_i        (ch_rd_slot),
    .ch_rd_col_i         (ch_rd_col),
    .ch_rd_data_o        (ch_rd_data),
    .ch_rd_err_o         (ch_rd_err),
    .ch_active_o         (ch_active),
    .abort_job_i         (abort_job),
    .idle_job_o          (idle_ratrec),
    .err_o               (unit_err[1])
  );

  mnc_sched #(
    .Cfg(Cfg)
  ) u_sched (
    .clk_i           (clk_i),
    .rst_ni          (rst_sync_n),
    .ctrl_i          (ctrl),
    .load_i          (sched_load),
    .busy_o          (sched_busy),
    .ready_o         (sched_ready),
    .load_err_o      (sched_load_err),
    .img_req_valid_o (rd_req_valid[RdClientSched]),
    .img_req_ready_i (rd_req_ready[RdClientSched]),
    .img_req_o       (rd_req[RdClientSched]),
    .img_data_valid_i(rd_data_valid[RdClientSched]),
    .img_data_ready_o(rd_data_ready[RdClientSched]),
    .img_data_i      (rd_data[RdClientSched]),
    .cmd_valid_i     (sched_cmd_valid),
    .cmd_ready_o     (sched_cmd_ready),
    .cmd_i           (sched_cmd),
    .col_active_i    (sched_col_active),
    .edge_valid_o    (edge_valid),
    .edge_ready_i    (edge_ready),
    .edge_o          (edge_data),
    .stop_i          (sched_stop),
    .enc_cmd_valid_i (enc_sched_cmd_valid),
    .enc_cmd_ready_o (enc_sched_cmd_ready),
    .enc_cmd_i       (enc_sched_cmd),
    .enc_edge_valid_o(enc_sched_edge_valid),
    .enc_edge_ready_i(enc_sched_edge_ready),
    .enc_edge_o      (enc_sched_edge),
    .enc_stop_i      (enc_sched_stop),
    .err_o           (unit_err[2])
  );

  mnc_dec #(
    .Cfg(Cfg)
  ) u_dec (
    .clk_i            (clk_i),
    .rst_ni           (rst_sync_n),
    .ctrl_i           (ctrl),
    .cmd_valid_i      (dec_cmd_valid),
    .cmd_ready_o      (dec_cmd_ready),
    .cmd_i            (dec_cmd),
    .done_valid_o     (dec_done_valid),
    .done_ready_i     (dec_done_ready),
    .done_o           (dec_done),
    .sched_cmd_valid_o(sched_cmd_valid),
    .sched_cmd_ready_i(sched_cmd_ready),
    .sched_cmd_o      (sched_cmd),
    .sched_col_active_o(sched_col_active),
    .edge_valid_i     (edge_valid),
    .edge_ready_o     (edge_ready),
    .edge_i           (edge_data),
    .sched_stop_o     (sched_stop),
    .ch_active_i      (ch_active),
    .ch_rd_en_o       (ch_rd_en),
    .ch_rd_slot_o     (ch_rd_slot),
    .ch_rd_col_o      (ch_rd_col),
    .ch_rd_data_i     (ch_rd_data),
    .ch_rd_err_i      (ch_rd_err),
    .hd_valid_o       (hd_valid),
    .hd_ready_i       (hd_ready),
    .hd_ctl_o         (hd_ctl),
    .hd_bits_o        (hd_bits),
    .abort_job_i      (abort_job),
    .idle_job_o       (idle_dec),
    .err_o            (unit_err[3])
  );

  mnc_crc #(
    .Cfg(Cfg)
  ) u_crc (
    .clk_i              (clk_i),
    .rst_ni             (rst_sync_n),
    .unload_cmd_valid_i (unload_cmd_valid),
    .unload_cmd_ready_o (unload_cmd_ready),
    .unload_cmd_i       (unload_cmd),
    .verdict_valid_o    (verdict_valid),
    .verdict_ready_i    (verdict_ready),
    .verdict_o          (verdict),
    .commit_valid_i     (commit_valid),
    .commit_ready_o     (commit_ready),
    .commit_i           (commit),
    .unload_done_valid_o(unload_done_valid),
    .unload_done_ready_i(unload_done_ready),
    .unload_done_o      (unload_done),
    .hd_valid_i         (hd_valid),
    .hd_ready_o         (hd_ready),
    .hd_ctl_i           (hd_ctl),
    .hd_bits_i          (hd_bits),
    .out_req_valid_o    (wr_req_valid[WrClientTb]),
    .out_req_ready_i    (wr_req_ready[WrClientTb]),
    .out_req_o          (wr_req[WrClientTb]),
    .out_data_valid_o   (wr_data_valid[WrClientTb]),
    .out_data_ready_i   (wr_data_ready[WrClientTb]),
    .out_data_o         (wr_data[WrClientTb]),
    .out_resp_valid_i   (wr_resp_valid[WrClientTb]),
    .out_resp_ready_o   (wr_resp_ready[WrClientTb]),
    .out_resp_i         (wr_resp[WrClientTb]),
    .abort_job_i        (abort_job),
    .idle_job_o         (idle_crc),
    .err_o              (unit_err[4])
  );

  if (Cfg.HasEncoder) begin : g_codec
    logic                 info_valid;
    logic                 info_ready;
    mnc_col_t             info_col;
    logic [Cfg.ZMax-1:0]  info_bits;
    logic                 cw_valid;
    logic                 cw_ready;
    mnc_col_t             cw_col;
    logic [Cfg.ZMax-1:0]  cw_bits;
    logic [1:0]           idle_tbin;
    logic [1:0]           idle_enc;
    logic [1:0]           idle_rm;

    mnc_crc_attach #(
      .Cfg(Cfg)
    ) u_crc_attach (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .cmd_valid_i    (tbin_cmd_valid),
      .cmd_ready_o    (tbin_cmd_ready),
      .cmd_i          (tbin_cmd),
      .done_valid_o   (tbin_done_valid),
      .done_ready_i   (tbin_done_ready),
      .done_o         (tbin_done),
      .rd_req_valid_o (rd_req_valid[RdClientTb]),
      .rd_req_ready_i (rd_req_ready[RdClientTb]),
      .rd_req_o       (rd_req[RdClientTb]),
      .rd_data_valid_i(rd_data_valid[RdClientTb]),
      .rd_data_ready_o(rd_data_ready[RdClientTb]),
      .rd_data_i      (rd_data[RdClientTb]),
      .info_valid_o   (info_valid),
      .info_ready_i   (info_ready),
      .info_col_o     (info_col),
      .info_bits_o    (info_bits),
      .abort_job_i    (abort_job),
      .idle_job_o     (idle_tbin),
      .err_o          (unit_err[7])
    );

    mnc_enc #(
      .Cfg(Cfg)
    ) u_enc (
      .clk_i            (clk_i),
      .rst_ni           (rst_sync_n),
      .cmd_valid_i      (enc_cmd_valid),
      .cmd_ready_o      (enc_cmd_ready),
      .cmd_i            (enc_cmd),
      .done_valid_o     (enc_done_valid),
      .done_ready_i     (enc_done_ready),
      .done_o           (enc_done),
      .info_valid_i     (info_valid),
      .info_ready_o     (info_ready),
      .info_col_i       (info_col),
      .info_bits_i      (info_bits),
      .cw_valid_o       (cw_valid),
      .cw_ready_i       (cw_ready),
      .cw_col_o         (cw_col),
      .cw_bits_o        (cw_bits),
      .sched_cmd_valid_o(enc_sched_cmd_valid),
      .sched_cmd_ready_i(enc_sched_cmd_ready),
      .sched_cmd_o      (enc_sched_cmd),
      .edge_valid_i     (enc_sched_edge_valid),
      .edge_ready_o     (enc_sched_edge_ready),
      .edge_i           (enc_sched_edge),
      .abort_job_i      (abort_job),
      .idle_job_o       (idle_enc),
      .err_o            (unit_err[5])
    );

    mnc_ratmatch #(
      .Cfg(Cfg)
    ) u_ratmatch (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .cmd_valid_i     (rm_cmd_valid),
      .cmd_ready_o     (rm_cmd_ready),
      .cmd_i           (rm_cmd),
      .done_valid_o    (rm_done_valid),
      .done_ready_i    (rm_done_ready),
      .done_o          (rm_done),
      .cw_valid_i      (cw_valid),
      .cw_ready_o      (cw_ready),
      .cw_col_i        (cw_col),
      .cw_bits_i       (cw_bits),
      .out_req_valid_o (wr_req_valid[WrClientEnc]),
      .out_req_ready_i (wr_req_ready[WrClientEnc]),
      .out_req_o       (wr_req[WrClientEnc]),
      .out_data_valid_o(wr_data_valid[WrClientEnc]),
      .out_data_ready_i(wr_data_ready[WrClientEnc]),
      .out_data_o      (wr_data[WrClientEnc]),
      .out_resp_valid_i(wr_resp_valid[WrClientEnc]),
      .out_resp_ready_o(wr_resp_ready[WrClientEnc]),
      .out_resp_i      (wr_resp[WrClientEnc]),
      .abort_job_i     (abort_job),
      .idle_job_o      (idle_rm),
      .err_o           (unit_err[6])
    );

    // the encoder ends its own pass on the final edge, so the stop stays low
    assign enc_sched_stop = 1'b0;
    assign idle_encode    = idle_tbin & idle_enc & idle_rm;
  end else begin : g_decode_only
    assign rd_req_valid[RdClientTb]   = 1'b0;
    assign rd_req[RdClientTb]         = '0;
    assign rd_data_ready[RdClientTb]  = 1'b1;
    assign wr_req_valid[WrClientEnc]  = 1'b0;
    assign wr_req[WrClientEnc]        = '0;
    assign wr_data_valid[WrClientEnc] = 1'b0;
    assign wr_data[WrClientEnc]       = '0;
    assign wr_resp_ready[WrClientEnc] = 1'b1;

    assign tbin_cmd_ready       = 1'b0;
    assign tbin_done_valid      = 1'b0;
    assign tbin_done            = '0;
    assign enc_cmd_ready        = 1'b0;
    assign enc_done_valid       = 1'b0;
    assign enc_done             = '0;
    assign rm_cmd_ready         = 1'b0;
    assign rm_done_valid        = 1'b0;
    assign rm_done              = '0;
    assign enc_sched_cmd_valid  = 1'b0;
    assign enc_sched_cmd        = '0;
    assign enc_sched_edge_ready = 1'b0;
    assign enc_sched_stop       = 1'b1;
    assign idle_encode          = 2'b11;

    logic unused_encode;
    assign unused_encode = ^{tbin_cmd_valid, tbin_cmd, tbin_done_ready, enc_cmd_valid, enc_cmd,
                             enc_done_ready, rm_cmd_valid, rm_cmd, rm_done_ready,
                             enc_sched_cmd_ready, enc_sched_edge_valid, enc_sched_edge};
  end

`ifndef SYNTHESIS
  a_no_apb_ready_in_reset: assert property (@(posedge clk_i) !rst_sync_n |-> !apb_resp_o.pready);
  a_no_axi_valid_in_reset: assert property (@(posedge clk_i)
    !rst_sync_n |-> !(axi_req_o.aw_valid || axi_req_o.w_valid || axi_req_o.ar_valid));
  a_no_axi_ready_in_reset: assert property (@(posedge clk_i)
    !rst_sync_n |-> !(axi_req_o.b_ready || axi_req_o.r_ready));
  initial begin
    assert (Cfg.AddrWidth <= AddrWidthMax)
    else $fatal(1, "address width above the descriptor's");
    assert ($bits(axi_req_o.ar.addr) == Cfg.AddrWidth)
    else $fatal(1, "axi request type does not match the configuration");
    assert ($bits(axi_req_o.ar.id) == Cfg.AxiIdWidth)
    else $fatal(1, "axi id width does not match the configuration");
  end
`endif

endmodule
