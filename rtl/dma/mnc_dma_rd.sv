module mnc_dma_rd
  import mnc_pkg::*;
  import mnc_dma_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic               [             1:0] abort_job_i,
  output logic               [             1:0] busy_job_o,
  // read address and data
  output logic                                  ar_valid_o,
  input  logic                                  ar_ready_i,
  output logic               [ RdSlotWidth-1:0] ar_slot_o,
  output mnc_dma_beat_addr_t                    ar_beat_addr_o,
  output logic               [   BeatWidth-1:0] ar_last_beat_o,
  input  logic                                  r_valid_i,
  output logic                                  r_ready_o,
  input  logic               [ RdSlotWidth-1:0] r_slot_i,
  input  logic               [AxiDataWidth-1:0] r_data_i,
  input  logic               [             1:0] r_resp_i,
  input  logic                                  r_last_i,
  // clients
  input  logic               [NumRdClients-1:0] req_valid_i,
  output logic               [NumRdClients-1:0] req_ready_o,
  input  mnc_dma_req_t       [NumRdClients-1:0] req_i,
  output logic               [NumRdClients-1:0] data_valid_o,
  input  logic               [NumRdClients-1:0] data_ready_i,
  output mnc_dma_rdata_t     [NumRdClients-1:0] data_o,
  // buffer errors
  output mnc_err_t                              err_o,
  output logic                                  tmr_mismatch_o
);

  localparam int unsigned ClientWidth = $clog2(NumRdClients);
  localparam int unsigned TryWidth = $clog2(ParityRetries + 1);

  // splitters
  logic [NumRdClients-1:0] burst_valid;
  logic [NumRdClients-1:0] burst_ready;
  mnc_dma_rd_burst_t [NumRdClients-1:0] burst;
  logic [NumRdClients-1:0][1:0] split_busy;
  logic [NumRdClients-1:0] queue_space;
  logic [NumRdClients-1:0] cut;

  // slot table, triplicated
  typedef struct packed {
    logic                      busy;
    logic                      job;
    logic [BeatWidth-1:0]      last_beat;
    logic                      inflight;
    logic                      queued;
    logic                      reissue;
    logic [BeatCountWidth-1:0] count;
    logic [BeatCountWidth-1:0] valid;
    logic                      bad;
    logic                      decerr;
    logic                      slverr_retry;
    logic [TryWidth-1:0]       parity_tries;
    logic                      redo;
    logic                      failed;
    logic                      orphan;
    mnc_dma_beat_addr_t        beat_addr;
  } slot_t;

  typedef slot_t [RdSlots-1:0] slots_t;

  slots_t slots;
  slots_t slots_next;
  logic [RdSlots-1:0] busy_q;
  logic [RdSlots-1:0] job_q;
  mnc_dma_beat_addr_t beat_addr_q[RdSlots];
  logic [RdSlots-1:0][BeatWidth-1:0] last_beat_q;
  logic [RdSlots-1:0] inflight_q;
  logic [RdSlots-1:0] queued_q;
  logic [RdSlots-1:0] reissue_q;
  logic [RdSlots-1:0][BeatCountWidth-1:0] count_q;
  logic [RdSlots-1:0][BeatCountWidth-1:0] valid_q;
  logic [RdSlots-1:0] bad_q;
  logic [RdSlots-1:0] decerr_q;
  logic [RdSlots-1:0] slverr_retry_q;
  logic [RdSlots-1:0][TryWidth-1:0] parity_tries_q;
  logic [RdSlots-1:0] redo_q;
  logic [RdSlots-1:0] failed_q;
  logic [RdSlots-1:0] orphan_q;
  logic slots_mismatch;
  logic [NumRdClients-1:0] split_mismatch;
  logic new_mismatch;
  logic deliver_mismatch;
  logic alloc_arb_mismatch;
  logic pend_mismatch;

  // allocation
  logic [NumRdClients-1:0] alloc_request;
  logic alloc_grant_valid;
  logic [ClientWidth-1:0] alloc_client;
  mnc_dma_rd_burst_t alloc_burst;
  logic free_found;
  logic [RdSlotWidth-1:0] free_slot;
  logic alloc_valid;
  mnc_dma_rd_entry_t alloc_entry;

  // address stage
  logic new_valid;
  logic new_room;
  // fill levels of these queues are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RdSlotWidth:0] new_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RdSlotWidth-1:0] new_slot;
  logic new_pop;
  logic reissue_found;
  logic [RdSlotWidth-1:0] reissue_slot;
  logic ar_load_ready;
  logic ar_take;
  logic [RdSlotWidth-1:0] ar_pick;
  logic ar_drop;
  logic ar_valid_q;
  logic [RdSlotWidth-1:0] ar_slot_q;

  // data and delivery
  logic r_fire;
  logic r_ok;
  logic r_ready_q;
  logic [AxiDataWidth+Lanes-1:0] r_word;
  logic ram_rd_en;
  logic [RdSlotWidth+BeatWidth-1:0] ram_rd_addr;
  logic [AxiDataWidth+Lanes-1:0] ram_rd_data;
  logic perr_valid;
  logic [1:0][$clog2(NumRdClients+1)-1:0] out_perr_count;
  logic [1:0][$clog2(NumRdClients+2)-1:0] out_corr_count;
  logic [RdSlotWidth-1:0] perr_slot;
  logic [BeatWidth-1:0] perr_beat;
  logic release_valid;
  logic [RdSlotWidth-1:0] release_slot;
  logic orphan_valid;
  logic [RdSlotWidth-1:0] orphan_slot;
  mnc_dma_rd_out_t [NumRdClients-1:0] out;
  logic [NumRdClients-1:0][1:0][RdStreamCount-1:0] streams_q;

  for (genvar c = 0; c < NumRdClients; c++) begin : g_split
    mnc_dma_rd_split u_split (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid_i[c]),
      .req_ready_o  (req_ready_o[c]),
      .req_i        (req_i[c]),
      .abort_job_i  (abort_job_i),
      .cut_i        (cut[c]),
      .burst_valid_o(burst_valid[c]),
      .burst_ready_i(burst_ready[c]),
      .burst_o      (burst[c]),
      .busy_job_o   (split_busy[c]),
      .tmr_mismatch_o(split_mismatch[c])
    );
  end

  // Lowest free slot. A slot released in this cycle counts as free, because every cycle of
  // the slot loop costs read rate at a memory latency of 100 cycles.
  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int s = RdSlots - 1; s >= 0; s--) begin
      if (!busy_q[s] || (release_valid && release_slot == RdSlotWidth'(s))) begin
        free_found = 1'b1;
        free_slot  = RdSlotWidth'(s);
      end
    end
  end

  // one burst or marker a cycle, clients in turn
  for (genvar c = 0; c < NumRdClients; c++) begin : g_alloc_request
    assign alloc_request[c] = burst_valid[c] && queue_space[c] && (burst[c].marker || free_found);
  end

  mnc_dma_arb #(
    .Width(NumRdClients)
  ) u_alloc_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .request_i(alloc_request),
    .advance_i(1'b1),
    .valid_o  (alloc_grant_valid),
    .index_o  (alloc_client),
    .tmr_mismatch_o(alloc_arb_mismatch)
  );

  assign alloc_burst = burst[alloc_client];
  assign alloc_valid = alloc_grant_valid && !alloc_burst.marker;

  always_comb begin
    burst_ready               = '0;
    burst_ready[alloc_client] = alloc_grant_valid;
  end

  assign alloc_entry.marker = alloc_burst.marker;
  assign alloc_entry.slot   = free_slot;
  assign alloc_entry.first  = alloc_burst.first;
  assign alloc_entry.last   = alloc_burst.last;
  assign alloc_entry.offset = alloc_burst.offset;
  assign alloc_entry.flush  = alloc_burst.flush;
  assign alloc_entry.job    = alloc_burst.job;

  // new bursts wait for the address channel in allocation order
  mnc_dma_fifo #(
    .T    (logic [RdSlotWidth-1:0]),
    .Depth(RdSlots)
  ) u_new (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .tmr_mismatch_o(new_mismatch),
    .in_valid_i (alloc_valid),
    .in_ready_o (new_room),
    .in_data_i  (free_slot),
    .out_valid_o(new_valid),
    .out_ready_i(new_pop),
    .out_data_o (new_slot),
    .count_o    (new_count)
  );

  // re-issues go first
  always_comb begin
    reissue_found = 1'b0;
    reissue_slot  = '0;
    for (int s = RdSlots - 1; s >= 0; s--) begin
      if (reissue_q[s]) begin
        reissue_found = 1'b1;
        reissue_slot  = RdSlotWidth'(s);
      end
    end
  end

  assign ar_load_ready = !ar_valid_q || ar_ready_i;
  assign ar_take       = ar_load_ready && (reissue_found || new_valid);
  assign ar_pick       = reissue_found ? reissue_slot : new_slot;
  assign ar_drop       = orphan_q[ar_pick] || abort_job_i[job_q[ar_pick]];
  assign new_pop       = ar_take && !reissue_found;

  // address stage and read ready, triplicated
  typedef struct packed {
    logic                   ar_valid;
    logic [RdSlotWidth-1:0] ar_slot;
    logic                   r_ready;
  } channel_t;

  channel_t channel;
  channel_t channel_next;
  logic     channel_mismatch;

  always_comb begin
    channel_next         = channel;
    channel_next.r_ready = 1'b1;
    if (ar_take && !ar_drop) begin
      channel_next.ar_valid = 1'b1;
      channel_next.ar_slot  = ar_pick;
    end else if (ar_ready_i) begin
      channel_next.ar_valid = 1'b0;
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

  assign ar_valid_q = channel.ar_valid;
  assign ar_slot_q  = channel.ar_slot;
  assign r_ready_q  = channel.r_ready;

  assign ar_valid_o     = ar_valid_q;
  assign ar_slot_o      = ar_slot_q;
  assign ar_beat_addr_o = beat_addr_q[ar_slot_q];
  assign ar_last_beat_o = last_beat_q[ar_slot_q];

  // every burst has its slot, so read data is always taken
  assign r_ready_o = r_ready_q;
  assign r_fire    = r_valid_i && r_ready_q;
  assign r_ok      = r_resp_i == AxiRespOkay || r_resp_i == AxiRespExOkay;

  // slot table
  logic [RdSlots-1:0] beat_bad;
  logic [RdSlots-1:0] beat_decerr;

  assign beat_bad    = bad_q | {RdSlots{!r_ok}};
  assign beat_decerr = decerr_q | {RdSlots{r_resp_i == AxiRespDecErr}};

  always_comb begin
    slots_next = slots;
    for (int s = 0; s < RdSlots; s++) begin
      if (alloc_valid && free_slot == RdSlotWidth'(s)) begin
        slots_next[s].busy         = 1'b1;
        slots_next[s].job          = alloc_burst.job;
        slots_next[s].last_beat    = alloc_burst.last_beat;
        slots_next[s].inflight     = 1'b0;
        slots_next[s].queued       = 1'b1;
        slots_next[s].reissue      = 1'b0;
        slots_next[s].count        = '0;
        slots_next[s].valid        = '0;
        slots_next[s].bad          = 1'b0;
        slots_next[s].decerr       = 1'b0;
        slots_next[s].slverr_retry = 1'b0;
        slots_next[s].parity_tries = '0;
        slots_next[s].redo         = 1'b0;
        slots_next[s].failed       = 1'b0;
        slots_next[s].orphan       = 1'b0;
        slots_next[s].beat_addr    = alloc_burst.beat_addr;
      end else begin
        // address sent, or dropped for an aborted job
        if (ar_take && ar_pick == RdSlotWidth'(s)) begin
          slots_next[s].queued  = 1'b0;
          slots_next[s].reissue = 1'b0;
          if (ar_drop) begin
            slots_next[s].failed = 1'b1;
            slots_next[s].valid  = '0;
          end else begin
            slots_next[s].inflight = 1'b1;
          end
        end

        // read data
        if (r_fire && r_slot_i == RdSlotWidth'(s)) begin
          slots_next[s].count = count_q[s] + 1'b1;
          if (!failed_q[s]) begin
            slots_next[s].bad    = beat_bad[s];
            slots_next[s].decerr = beat_decerr[s];
            if (!beat_bad[s]) begin
              slots_next[s].valid = valid_q[s] + 1'b1;
            end
          end
          if (r_last_i) begin
            slots_next[s].inflight = 1'b0;
            if (beat_bad[s] && !failed_q[s] && !redo_q[s]) begin
              if (beat_decerr[s] || slverr_retry_q[s] || abort_job_i[job_q[s]]) begin
                slots_next[s].failed = 1'b1;
              end else begin
                slots_next[s].slverr_retry = 1'b1;
                slots_next[s].redo         = 1'b1;
              end
            end
          end
        end

        // parity error on delivery
        if (perr_valid && perr_slot == RdSlotWidth'(s)) begin
          if (parity_tries_q[s] == TryWidth'(ParityRetries) || failed_q[s]) begin
            slots_next[s].failed = 1'b1;
            slots_next[s].valid  = {1'b0, perr_beat};
            slots_next[s].redo   = 1'b0;
          end else begin
            slots_next[s].parity_tries = parity_tries_q[s] + 1'b1;
            slots_next[s].redo         = 1'b1;
          end
        end

        // re-issue once the earlier attempt is complete, a cycle later when a
        // parity error on the same slot has just updated its state
        if (redo_q[s] && !inflight_q[s] && !queued_q[s] &&
            !(perr_valid && perr_slot == RdSlotWidth'(s))) begin
          slots_next[s].redo = 1'b0;
          if (orphan_q[s] || abort_job_i[job_q[s]]) begin
            slots_next[s].failed = 1'b1;
          end else begin
            slots_next[s].reissue = 1'b1;
            slots_next[s].queued  = 1'b1;
            slots_next[s].count   = '0;
            slots_next[s].valid   = '0;
            slots_next[s].bad     = 1'b0;
            slots_next[s].decerr  = 1'b0;
          end
        end

        if (orphan_valid && orphan_slot == RdSlotWidth'(s)) begin
          slots_next[s].orphan = 1'b1;
        end

        // release after delivery, or once an orphan has no traffic left
        if ((release_valid && release_slot == RdSlotWidth'(s)) ||
            (busy_q[s] && orphan_q[s] && !inflight_q[s] && !queued_q[s] && !redo_q[s])) begin
          slots_next[s].busy = 1'b0;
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

  for (genvar s = 0; s < RdSlots; s++) begin : g_slot
    assign busy_q[s]         = slots[s].busy;
    assign job_q[s]          = slots[s].job;
    assign last_beat_q[s]    = slots[s].last_beat;
    assign inflight_q[s]     = slots[s].inflight;
    assign queued_q[s]       = slots[s].queued;
    assign reissue_q[s]      = slots[s].reissue;
    assign count_q[s]        = slots[s].count;
    assign valid_q[s]        = slots[s].valid;
    assign bad_q[s]          = slots[s].bad;
    assign decerr_q[s]       = slots[s].decerr;
    assign slverr_retry_q[s] = slots[s].slverr_retry;
    assign parity_tries_q[s] = slots[s].parity_tries;
    assign redo_q[s]         = slots[s].redo;
    assign failed_q[s]       = slots[s].failed;
    assign orphan_q[s]       = slots[s].orphan;
    assign beat_addr_q[s]    = slots[s].beat_addr;
  end

  // reassembly buffer with parity on every byte
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_parity
    assign r_word[AxiDataWidth+lane] = ^r_data_i[lane*8+:8];
  end
  assign r_word[AxiDataWidth-1:0] = r_data_i;

  // one spare word, because the wrapper's address range check wraps at a
  // power-of-two depth
  mnc_ram_1r1w #(
    .Width(AxiDataWidth + Lanes),
    .Depth(RdSlots * BurstBeats + 1)
  ) u_buffer (
    .clk_i    (clk_i),
    .wr_en_i  (r_fire),
    .wr_addr_i({1'b0, r_slot_i, count_q[r_slot_i][BeatWidth-1:0]}),
    .wr_data_i(r_word),
    .wr_mask_i(1'b1),
    .rd_en_i  (ram_rd_en),
    .rd_addr_i({1'b0, ram_rd_addr}),
    .rd_data_o(ram_rd_data)
  );

  mnc_dma_rd_deliver u_deliver (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .abort_job_i     (abort_job_i),
    .push_valid_i    (alloc_grant_valid),
    .push_client_i   (alloc_client),
    .push_entry_i    (alloc_entry),
    .queue_space_o   (queue_space),
    .cut_o           (cut),
    .slot_valid_i    (valid_q),
    .slot_last_beat_i(last_beat_q),
    .slot_redo_i     (redo_q),
    .slot_failed_i   (failed_q),
    .ram_rd_en_o     (ram_rd_en),
    .ram_rd_addr_o   (ram_rd_addr),
    .ram_rd_data_i   (ram_rd_data),
    .perr_valid_o    (perr_valid),
    .perr_slot_o     (perr_slot),
    .perr_beat_o     (perr_beat),
    .release_valid_o (release_valid),
    .release_slot_o  (release_slot),
    .orphan_valid_o  (orphan_valid),
    .orphan_slot_o   (orphan_slot),
    .data_valid_o    (data_valid_o),
    .data_ready_i    (data_ready_i),
    .data_o          (out),
    .out_perr_count_o(out_perr_count),
    .out_corr_count_o(out_corr_count),
    .tmr_mismatch_o  (deliver_mismatch)
  );

  for (genvar c = 0; c < NumRdClients; c++) begin : g_data
    assign data_o[c] = out[c].rdata;
  end

  // open streams per client and job, triplicated
  typedef logic [NumRdClients-1:0][1:0][RdStreamCount-1:0] streams_t;

  streams_t streams_next;
  logic     streams_mismatch;

  always_comb begin
    for (int c = 0; c < NumRdClients; c++) begin
      for (int j = 0; j < 2; j++) begin
        streams_next[c][j] = streams_q[c][j] +
            RdStreamCount'(req_valid_i[c] && req_ready_o[c] && req_i[c].job == 1'(j)) -
            RdStreamCount'(data_valid_o[c] && data_ready_i[c] && out[c].rdata.last &&
                           out[c].job == 1'(j));
      end
    end
  end

  mnc_tmr_reg #(
    .T(streams_t)
  ) u_streams (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (streams_next),
    .q_o       (streams_q),
    .mismatch_o(streams_mismatch)
  );

  always_comb begin
    busy_job_o = '0;
    for (int j = 0; j < 2; j++) begin
      for (int s = 0; s < RdSlots; s++) begin
        busy_job_o[j] = busy_job_o[j] || (busy_q[s] && job_q[s] == 1'(j));
      end
      for (int c = 0; c < NumRdClients; c++) begin
        busy_job_o[j] = busy_job_o[j] || streams_q[c][j] != '0 || split_busy[c][j];
      end
    end
  end

  // Parity events. Output-queue errors wait per job and join the next event of their job, so
  // several errors in one cycle leave one event with a further count.
  localparam int unsigned PendWidth = 2;

  // pending counts per job, triplicated
  typedef struct packed {
    logic [1:0][PendWidth-1:0] uncorr;
    logic [1:0][PendWidth-1:0] corr;
  } pend_t;

  logic                               perr_final;
  logic                               perr_job;
  pend_t                              pend;
  pend_t                              pend_next;
  logic [1:0][PendWidth-1:0]          pend_q;
  logic [1:0][PendWidth:0]            pend_now;
  logic                               emit_job;
  logic [PendWidth+1:0]               emit_count;
  logic [1:0][PendWidth-1:0]          pend_corr_q;
  logic [1:0][PendWidth+1:0]          corr_now;
  logic [PendWidth+2:0]               emit_corr;
  mnc_err_t                           err_d;

  assign perr_final = perr_valid && (parity_tries_q[perr_slot] == TryWidth'(ParityRetries) ||
                                     failed_q[perr_slot]);
  assign perr_job   = job_q[perr_slot];

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      pend_now[j] = (PendWidth + 1)'(pend_q[j]) + (PendWidth + 1)'(out_perr_count[j]);
    end
    for (int j = 0; j < 2; j++) begin
      corr_now[j] = (PendWidth + 2)'(pend_corr_q[j]) + (PendWidth + 2)'(out_corr_count[j]);
    end
    emit_job   = perr_valid ? perr_job : (pend_now[0] == '0 && corr_now[0] == '0);
    emit_count = (PendWidth + 2)'(pend_now[emit_job]) + (PendWidth + 2)'(perr_final);
    emit_corr  = (PendWidth + 3)'(corr_now[emit_job]) + (PendWidth + 3)'(perr_valid && !perr_final);
  end

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      if (1'(j) == emit_job) begin
        pend_next.uncorr[j] = '0;
        pend_next.corr[j]   = '0;
      end else begin
        pend_next.uncorr[j] = (pend_now[j] > (PendWidth + 1)'({PendWidth{1'b1}})) ? '1 :
                              PendWidth'(pend_now[j]);
        pend_next.corr[j]   = (corr_now[j] > (PendWidth + 2)'({PendWidth{1'b1}})) ? '1 :
                              PendWidth'(corr_now[j]);
      end
    end
  end

  mnc_tmr_reg #(
    .T(pend_t)
  ) u_pend (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (pend_next),
    .q_o       (pend),
    .mismatch_o(pend_mismatch)
  );

  assign pend_q      = pend.uncorr;
  assign pend_corr_q = pend.corr;

  always_comb begin
    err_d               = '0;
    err_d.valid         = emit_corr != '0 || emit_count != '0;
    err_d.job           = emit_job;
    err_d.corrected     = emit_corr != '0;
    err_d.uncorrectable = emit_count != '0;
    if (emit_corr > (PendWidth + 3)'(1 << ErrCountWidth)) begin
      err_d.more_corrected = '1;
    end else if (emit_corr > (PendWidth + 3)'(1)) begin
      err_d.more_corrected = ErrCountWidth'(emit_corr - 1'b1);
    end
    if (emit_count > (PendWidth + 2)'(1 << ErrCountWidth)) begin
      err_d.more_uncorrectable = '1;
    end else if (emit_count > (PendWidth + 2)'(1)) begin
      err_d.more_uncorrectable = ErrCountWidth'(emit_count - 1'b1);
    end
    err_d.kind = err_d.valid ? FaultParity : FaultNone;
  end

  mnc_err_reg u_err_reg (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (err_d),
    .q_o   (err_o)
  );

  assign tmr_mismatch_o = slots_mismatch || channel_mismatch || streams_mismatch || new_mismatch
                       || (|split_mismatch) || deliver_mismatch || alloc_arb_mismatch
                       || pend_mismatch;

  // verilog_format: off
`ifndef SYNTHESIS
  a_r_known_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_fire |-> busy_q[r_slot_i] && inflight_q[r_slot_i]);
  a_r_last_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_fire |-> (r_last_i == (count_q[r_slot_i][BeatWidth-1:0] == last_beat_q[r_slot_i])) &&
      !count_q[r_slot_i][BeatWidth]);
  a_new_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid |-> new_room);
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid |-> !busy_q[free_slot] || (release_valid && release_slot == free_slot));
  a_release_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_valid |-> busy_q[release_slot] && !inflight_q[release_slot] &&
      !queued_q[release_slot]);
  a_ar_one_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_take |-> queued_q[ar_pick] && !inflight_q[ar_pick]);
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_slot_o
  ) && $stable(
      ar_beat_addr_o
  ) && $stable(
      ar_last_beat_o
  ));
`endif
  // verilog_format: on

endmodule
