module mnc_dma_wr
  import mnc_pkg::*;
  import mnc_dma_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic               [             1:0] abort_job_i,
  output logic               [             1:0] busy_job_o,
  // write address, data and response
  output logic                                  aw_valid_o,
  input  logic                                  aw_ready_i,
  output logic               [ WrSlotWidth-1:0] aw_slot_o,
  output mnc_dma_beat_addr_t                    aw_beat_addr_o,
  output logic               [   BeatWidth-1:0] aw_last_beat_o,
  output logic                                  w_valid_o,
  input  logic                                  w_ready_i,
  output mnc_dma_wbeat_t                        w_o,
  input  logic                                  b_valid_i,
  output logic                                  b_ready_o,
  input  logic               [ WrSlotWidth-1:0] b_slot_i,
  input  logic               [             1:0] b_resp_i,
  // clients
  input  logic               [NumWrClients-1:0] req_valid_i,
  output logic               [NumWrClients-1:0] req_ready_o,
  input  mnc_dma_req_t       [NumWrClients-1:0] req_i,
  input  logic               [NumWrClients-1:0] data_valid_i,
  output logic               [NumWrClients-1:0] data_ready_o,
  input  mnc_dma_wdata_t     [NumWrClients-1:0] data_i,
  output logic               [NumWrClients-1:0] resp_valid_o,
  input  logic               [NumWrClients-1:0] resp_ready_i,
  output mnc_dma_wresp_t     [NumWrClients-1:0] resp_o,
  // buffer errors
  output mnc_err_t                              err_o,
  output logic                                  tmr_mismatch_o
);

  localparam int unsigned ClientWidth = $clog2(NumWrClients);
  localparam int unsigned ReqIndexWidth = WrReqPtrWidth - 1;
  localparam int unsigned PendingWidth = $clog2(WrSlots + 1);
  localparam int unsigned OutstandWidth = $clog2(WrOutstanding + 1);
  localparam int unsigned OutCountWidth = $clog2(WrOutDepth + 1);
  localparam int unsigned WordWidth = AxiDataWidth + WrCheckWidth;

  typedef logic [WrReqPtrWidth-1:0] ptr_t;

  // request tables, splitters, fill pointers, slot table and channel state, all triplicated
  typedef mnc_dma_req_t [NumWrClients-1:0][WrReqDepth-1:0] requests_t;

  typedef struct packed {
    ptr_t                                    tail;
    ptr_t                                    split;
    ptr_t                                    head;
    logic                                    split_active;
    mnc_dma_beat_addr_t                      split_addr;
    mnc_dma_stream_beats_t                   split_remaining;
    logic                                    fill_active;
    logic [WrSlotWidth-1:0]                  fill_slot;
    logic [BeatWidth-1:0]                    fill_beat;
    logic [WrReqDepth-1:0]                   split_done;
    logic [WrReqDepth-1:0]                   req_err;
    logic [WrReqDepth-1:0][PendingWidth-1:0] pending;
  } client_t;

  typedef client_t [NumWrClients-1:0] clients_t;

  typedef struct packed {
    logic                     busy;
    logic [ClientWidth-1:0]   client;
    logic [ReqIndexWidth-1:0] req_index;
    logic                     job;
    mnc_dma_beat_addr_t       beat_addr;
    logic [BeatWidth-1:0]     last_beat;
    logic                     req_last;
    logic [AxiStrbWidth-1:0]  strb_last;
    logic                     retried;
    logic                     data_err;
    logic                     queue_err;
    logic                     retry;
  } slot_t;

  typedef slot_t [WrSlots-1:0] slots_t;

  typedef struct packed {
    logic                     aw_valid;
    logic [WrSlotWidth-1:0]   aw_slot;
    logic [OutstandWidth-1:0] outstanding;
    logic [BeatWidth-1:0]     w_beat;
    logic                     s1_valid;
    logic [WrSlotWidth-1:0]   s1_slot;
    logic                     s1_last;
    logic                     s1_strb_last;
    logic                     b_ready;
  } channel_t;

  requests_t                                     requests;
  requests_t                                     requests_next;
  clients_t                                      clients;
  clients_t                                      clients_next;
  slots_t                                        slots;
  slots_t                                        slots_next;
  channel_t                                      channel;
  channel_t                                      channel_next;
  logic                                          requests_mismatch;
  logic                                          clients_mismatch;
  logic                                          slots_mismatch;
  logic                                          channel_mismatch;
  logic                                          full_mismatch;
  logic                                          wq_mismatch;
  logic                                          wout_mismatch;
  logic                                          alloc_arb_mismatch;
  logic                                          fill_arb_mismatch;

  // requests in order, answered at the head
  mnc_dma_req_t                                  req_q            [NumWrClients] [WrReqDepth];
  logic                                          split_done_q     [NumWrClients] [WrReqDepth];
  logic                                          req_err_q        [NumWrClients] [WrReqDepth];
  logic                  [     PendingWidth-1:0] pending_q        [NumWrClients] [WrReqDepth];
  ptr_t                                          tail_q           [NumWrClients];
  ptr_t                                          split_q          [NumWrClients];
  ptr_t                                          head_q           [NumWrClients];

  // splitters and fill state
  logic                                          split_active_q   [NumWrClients];
  mnc_dma_beat_addr_t                            split_addr_q     [NumWrClients];
  mnc_dma_stream_beats_t                         split_remaining_q[NumWrClients];
  logic                                          fill_active_q    [NumWrClients];
  logic                  [      WrSlotWidth-1:0] fill_slot_q      [NumWrClients];
  logic                  [        BeatWidth-1:0] fill_beat_q      [NumWrClients];

  // slot table
  logic                  [          WrSlots-1:0] busy_q;
  logic                  [      ClientWidth-1:0] client_q         [     WrSlots];
  logic                  [    ReqIndexWidth-1:0] req_index_q      [     WrSlots];
  logic                  [          WrSlots-1:0] job_q;
  mnc_dma_beat_addr_t                            beat_addr_q      [     WrSlots];
  logic                  [        BeatWidth-1:0] last_beat_q      [     WrSlots];
  logic                  [          WrSlots-1:0] req_last_q;
  logic                  [     AxiStrbWidth-1:0] strb_last_q      [     WrSlots];
  logic                  [          WrSlots-1:0] retried_q;
  logic                  [          WrSlots-1:0] data_err_q;
  logic                  [          WrSlots-1:0] retry_q;
  logic                  [          WrSlots-1:0] queue_err_q;
  mnc_err_t                                      err_d;

  // allocation
  logic                                          free_found;
  logic                  [      WrSlotWidth-1:0] free_slot;
  logic                  [     NumWrClients-1:0] alloc_request;
  logic                                          alloc_valid;
  logic                  [      ClientWidth-1:0] alloc_client;
  logic                  [    ReqIndexWidth-1:0] alloc_req_index;
  logic                  [        LaneWidth-1:0] alloc_tail;
  logic                                          alloc_job;
  logic                  [   BeatCountWidth-1:0] alloc_room;
  logic                                          alloc_last;
  logic                  [   BeatCountWidth-1:0] alloc_beats;
  logic                  [     AxiStrbWidth-1:0] alloc_strb_last;

  // fill
  logic                  [     NumWrClients-1:0] fill_request;
  logic                                          fill_valid;
  logic                  [      ClientWidth-1:0] fill_client;
  logic                  [      WrSlotWidth-1:0] fill_slot;
  logic                  [        BeatWidth-1:0] fill_beat;
  logic                                          fill_end;
  logic                  [     WrCheckWidth-1:0] fill_check;

  // address stage
  logic                                          full_valid;
  logic                                          full_room;
  logic                                          wq_room;
  // fill levels of these queues are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  [$clog2(WrSlots+1)-1:0] full_count;
  logic                  [    OutstandWidth-1:0] wq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  [      WrSlotWidth-1:0] full_slot;
  logic                                          full_pop;
  logic                                          retry_found;
  logic                  [      WrSlotWidth-1:0] retry_slot;
  logic                                          aw_candidate;
  logic                  [      WrSlotWidth-1:0] aw_pick;
  logic                                          aw_drop;
  logic                                          aw_take;
  logic                                          aw_valid_q;
  logic                  [      WrSlotWidth-1:0] aw_slot_q;
  logic                  [    OutstandWidth-1:0] outstanding_q;

  // data stage
  logic                                          wq_valid;
  logic                  [      WrSlotWidth-1:0] wq_slot;
  logic                                          wq_pop;
  logic                  [        BeatWidth-1:0] w_beat_q;
  logic                                          w_issue;
  logic                  [    OutCountWidth-1:0] wout_count;
  logic                                          wout_ready;
  logic                                          s1_valid_q;
  logic                  [      WrSlotWidth-1:0] s1_slot_q;
  logic                                          s1_last_q;
  logic                                          s1_strb_last_q;
  logic                  [        WordWidth-1:0] ram_rd_data;
  logic                  [     AxiDataWidth-1:0] s1_data;
  logic                                          s1_corrected;
  logic                                          s1_uncorrectable;
  mnc_dma_wbeat_t                                s1_beat;

  // response stage
  logic                                          b_ready_q;
  logic                                          b_fire;
  logic                                          b_ok;
  logic                                          b_complete;
  logic                                          b_err;

  // lowest free slot
  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int s = WrSlots - 1; s >= 0; s--) begin
      if (!busy_q[s]) begin
        free_found = 1'b1;
        free_slot  = WrSlotWidth'(s);
      end
    end
  end

  // a client fills one slot at a time
  for (genvar c = 0; c < NumWrClients; c++) begin : g_alloc_request
    assign alloc_request[c] = split_active_q[c] && !fill_active_q[c] && free_found;
    assign req_ready_o[c]   = ptr_t'(tail_q[c] - head_q[c]) < ptr_t'(WrReqDepth);
  end

  mnc_dma_arb #(
    .Width(NumWrClients)
  ) u_alloc_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .request_i(alloc_request),
    .advance_i(1'b1),
    .valid_o  (alloc_valid),
    .index_o  (alloc_client),
    .tmr_mismatch_o(alloc_arb_mismatch)
  );

  assign alloc_req_index = split_q[alloc_client][ReqIndexWidth-1:0];
  assign alloc_tail = req_q[alloc_client][alloc_req_index].len[LaneWidth-1:0];
  assign alloc_job = req_q[alloc_client][alloc_req_index].job;
  assign alloc_room      = BeatCountWidth'(BurstBeats) -
                           BeatCountWidth'(split_addr_q[alloc_client][BeatWidth-1:0]);
  assign alloc_last = split_remaining_q[alloc_client] <= StreamBeatWidth'(alloc_room);
  assign alloc_beats = alloc_last ? BeatCountWidth'(split_remaining_q[alloc_client]) : alloc_room;

  // bytes past the length are not written
  always_comb begin
    alloc_strb_last = '1;
    if (alloc_tail != '0) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        alloc_strb_last[lane] = LaneWidth'(lane) < alloc_tail;
      end
    end
  end

  // client data into the buffer, one beat a cycle
  for (genvar c = 0; c < NumWrClients; c++) begin : g_fill_request
    assign fill_request[c] = fill_active_q[c] && data_valid_i[c];
  end

  mnc_dma_arb #(
    .Width(NumWrClients)
  ) u_fill_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .request_i(fill_request),
    .advance_i(1'b1),
    .valid_o  (fill_valid),
    .index_o  (fill_client),
    .tmr_mismatch_o(fill_arb_mismatch)
  );

  always_comb begin
    data_ready_o              = '0;
    data_ready_o[fill_client] = fill_valid;
  end

  assign fill_slot = fill_slot_q[fill_client];
  assign fill_beat = fill_beat_q[fill_client];
  assign fill_end  = fill_valid && fill_beat == last_beat_q[fill_slot];

  mnc_secded_enc #(
    .DataWidth(AxiDataWidth)
  ) u_enc (
    .data_i (data_i[fill_client].data),
    .check_o(fill_check)
  );

  // request tables, splitters and fill pointers
  always_comb begin
    clients_next = clients;
    for (int c = 0; c < NumWrClients; c++) begin
      logic [ReqIndexWidth-1:0] tail_index;
      logic [ReqIndexWidth-1:0] split_index;
      tail_index  = tail_q[c][ReqIndexWidth-1:0];
      split_index = split_q[c][ReqIndexWidth-1:0];

      if (req_valid_i[c] && req_ready_o[c]) begin
        clients_next[c].tail                   = tail_q[c] + 1'b1;
        clients_next[c].split_done[tail_index] = 1'b0;
        clients_next[c].req_err[tail_index]    = 1'b0;
        clients_next[c].pending[tail_index]    = '0;
      end

      if (resp_valid_o[c] && resp_ready_i[c]) begin
        clients_next[c].head = head_q[c] + 1'b1;
      end

      // next request into the splitter
      if (!split_active_q[c] && split_q[c] != tail_q[c]) begin
        clients_next[c].split_active = 1'b1;
        clients_next[c].split_addr = req_q[c][split_index].addr[AddrWidthMax-1:LaneWidth];
        clients_next[c].split_remaining = StreamBeatWidth'(({1'b0, req_q[c][split_index].len} +
                                                  (LenWidth + 1)'(Lanes - 1)) >> LaneWidth);
      end

      if (alloc_valid && alloc_client == ClientWidth'(c)) begin
        clients_next[c].fill_active = 1'b1;
        clients_next[c].fill_slot   = free_slot;
        clients_next[c].fill_beat   = '0;
        if (alloc_last) begin
          clients_next[c].split_active            = 1'b0;
          clients_next[c].split_done[split_index] = 1'b1;
          clients_next[c].split                   = split_q[c] + 1'b1;
        end else begin
          // a burst that is not the last one ends on the next 256-byte boundary, which each
          // client finds from its own registers
          clients_next[c].split_addr      = {split_addr_q[c][BeatAddrWidth-1:BeatWidth] + 1'b1,
                                   BeatWidth'(0)};
          clients_next[c].split_remaining = split_remaining_q[c] - StreamBeatWidth'(
              BeatCountWidth'(BurstBeats) - BeatCountWidth'(split_addr_q[c][BeatWidth-1:0]));
        end
      end

      if (fill_valid && fill_client == ClientWidth'(c)) begin
        clients_next[c].fill_beat = fill_beat_q[c] + 1'b1;
        if (fill_end) begin
          clients_next[c].fill_active = 1'b0;
        end
      end

      // bursts finished or dropped, and the errors they carry
      for (int r = 0; r < WrReqDepth; r++) begin
        logic inc;
        logic dec_b;
        logic dec_drop;
        inc      = alloc_valid && alloc_client == ClientWidth'(c) &&
                   alloc_req_index == ReqIndexWidth'(r);
        dec_b    = b_complete && client_q[b_slot_i] == ClientWidth'(c) &&
                   req_index_q[b_slot_i] == ReqIndexWidth'(r);
        dec_drop = aw_take && aw_drop && client_q[aw_pick] == ClientWidth'(c) &&
                   req_index_q[aw_pick] == ReqIndexWidth'(r);
        if (inc || dec_b || dec_drop) begin
          clients_next[c].pending[r] = pending_q[c][r] + PendingWidth'(inc) - PendingWidth'(dec_b) -
                             PendingWidth'(dec_drop);
        end
        if ((dec_b && b_err) || dec_drop) begin
          clients_next[c].req_err[r] = 1'b1;
        end
      end
    end
  end

  mnc_tmr_reg #(
    .T(clients_t)
  ) u_clients (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (clients_next),
    .q_o       (clients),
    .mismatch_o(clients_mismatch)
  );

  for (genvar c = 0; c < NumWrClients; c++) begin : g_client
    assign tail_q[c]            = clients[c].tail;
    assign split_q[c]           = clients[c].split;
    assign head_q[c]            = clients[c].head;
    assign split_active_q[c]    = clients[c].split_active;
    assign split_addr_q[c]      = clients[c].split_addr;
    assign split_remaining_q[c] = clients[c].split_remaining;
    assign fill_active_q[c]     = clients[c].fill_active;
    assign fill_slot_q[c]       = clients[c].fill_slot;
    assign fill_beat_q[c]       = clients[c].fill_beat;
    for (genvar r = 0; r < WrReqDepth; r++) begin : g_request
      assign split_done_q[c][r] = clients[c].split_done[r];
      assign req_err_q[c][r]    = clients[c].req_err[r];
      assign pending_q[c][r]    = clients[c].pending[r];
      assign req_q[c][r]        = requests[c][r];
    end
  end

  always_comb begin
    requests_next = requests;
    for (int c = 0; c < NumWrClients; c++) begin
      if (req_valid_i[c] && req_ready_o[c]) begin
        requests_next[c][tail_q[c][ReqIndexWidth-1:0]] = req_i[c];
      end
    end
  end

  mnc_tmr_reg #(
    .T(requests_t)
  ) u_requests (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (|(req_valid_i & req_ready_o)),
    .d_i       (requests_next),
    .q_o       (requests),
    .mismatch_o(requests_mismatch)
  );

  // responses in request order
  for (genvar c = 0; c < NumWrClients; c++) begin : g_resp
    logic [ReqIndexWidth-1:0] head_index;
    assign head_index = head_q[c][ReqIndexWidth-1:0];
    assign resp_valid_o[c] = head_q[c] != tail_q[c] && split_done_q[c][head_index] &&
                             pending_q[c][head_index] == '0;
    assign resp_o[c].job = req_q[c][head_index].job;
    assign resp_o[c].err = req_err_q[c][head_index];
  end

  // filled bursts wait for the address channel in order
  mnc_dma_fifo #(
    .T    (logic [WrSlotWidth-1:0]),
    .Depth(WrSlots)
  ) u_full (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tmr_mismatch_o(full_mismatch),
    .in_valid_i (fill_end),
    .in_ready_o (full_room),
    .in_data_i  (fill_slot),
    .out_valid_o(full_valid),
    .out_ready_i(full_pop),
    .out_data_o (full_slot),
    .count_o    (full_count)
  );

  // a burst that is sent again goes first
  always_comb begin
    retry_found = 1'b0;
    retry_slot  = '0;
    for (int s = WrSlots - 1; s >= 0; s--) begin
      if (retry_q[s]) begin
        retry_found = 1'b1;
        retry_slot  = WrSlotWidth'(s);
      end
    end
  end

  assign aw_candidate = retry_found || full_valid;
  assign aw_pick = retry_found ? retry_slot : full_slot;
  assign aw_drop = abort_job_i[job_q[aw_pick]];
  assign aw_take      = aw_candidate && (!aw_valid_q || aw_ready_i) &&
                        (aw_drop || outstanding_q < OutstandWidth'(WrOutstanding));
  assign full_pop = aw_take && !retry_found;

  always_comb begin
    channel_next         = channel;
    channel_next.b_ready = 1'b1;
    if (aw_take && !aw_drop) begin
      channel_next.aw_valid = 1'b1;
      channel_next.aw_slot  = aw_pick;
    end else if (aw_ready_i) begin
      channel_next.aw_valid = 1'b0;
    end
    channel_next.outstanding = outstanding_q + OutstandWidth'(aw_take && !aw_drop) -
                               OutstandWidth'(b_fire);
    if (w_issue) begin
      channel_next.w_beat = wq_pop ? '0 : w_beat_q + 1'b1;
    end
    channel_next.s1_valid = w_issue;
    if (w_issue) begin
      channel_next.s1_slot      = wq_slot;
      channel_next.s1_last      = wq_pop;
      channel_next.s1_strb_last = wq_pop && req_last_q[wq_slot];
    end
  end

  mnc_tmr_reg #(
    .T(channel_t)
  ) u_channel (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (channel_next),
    .q_o       (channel),
    .mismatch_o(channel_mismatch)
  );

  assign aw_valid_q     = channel.aw_valid;
  assign aw_slot_q      = channel.aw_slot;
  assign outstanding_q  = channel.outstanding;
  assign w_beat_q       = channel.w_beat;
  assign s1_valid_q     = channel.s1_valid;
  assign s1_slot_q      = channel.s1_slot;
  assign s1_last_q      = channel.s1_last;
  assign s1_strb_last_q = channel.s1_strb_last;
  assign b_ready_q      = channel.b_ready;

  assign aw_valid_o     = aw_valid_q;
  assign aw_slot_o      = aw_slot_q;
  assign aw_beat_addr_o = beat_addr_q[aw_slot_q];
  assign aw_last_beat_o = last_beat_q[aw_slot_q];

  // data leaves only after its address was taken
  mnc_dma_fifo #(
    .T    (logic [WrSlotWidth-1:0]),
    .Depth(WrOutstanding)
  ) u_wq (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tmr_mismatch_o(wq_mismatch),
    .in_valid_i (aw_valid_q && aw_ready_i),
    .in_ready_o (wq_room),
    .in_data_i  (aw_slot_q),
    .out_valid_o(wq_valid),
    .out_ready_i(wq_pop),
    .out_data_o (wq_slot),
    .count_o    (wq_count)
  );

  assign w_issue = wq_valid &&
                   (wout_count + OutCountWidth'(s1_valid_q) < OutCountWidth'(WrOutDepth));
  assign wq_pop = w_issue && w_beat_q == last_beat_q[wq_slot];

  mnc_ram_1r1w #(
    .Width(WordWidth),
    .Depth(WrSlots * BurstBeats)
  ) u_buffer (
    .clk_i    (clk_i),
    .wr_en_i  (fill_valid),
    .wr_addr_i({fill_slot, fill_beat}),
    .wr_data_i({fill_check, data_i[fill_client].data}),
    .wr_mask_i(1'b1),
    .rd_en_i  (w_issue),
    .rd_addr_i({wq_slot, w_beat_q}),
    .rd_data_o(ram_rd_data)
  );

  mnc_secded_dec #(
    .DataWidth(AxiDataWidth)
  ) u_dec (
    .data_i         (ram_rd_data[AxiDataWidth-1:0]),
    .check_i        (ram_rd_data[WordWidth-1:AxiDataWidth]),
    .data_o         (s1_data),
    .corrected_o    (s1_corrected),
    .uncorrectable_o(s1_uncorrectable)
  );

  // a beat that cannot be corrected is sent without strobes
  always_comb begin
    s1_beat.data = s1_data;
    s1_beat.last = s1_last_q;
    s1_beat.strb = s1_strb_last_q ? strb_last_q[s1_slot_q] : '1;
    if (s1_uncorrectable) begin
      s1_beat.strb = '0;
    end
  end

  // The W queue keeps a parity bit per byte lane and strobe and three copies of WLAST and
  // the slot. A beat that an upset changed goes out without strobes, and its burst is sent
  // again from the slot, which must therefore be known for certain.
  typedef struct packed {
    mnc_dma_wbeat_t              beat;
    logic [Lanes-1:0]            par;
    logic                        strb_par;
    logic [1:0]                  last_copy;
    logic [2:0][WrSlotWidth-1:0] slot;
  } wout_t;

  wout_t wout_in;
  wout_t wout_head;
  logic  wout_bad;
  logic  w_last;
  logic [WrSlotWidth-1:0] wout_slot;

  always_comb begin
    wout_in           = '0;
    wout_in.beat      = s1_beat;
    wout_in.par       = lane_parity(s1_beat.data);
    wout_in.strb_par  = ^s1_beat.strb;
    wout_in.last_copy = {2{s1_beat.last}};
    wout_in.slot      = {3{s1_slot_q}};
  end

  mnc_dma_fifo #(
    .T      (wout_t),
    .Depth  (WrOutDepth),
    .TmrData(1'b0)
  ) u_wout (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tmr_mismatch_o(wout_mismatch),
    .in_valid_i (s1_valid_q),
    .in_ready_o (wout_ready),
    .in_data_i  (wout_in),
    .out_valid_o(w_valid_o),
    .out_ready_i(w_ready_i),
    .out_data_o (wout_head),
    .count_o    (wout_count)
  );

  assign w_last   = (wout_head.beat.last & wout_head.last_copy[0]) |
                    (wout_head.beat.last & wout_head.last_copy[1]) |
                    (wout_head.last_copy[0] & wout_head.last_copy[1]);
  assign wout_slot = (wout_head.slot[0] & wout_head.slot[1]) | (wout_head.slot[0] & wout_head.slot[2]) |
                     (wout_head.slot[1] & wout_head.slot[2]);
  assign wout_bad  = w_valid_o && (lane_parity(wout_head.beat.data) != wout_head.par ||
                                  ^wout_head.beat.strb != wout_head.strb_par);

  always_comb begin
    w_o      = wout_head.beat;
    w_o.last = w_last;
    if (wout_bad) begin
      w_o.strb = '0;
    end
  end

  // responses are always taken
  assign b_ready_o  = b_ready_q;
  assign b_fire     = b_valid_i && b_ready_q;
  assign b_ok       = b_resp_i == AxiRespOkay || b_resp_i == AxiRespExOkay;
  // A beat spoilt in the W queue leaves the slot's data intact, so the burst is sent
  // again once, as after a first SLVERR.
  assign b_complete = b_fire && ((b_ok && !queue_err_q[b_slot_i]) || retried_q[b_slot_i] ||
                                 b_resp_i == AxiRespDecErr);
  assign b_err      = !b_ok || data_err_q[b_slot_i] || queue_err_q[b_slot_i];

  // slot table
  always_comb begin
    slots_next = slots;
    for (int s = 0; s < WrSlots; s++) begin
      if (alloc_valid && free_slot == WrSlotWidth'(s)) begin
        slots_next[s].busy     = 1'b1;
        slots_next[s].job      = alloc_job;
        slots_next[s].req_last = alloc_last;
        slots_next[s].retried  = 1'b0;
        slots_next[s].data_err  = 1'b0;
        slots_next[s].queue_err = 1'b0;
        slots_next[s].retry     = 1'b0;
        slots_next[s].client    = alloc_client;
        slots_next[s].req_index = alloc_req_index;
        slots_next[s].beat_addr = split_addr_q[alloc_client];
        slots_next[s].last_beat = BeatWidth'(alloc_beats - 1'b1);
        slots_next[s].strb_last = alloc_strb_last;
      end
      if (aw_take && aw_pick == WrSlotWidth'(s)) begin
        slots_next[s].retry     = 1'b0;
        slots_next[s].queue_err = 1'b0;
        if (aw_drop) begin
          slots_next[s].busy = 1'b0;
        end
      end
      if (s1_valid_q && s1_uncorrectable && s1_slot_q == WrSlotWidth'(s)) begin
        slots_next[s].data_err = 1'b1;
      end
      if (wout_bad && w_ready_i && wout_slot == WrSlotWidth'(s)) begin
        slots_next[s].queue_err = 1'b1;
      end
      if (b_fire && b_slot_i == WrSlotWidth'(s)) begin
        if (b_complete) begin
          slots_next[s].busy = 1'b0;
        end else begin
          slots_next[s].retried = 1'b1;
          slots_next[s].retry   = 1'b1;
        end
      end
    end
  end

  mnc_tmr_reg #(
    .T(slots_t)
  ) u_slots (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (slots_next),
    .q_o       (slots),
    .mismatch_o(slots_mismatch)
  );

  for (genvar s = 0; s < WrSlots; s++) begin : g_slot
    assign busy_q[s]      = slots[s].busy;
    assign client_q[s]    = slots[s].client;
    assign req_index_q[s] = slots[s].req_index;
    assign job_q[s]       = slots[s].job;
    assign beat_addr_q[s] = slots[s].beat_addr;
    assign last_beat_q[s] = slots[s].last_beat;
    assign req_last_q[s]  = slots[s].req_last;
    assign strb_last_q[s] = slots[s].strb_last;
    assign retried_q[s]   = slots[s].retried;
    assign data_err_q[s]  = slots[s].data_err;
    assign queue_err_q[s] = slots[s].queue_err;
    assign retry_q[s]     = slots[s].retry;
  end

  assign tmr_mismatch_o = requests_mismatch || clients_mismatch || slots_mismatch
                       || channel_mismatch || full_mismatch || wq_mismatch || wout_mismatch
                       || alloc_arb_mismatch || fill_arb_mismatch;

  always_comb begin
    busy_job_o = '0;
    for (int c = 0; c < NumWrClients; c++) begin
      for (int r = 0; r < WrReqDepth; r++) begin
        logic [ReqIndexWidth-1:0] position;
        position = head_q[c][ReqIndexWidth-1:0] + ReqIndexWidth'(r);
        if (ptr_t'(r) < ptr_t'(tail_q[c] - head_q[c])) begin
          busy_job_o[req_q[c][position].job] = 1'b1;
        end
      end
    end
  end

  // A spoilt W beat counts as corrected, because its burst is sent again. When a buffer event
  // of the other job comes in the same cycle, the W event is not counted.
  always_comb begin
    err_d               = '0;
    err_d.valid         = s1_valid_q && (s1_corrected || s1_uncorrectable);
    err_d.job           = job_q[s1_slot_q];
    err_d.corrected     = s1_valid_q && s1_corrected;
    err_d.uncorrectable = s1_valid_q && s1_uncorrectable;
    err_d.kind          = (s1_valid_q && s1_uncorrectable) ? FaultEccUncorr : FaultNone;
    if (wout_bad && w_ready_i) begin
      if (!err_d.valid) begin
        err_d.valid     = 1'b1;
        err_d.job       = job_q[wout_slot];
        err_d.corrected = 1'b1;
        err_d.kind      = FaultParity;
      end else if (job_q[wout_slot] == err_d.job) begin
        if (err_d.corrected) begin
          err_d.more_corrected = ErrCountWidth'(1);
        end else begin
          err_d.corrected = 1'b1;
        end
      end
    end
  end

  mnc_err_reg u_err_reg (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (err_d),
    .q_o   (err_o)
  );

  // verilog_format: off
`ifndef SYNTHESIS
  a_wout_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q |-> wout_ready);
  a_full_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_end |-> full_room);
  a_wq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_q && aw_ready_i |-> wq_room);
  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    outstanding_q <= OutstandWidth'(WrOutstanding));
  a_b_known_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> busy_q[b_slot_i]);
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid |-> !busy_q[free_slot]);
  a_fill_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid |-> data_i[fill_client].last == (fill_end && req_last_q[fill_slot]));
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_slot_o
  ) && $stable(
      aw_beat_addr_o
  ) && $stable(
      aw_last_beat_o
  ));
  for (genvar c = 0; c < NumWrClients; c++) begin : g_assert
    a_len_nonzero :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i[c] |-> req_i[c].len != '0);
    a_addr_aligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i[c] |-> req_i[c].addr[LaneWidth-1:0] == '0);
    a_resp_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      resp_valid_o[c] && !resp_ready_i[c] |=> resp_valid_o[c] && $stable(
        resp_o[c]
    ));
  end

  // write-back response held while rate recovery's done record waits
  c_harq_resp_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    resp_valid_o[WrClientHarq] && !resp_ready_i[WrClientHarq]);
`endif
  // verilog_format: on

endmodule
