module mnc_dma_rd_prove
  import mnc_pkg::*;
  import mnc_dma_pkg::*;
  import mnc_dma_rd_proof_pkg::*;
(
  input logic                                 clk_i,
  input logic                                 rst_ni,
  input logic                                 ar_ready_i,
  input logic                                 r_valid_i,
  input logic [     RdSlotWidth-1:0]          r_slot_i,
  input logic [    NumRdClients-1:0]          req_valid_i,
  input logic [    NumRdClients-1:0][    7:0] req_offset_i,
  input logic [    NumRdClients-1:0][    8:0] req_len_i,
  input logic [    NumRdClients-1:0]          req_job_i,
  input logic [    NumRdClients-1:0]          data_ready_i
);

  localparam int unsigned BeatWindowWidth = WindowAddrWidth - LaneWidth;

  logic                                       ar_valid;
  logic           [     RdSlotWidth-1:0]      ar_slot;
  mnc_dma_beat_addr_t                         ar_beat_addr;
  logic           [       BeatWidth-1:0]      ar_last_beat;
  logic                                       r_ready;
  logic           [    AxiDataWidth-1:0]      r_data;
  logic                                       r_last;
  logic           [    NumRdClients-1:0]      req_ready;
  mnc_dma_req_t   [    NumRdClients-1:0]      req;
  logic           [    NumRdClients-1:0]      data_valid;
  mnc_dma_rdata_t [    NumRdClients-1:0]      data;
  logic           [    NumRdClients-1:0][StreamTagWidth-1:0] next_tag;
  logic           [    NumRdClients-1:0]      full;
  logic           [                 1:0]      busy_job;
  mnc_err_t                                   err;
  logic                                       tmr_mismatch;

  // start in reset
  logic initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  always_comb begin
    if (initial_q) begin
      assume (!rst_ni);
    end
  end

  // requests
  for (genvar c = 0; c < NumRdClients; c++) begin : g_req
    assign req[c].addr = mnc_addr_t'({next_tag[c], req_offset_i[c]});
    assign req[c].len  = LenWidth'(req_len_i[c]);
    assign req[c].job  = req_job_i[c];

    always_comb begin
      if (req_valid_i[c]) begin
        assume (req_len_i[c] != '0);
        assume (10'(req_offset_i[c]) + 10'(req_len_i[c]) <= 10'd256);
        assume (!full[c]);
      end
    end
  end

  mnc_dma_rd u_dut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .abort_job_i   (2'b00),
    .busy_job_o    (busy_job),
    .ar_valid_o    (ar_valid),
    .ar_ready_i    (ar_ready_i),
    .ar_slot_o     (ar_slot),
    .ar_beat_addr_o(ar_beat_addr),
    .ar_last_beat_o(ar_last_beat),
    .r_valid_i     (r_valid_i),
    .r_ready_o     (r_ready),
    .r_slot_i      (r_slot_i),
    .r_data_i      (r_data),
    .r_resp_i      (AxiRespOkay),
    .r_last_i      (r_last),
    .req_valid_i   (req_valid_i),
    .req_ready_o   (req_ready),
    .req_i         (req),
    .data_valid_o  (data_valid),
    .data_ready_i  (data_ready_i),
    .data_o        (data),
    .err_o         (err),
    .tmr_mismatch_o(tmr_mismatch)
  );

  mnc_dma_rd_check u_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_valid_i (req_valid_i),
    .req_ready_o (req_ready),
    .req_i       (req),
    .data_valid_o(data_valid),
    .data_ready_i(data_ready_i),
    .data_o      (data),
    .next_tag_o  (next_tag),
    .full_o      (full)
  );

  // Memory. Each slot has at most one burst outstanding, and its beats return in order. Bursts
  // of different slots return in any order and interleaved, after any latency.
  logic [RdSlots-1:0]                      pending_q;
  logic [RdSlots-1:0][BeatWindowWidth-1:0] beat_addr_q;
  logic [RdSlots-1:0][BeatWidth-1:0]       last_beat_q;
  logic [RdSlots-1:0][BeatWidth-1:0]       sent_q;
  logic [RdSlots-1:0][RdSlots-1:0]         older_q;
  logic                                    ar_fire;
  logic                                    r_fire;

  assign ar_fire = ar_valid && ar_ready_i;
  assign r_fire  = r_valid_i && r_ready;
  assign r_data  = memory_beat(beat_addr_q[r_slot_i] + BeatWindowWidth'(sent_q[r_slot_i]));
  assign r_last  = sent_q[r_slot_i] == last_beat_q[r_slot_i];

  always_comb begin
    if (r_valid_i) begin
      assume (pending_q[r_slot_i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      sent_q    <= '0;
    end else begin
      if (r_fire) begin
        sent_q[r_slot_i] <= sent_q[r_slot_i] + 1'b1;
        if (r_last) begin
          pending_q[r_slot_i] <= 1'b0;
          sent_q[r_slot_i]    <= '0;
        end
      end
      if (ar_fire) begin
        pending_q[ar_slot] <= 1'b1;
        sent_q[ar_slot]    <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_fire) begin
      beat_addr_q[ar_slot] <= ar_beat_addr[BeatWindowWidth-1:0];
      last_beat_q[ar_slot] <= ar_last_beat;
      older_q[ar_slot]     <= pending_q;
    end
  end

  // return order seen by the covers
  logic overtake;
  logic interleave;

  always_comb begin
    overtake   = r_fire && (older_q[r_slot_i] & pending_q) != '0;
    interleave = 1'b0;
    for (int s = 0; s < RdSlots; s++) begin
      if (r_fire && r_slot_i != RdSlotWidth'(s) && pending_q[s] && sent_q[s] != '0) begin
        interleave = 1'b1;
      end
    end
  end

  // verilog_format: off
  a_ar_slot_free: assert property (@(posedge clk_i) !rst_ni || !ar_fire || !pending_q[ar_slot]);
  a_ar_window: assert property (@(posedge clk_i) !rst_ni || !ar_valid ||
    ar_beat_addr[BeatAddrWidth-1:BeatWindowWidth] == '0);
  a_ar_no_wrap: assert property (@(posedge clk_i) !rst_ni || !ar_valid ||
    {1'b0, ar_beat_addr[BeatWidth-1:0]} + (BeatWidth + 1)'(ar_last_beat) < (BeatWidth + 1)'(BurstBeats));
  a_r_ready: assert property (@(posedge clk_i) !rst_ni || !r_valid_i || r_ready);
  a_no_event: assert property (@(posedge clk_i) !rst_ni || !err.valid);

  c_overtake: cover property (@(posedge clk_i) rst_ni && overtake);
  c_interleave: cover property (@(posedge clk_i) rst_ni && interleave);
  c_slots_busy: cover property (@(posedge clk_i) rst_ni && &pending_q);
  // verilog_format: on

endmodule
