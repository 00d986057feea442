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
  output mnc_err_t                              err_o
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

  // slot table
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
      .busy_job_o   (split_busy[c])
    );
  end

  // lowest free slot
  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int s = RdSlots - 1; s >= 0; s--) begin
      if (!busy_q[s]) begin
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
    .index_o  (alloc_client)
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
  mnc_fifo #(
    .T    (logic [RdSlotWidth-1:0]),
    .Depth(RdSlots)
  ) u_new (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_slot_q  <= '0;
    end else if (ar_take && !ar_drop) begin
      ar_valid_q <= 1'b1;
      ar_slot_q  <= ar_pick;
    end else if (ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign ar_valid_o     = ar_valid_q;
  assign ar_slot_o      = ar_slot_q;
  assign ar_beat_addr_o = beat_addr_q[ar_slot_q];
  assign ar_last_beat_o = last_beat_q[ar_slot_q];

  // every burst has its slot, so read data is always taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
    end
  end

  assign r_ready_o = r_ready_q;
  assign r_fire    = r_valid_i && r_ready_q;
  assign r_ok      = r_resp_i == AxiRespOkay || r_resp_i == AxiRespExOkay;

  // slot table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= '0;
      job_q          <= '0;
      last_beat_q    <= '0;
      inflight_q     <= '0;
      queued_q       <= '0;
      reissue_q      <= '0;
      count_q        <= '0;
      valid_q        <= '0;
      bad_q          <= '0;
      decerr_q       <= '0;
      slverr_retry_q <= '0;
      parity_tries_q <= '0;
      redo_q         <= '0;
      failed_q       <= '0;
      orphan_q       <= '0;
    end else begin
      for (int s = 0; s < RdSlots; s++) begin
        if (alloc_valid && free_slot == RdSlotWidth'(s)) begin
          busy_q[s]         <= 1'b1;
          job_q[s]          <= alloc_burst.job;
          last_beat_q[s]    <= alloc_burst.last_beat;
          inflight_q[s]     <= 1'b0;
          queued_q[s]       <= 1'b1;
          reissue_q[s]      <= 1'b0;
          count_q[s]        <= '0;
          valid_q[s]        <= '0;
          bad_q[s]          <= 1'b0;
          decerr_q[s]       <= 1'b0;
          slverr_retry_q[s] <= 1'b0;
          parity_tries_q[s] <= '0;
          redo_q[s]         <= 1'b0;
          failed_q[s]       <= 1'b0;
          orphan_q[s]       <= 1'b0;
        end else begin
          logic beat_bad;
          logic beat_decerr;
          beat_bad    = bad_q[s] || !r_ok;
          beat_decerr = decerr_q[s] || r_resp_i == AxiRespDecErr;

          // address sent, or dropped for an aborted job
          if (ar_take && ar_pick == RdSlotWidth'(s)) begin
            queued_q[s]  <= 1'b0;
            reissue_q[s] <= 1'b0;
            if (ar_drop) begin
              failed_q[s] <= 1'b1;
              valid_q[s]  <= '0;
            end else begin
              inflight_q[s] <= 1'b1;
            end
          end

          // read data
          if (r_fire && r_slot_i == RdSlotWidth'(s)) begin
            count_q[s] <= count_q[s] + 1'b1;
            if (!failed_q[s]) begin
              bad_q[s]    <= beat_bad;
              decerr_q[s] <= beat_decerr;
              if (!beat_bad) begin
                valid_q[s] <= valid_q[s] + 1'b1;
              end
            end
            if (r_last_i) begin
              inflight_q[s] <= 1'b0;
              if (beat_bad && !failed_q[s] && !redo_q[s]) begin
                if (beat_decerr || slverr_retry_q[s] || abort_job_i[job_q[s]]) begin
                  failed_q[s] <= 1'b1;
                end else begin
                  slverr_retry_q[s] <= 1'b1;
                  redo_q[s]         <= 1'b1;
                end
              end
            end
          end

          // parity error on delivery
          if (perr_valid && perr_slot == RdSlotWidth'(s)) begin
            if (parity_tries_q[s] == TryWidth'(ParityRetries) || failed_q[s]) begin
              failed_q[s] <= 1'b1;
              valid_q[s]  <= {1'b0, perr_beat};
              redo_q[s]   <= 1'b0;
            end else begin
              parity_tries_q[s] <= parity_tries_q[s] + 1'b1;
              redo_q[s]         <= 1'b1;
            end
          end

          // re-issue once the earlier attempt is complete, a cycle later when a
          // parity error on the same slot has just updated its state
          if (redo_q[s] && !inflight_q[s] && !queued_q[s] &&
              !(perr_valid && perr_slot == RdSlotWidth'(s))) begin
            redo_q[s] <= 1'b0;
            if (orphan_q[s] || abort_job_i[job_q[s]]) begin
              failed_q[s] <= 1'b1;
            end else begin
              reissue_q[s] <= 1'b1;
              queued_q[s]  <= 1'b1;
              count_q[s]   <= '0;
              valid_q[s]   <= '0;
              bad_q[s]     <= 1'b0;
              decerr_q[s]  <= 1'b0;
            end
          end

          if (orphan_valid && orphan_slot == RdSlotWidth'(s)) begin
            orphan_q[s] <= 1'b1;
          end

          // release after delivery, or once an orphan has no traffic left
          if ((release_valid && release_slot == RdSlotWidth'(s)) ||
              (busy_q[s] && orphan_q[s] && !inflight_q[s] && !queued_q[s] && !redo_q[s])) begin
            busy_q[s] <= 1'b0;
          end
        end
      end
    end
  end

  // burst address needs no reset
  always_ff @(posedge clk_i) begin
    if (alloc_valid) begin
      beat_addr_q[free_slot] <= alloc_burst.beat_addr;
    end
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
    .data_o          (out)
  );

  for (genvar c = 0; c < NumRdClients; c++) begin : g_data
    assign data_o[c] = out[c].rdata;
  end

  // open streams per client and job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      streams_q <= '0;
    end else begin
      for (int c = 0; c < NumRdClients; c++) begin
        for (int j = 0; j < 2; j++) begin
          streams_q[c][j] <= streams_q[c][j] +
              RdStreamCount'(req_valid_i[c] && req_ready_o[c] && req_i[c].job == 1'(j)) -
              RdStreamCount'(data_valid_o[c] && data_ready_i[c] && out[c].rdata.last &&
                             out[c].job == 1'(j));
        end
      end
    end
  end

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

  // parity events, one a cycle at most
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o.valid <= perr_valid;
      err_o.job <= job_q[perr_slot];
      err_o.uncorrectable <= perr_valid && (parity_tries_q[perr_slot] == TryWidth'(ParityRetries) ||
                                            failed_q[perr_slot]);
      err_o.corrected     <= perr_valid && !(parity_tries_q[perr_slot] == TryWidth'(ParityRetries) ||
                                             failed_q[perr_slot]);
      err_o.kind <= perr_valid ? FaultParity : FaultNone;
    end
  end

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid |-> !busy_q[free_slot]);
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
