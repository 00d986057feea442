module mnc_dma
  import mnc_pkg::*;
  import mnc_dma_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  parameter type axi_req_t = mnc_axi_req_t,
  parameter type axi_resp_t = mnc_axi_resp_t
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  output axi_req_t                          axi_req_o,
  input  axi_resp_t                         axi_resp_i,
  input  logic           [NumRdClients-1:0] rd_req_valid_i,
  output logic           [NumRdClients-1:0] rd_req_ready_o,
  input  mnc_dma_req_t   [NumRdClients-1:0] rd_req_i,
  output logic           [NumRdClients-1:0] rd_data_valid_o,
  input  logic           [NumRdClients-1:0] rd_data_ready_i,
  output mnc_dma_rdata_t [NumRdClients-1:0] rd_data_o,
  input  logic           [NumWrClients-1:0] wr_req_valid_i,
  output logic           [NumWrClients-1:0] wr_req_ready_o,
  input  mnc_dma_req_t   [NumWrClients-1:0] wr_req_i,
  input  logic           [NumWrClients-1:0] wr_data_valid_i,
  output logic           [NumWrClients-1:0] wr_data_ready_o,
  input  mnc_dma_wdata_t [NumWrClients-1:0] wr_data_i,
  output logic           [NumWrClients-1:0] wr_resp_valid_o,
  input  logic           [NumWrClients-1:0] wr_resp_ready_i,
  output mnc_dma_wresp_t [NumWrClients-1:0] wr_resp_o,
  input  logic           [             1:0] abort_job_i,
  output logic           [             1:0] idle_job_o,
  output mnc_err_t                          err_o
);

  localparam int unsigned IdWidth = Cfg.AxiIdWidth;
  localparam int unsigned AddrWidth = Cfg.AddrWidth;

  logic                                  ar_valid;
  logic               [ RdSlotWidth-1:0] ar_slot;
  mnc_dma_beat_addr_t                    ar_beat_addr;
  logic               [   BeatWidth-1:0] ar_last_beat;
  logic                                  r_ready;
  logic                                  aw_valid;
  logic               [ WrSlotWidth-1:0] aw_slot;
  mnc_dma_beat_addr_t                    aw_beat_addr;
  logic               [   BeatWidth-1:0] aw_last_beat;
  logic                                  w_valid;
  mnc_dma_wbeat_t                        w_beat;
  logic                                  b_ready;
  logic               [             1:0] rd_busy;
  logic               [             1:0] wr_busy;
  mnc_err_t                              rd_err;
  mnc_err_t                              wr_err;

  logic               [NumRdClients-1:0] rd_req_ready;
  logic               [NumWrClients-1:0] wr_req_ready;
  logic                                  live_q;
  // The port list has no place for masked upsets, so the triplicated state of the engines
  // corrects them without a count.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  rd_mismatch;
  logic                                  wr_mismatch;
  logic                                  rd_err_mismatch;
  logic                                  wr_err_mismatch;
  logic                                  live_mismatch;
  logic                                  err_arb_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  // no request is taken in reset or in the first cycle after it
  mnc_tmr_reg #(
    .T(logic)
  ) u_live (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (1'b1),
    .q_o       (live_q),
    .mismatch_o(live_mismatch)
  );

  assign rd_req_ready_o = live_q ? rd_req_ready : '0;
  assign wr_req_ready_o = live_q ? wr_req_ready : '0;

  mnc_dma_rd u_rd (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .abort_job_i   (abort_job_i),
    .busy_job_o    (rd_busy),
    .ar_valid_o    (ar_valid),
    .ar_ready_i    (axi_resp_i.ar_ready),
    .ar_slot_o     (ar_slot),
    .ar_beat_addr_o(ar_beat_addr),
    .ar_last_beat_o(ar_last_beat),
    .r_valid_i     (axi_resp_i.r_valid),
    .r_ready_o     (r_ready),
    .r_slot_i      (axi_resp_i.r.id[RdSlotWidth-1:0]),
    .r_data_i      (axi_resp_i.r.data),
    .r_resp_i      (axi_resp_i.r.resp),
    .r_last_i      (axi_resp_i.r.last),
    .req_valid_i   (rd_req_valid_i & rd_req_ready_o),
    .req_ready_o   (rd_req_ready),
    .req_i         (rd_req_i),
    .data_valid_o  (rd_data_valid_o),
    .data_ready_i  (rd_data_ready_i),
    .data_o        (rd_data_o),
    .err_o         (rd_err),
    .tmr_mismatch_o(rd_mismatch)
  );

  mnc_dma_wr u_wr (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .abort_job_i   (abort_job_i),
    .busy_job_o    (wr_busy),
    .aw_valid_o    (aw_valid),
    .aw_ready_i    (axi_resp_i.aw_ready),
    .aw_slot_o     (aw_slot),
    .aw_beat_addr_o(aw_beat_addr),
    .aw_last_beat_o(aw_last_beat),
    .w_valid_o     (w_valid),
    .w_ready_i     (axi_resp_i.w_ready),
    .w_o           (w_beat),
    .b_valid_i     (axi_resp_i.b_valid),
    .b_ready_o     (b_ready),
    .b_slot_i      (axi_resp_i.b.id[WrSlotWidth-1:0]),
    .b_resp_i      (axi_resp_i.b.resp),
    .req_valid_i   (wr_req_valid_i & wr_req_ready_o),
    .req_ready_o   (wr_req_ready),
    .req_i         (wr_req_i),
    .data_valid_i  (wr_data_valid_i),
    .data_ready_o  (wr_data_ready_o),
    .data_i        (wr_data_i),
    .resp_valid_o  (wr_resp_valid_o),
    .resp_ready_i  (wr_resp_ready_i),
    .resp_o        (wr_resp_o),
    .err_o         (wr_err),
    .tmr_mismatch_o(wr_mismatch)
  );

  // manager channels
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.ar.id    = IdWidth'(ar_slot);
    axi_req_o.ar.addr  = AddrWidth'({ar_beat_addr, {LaneWidth{1'b0}}});
    axi_req_o.ar.len   = 8'(ar_last_beat);
    axi_req_o.ar.size  = AxiSizeBeat;
    axi_req_o.ar.burst = AxiBurstIncr;
    axi_req_o.ar.cache = AxiCacheNone;
    axi_req_o.r_ready  = r_ready;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.aw.id    = IdWidth'(aw_slot);
    axi_req_o.aw.addr  = AddrWidth'({aw_beat_addr, {LaneWidth{1'b0}}});
    axi_req_o.aw.len   = 8'(aw_last_beat);
    axi_req_o.aw.size  = AxiSizeBeat;
    axi_req_o.aw.burst = AxiBurstIncr;
    axi_req_o.aw.cache = AxiCacheNone;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.w.data   = w_beat.data;
    axi_req_o.w.strb   = w_beat.strb;
    axi_req_o.w.last   = w_beat.last;
    axi_req_o.b_ready  = b_ready;
  end

  assign idle_job_o = ~(rd_busy | wr_busy);

  // error events, both engines in turn
  logic           rd_err_valid;
  logic           wr_err_valid;
  mnc_err_t       rd_err_head;
  mnc_err_t       wr_err_head;
  logic           err_pick_valid;
  logic           err_pick;
  mnc_err_t       err_d;
  logic           rd_err_room;
  logic           wr_err_room;
  // fill levels of these queues are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [2:0] rd_err_count;
  logic     [2:0] wr_err_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mnc_dma_fifo #(
    .T    (mnc_err_t),
    .Depth(4)
  ) u_rd_err (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tmr_mismatch_o(rd_err_mismatch),
    .in_valid_i (rd_err.valid),
    .in_ready_o (rd_err_room),
    .in_data_i  (rd_err),
    .out_valid_o(rd_err_valid),
    .out_ready_i(err_pick_valid && !err_pick),
    .out_data_o (rd_err_head),
    .count_o    (rd_err_count)
  );

  mnc_dma_fifo #(
    .T    (mnc_err_t),
    .Depth(4)
  ) u_wr_err (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tmr_mismatch_o(wr_err_mismatch),
    .in_valid_i (wr_err.valid),
    .in_ready_o (wr_err_room),
    .in_data_i  (wr_err),
    .out_valid_o(wr_err_valid),
    .out_ready_i(err_pick_valid && err_pick),
    .out_data_o (wr_err_head),
    .count_o    (wr_err_count)
  );

  mnc_dma_arb #(
    .Width(2)
  ) u_err_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .request_i({wr_err_valid, rd_err_valid}),
    .advance_i(1'b1),
    .valid_o  (err_pick_valid),
    .index_o  (err_pick),
    .tmr_mismatch_o(err_arb_mismatch)
  );

  always_comb begin
    err_d       = err_pick ? wr_err_head : rd_err_head;
    err_d.valid = err_pick_valid;
  end

  mnc_err_reg u_err_reg (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (err_d),
    .q_o   (err_o)
  );

  // verilog_format: off
`ifndef SYNTHESIS
  // manager-side protocol checks
  logic [3:0] reads_out_q;
  logic [2:0] writes_out_q;
  logic [4:0] aw_ahead_q;
  logic [4:0] w_beats_q;

  logic       ar_fire;
  logic       r_done;
  logic       aw_fire;
  logic       w_fire;
  logic       b_fire;

  assign ar_fire = axi_req_o.ar_valid && axi_resp_i.ar_ready;
  assign r_done  = axi_resp_i.r_valid && axi_req_o.r_ready && axi_resp_i.r.last;
  assign aw_fire = axi_req_o.aw_valid && axi_resp_i.aw_ready;
  assign w_fire  = axi_req_o.w_valid && axi_resp_i.w_ready;
  assign b_fire  = axi_resp_i.b_valid && axi_req_o.b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_out_q  <= '0;
      writes_out_q <= '0;
      aw_ahead_q   <= '0;
      w_beats_q    <= '0;
    end else begin
      reads_out_q  <= reads_out_q + 4'(ar_fire) - 4'(r_done);
      writes_out_q <= writes_out_q + 3'(aw_fire) - 3'(b_fire);
      aw_ahead_q   <= aw_ahead_q + 5'(aw_fire) - 5'(w_fire && axi_req_o.w.last);
      w_beats_q    <= (w_fire && axi_req_o.w.last) ? '0 : w_beats_q + 5'(w_fire);
    end
  end

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.ar_valid && !axi_resp_i.ar_ready |=> axi_req_o.ar_valid &&
      $stable(
      axi_req_o.ar
  ));
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid && !axi_resp_i.aw_ready |=> axi_req_o.aw_valid &&
      $stable(
      axi_req_o.aw
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.w_valid && !axi_resp_i.w_ready |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ));
  a_reads_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reads_out_q <= 4'(RdSlots));
  a_writes_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_out_q <= 3'(WrOutstanding));
  a_ar_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.ar_valid |-> axi_req_o.ar.len < 8'(BurstBeats) &&
      axi_req_o.ar.size == AxiSizeBeat && axi_req_o.ar.burst == AxiBurstIncr &&
      {1'b0, axi_req_o.ar.addr[11:LaneWidth]} + 9'(axi_req_o.ar.len) < 9'd256);
  a_aw_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid |-> axi_req_o.aw.len < 8'(BurstBeats) &&
      axi_req_o.aw.size == AxiSizeBeat && axi_req_o.aw.burst == AxiBurstIncr &&
      {1'b0, axi_req_o.aw.addr[11:LaneWidth]} + 9'(axi_req_o.aw.len) < 9'd256);
  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.w_valid |-> aw_ahead_q != '0);
  a_w_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire |-> w_beats_q < 5'(BurstBeats));
  a_r_id_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_resp_i.r_valid |-> axi_resp_i.r.id < IdWidth'(RdSlots));
  a_b_id_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_resp_i.b_valid |-> axi_resp_i.b.id < IdWidth'(WrSlots));
  a_rd_err_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_err.valid |-> rd_err_room);
  a_wr_err_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_err.valid |-> wr_err_room);
  initial begin
    assert (IdWidth >= RdSlotWidth && IdWidth >= WrSlotWidth)
    else $fatal(1, "AXI ID width below the slot index width");
  end

  // a write client's next request taken in the cycle of a response to an earlier one
  c_tb_request_and_response :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_i[WrClientTb] && wr_req_ready_o[WrClientTb] &&
      wr_resp_valid_o[WrClientTb] && wr_resp_ready_i[WrClientTb]);
  c_harq_request_and_response :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_i[WrClientHarq] && wr_req_ready_o[WrClientHarq] &&
      wr_resp_valid_o[WrClientHarq] && wr_resp_ready_i[WrClientHarq]);
`endif
  // verilog_format: on

endmodule
