module mnc_dma_rd_deliver
  import mnc_pkg::*;
  import mnc_dma_pkg::*;
(
  input  logic                                                              clk_i,
  input  logic                                                              rst_ni,
  input  logic              [                      1:0]                     abort_job_i,
  input  logic                                                              push_valid_i,
  input  logic              [ $clog2(NumRdClients)-1:0]                     push_client_i,
  input  mnc_dma_rd_entry_t                                                 push_entry_i,
  output logic              [         NumRdClients-1:0]                     queue_space_o,
  output logic              [         NumRdClients-1:0]                     cut_o,
  input  logic              [              RdSlots-1:0][BeatCountWidth-1:0] slot_valid_i,
  input  logic              [              RdSlots-1:0][     BeatWidth-1:0] slot_last_beat_i,
  input  logic              [              RdSlots-1:0]                     slot_redo_i,
  input  logic              [              RdSlots-1:0]                     slot_failed_i,
  output logic                                                              ram_rd_en_o,
  output logic              [RdSlotWidth+BeatWidth-1:0]                     ram_rd_addr_o,
  input  logic              [   AxiDataWidth+Lanes-1:0]                     ram_rd_data_i,
  output logic                                                              perr_valid_o,
  output logic              [          RdSlotWidth-1:0]                     perr_slot_o,
  output logic              [            BeatWidth-1:0]                     perr_beat_o,
  output logic                                                              release_valid_o,
  output logic              [          RdSlotWidth-1:0]                     release_slot_o,
  output logic                                                              orphan_valid_o,
  output logic              [          RdSlotWidth-1:0]                     orphan_slot_o,
  output logic              [         NumRdClients-1:0]                     data_valid_o,
  input  logic              [         NumRdClients-1:0]                     data_ready_i,
  output mnc_dma_rd_out_t   [         NumRdClients-1:0]                     data_o
);

  localparam int unsigned ClientWidth = $clog2(NumRdClients);
  localparam int unsigned OutCountWidth = $clog2(RdOutDepth + 1);
  localparam int unsigned QueueIndexWidth = RdQueuePtrWidth - 1;

  typedef enum logic [2:0] {
    OpNone,
    OpRead,
    OpFlush,
    OpErrEnd,
    OpDrop
  } op_e;

  typedef logic [RdQueuePtrWidth-1:0] ptr_t;

  // per client order queue and delivery state
  mnc_dma_rd_entry_t                      queue_q          [NumRdClients] [RdQueueDepth];
  ptr_t                                   wr_ptr_q         [NumRdClients];
  ptr_t                                   rd_ptr_q         [NumRdClients];
  ptr_t                                   commit_ptr_q     [NumRdClients];
  logic              [     BeatWidth-1:0] beat_q           [NumRdClients];
  logic                                   flush_q          [NumRdClients];
  logic              [     LaneWidth-1:0] flush_offset_q   [NumRdClients];
  logic                                   flush_job_q      [NumRdClients];
  logic                                   discard_q        [NumRdClients];
  ptr_t                                   done_q           [NumRdClients];
  ptr_t                                   pushed_last_q    [NumRdClients];
  logic              [  AxiDataWidth-1:0] residue_q        [NumRdClients];

  // issue stage
  mnc_dma_rd_entry_t                      head             [NumRdClients];
  op_e                                    op               [NumRdClients];
  logic              [  NumRdClients-1:0] eligible;
  logic              [ OutCountWidth-1:0] out_count        [NumRdClients];
  logic                                   grant_valid;
  logic              [   ClientWidth-1:0] grant;
  op_e                                    grant_op;
  mnc_dma_rd_entry_t                      grant_head;
  logic              [     BeatWidth-1:0] grant_beat;
  logic                                   grant_burst_end;
  logic                                   grant_stream_end;

  // check stage
  logic                                   s1_valid_q;
  logic              [   ClientWidth-1:0] s1_client_q;
  op_e                                    s1_op_q;
  logic              [   RdSlotWidth-1:0] s1_slot_q;
  logic              [     BeatWidth-1:0] s1_beat_q;
  logic              [     LaneWidth-1:0] s1_offset_q;
  logic                                   s1_prime_q;
  logic                                   s1_last_q;
  logic                                   s1_job_q;
  logic                                   s1_pop_q;
  logic                                   s1_marker_q;
  ptr_t                                   s1_rd_ptr_q;
  logic              [     BeatWidth-1:0] s1_snap_beat_q;
  ptr_t                                   s1_done_q;

  logic              [  AxiDataWidth-1:0] s1_mem;
  logic              [         Lanes-1:0] s1_parity;
  logic                                   s1_perr;
  logic                                   s1_push;
  logic              [2*AxiDataWidth-1:0] s1_joined;
  logic              [       LaneWidth:0] s1_shift;
  mnc_dma_rd_out_t                        s1_out;
  logic              [  NumRdClients-1:0] out_push;
  logic              [  NumRdClients-1:0] out_ready;

  // next operation of each client
  always_comb begin
    for (int c = 0; c < NumRdClients; c++) begin
      logic [RdSlotWidth-1:0] slot;
      logic                   credit;
      head[c] = queue_q[c][rd_ptr_q[c][QueueIndexWidth-1:0]];
      slot    = head[c].slot;
      op[c]   = OpNone;
      if (flush_q[c]) begin
        op[c] = OpFlush;
      end else if (rd_ptr_q[c] != wr_ptr_q[c]) begin
        if (discard_q[c]) begin
          op[c] = OpDrop;
        end else if (head[c].marker || abort_job_i[head[c].job]) begin
          op[c] = OpErrEnd;
        end else if (!slot_redo_i[slot] && {1'b0, beat_q[c]} < slot_valid_i[slot]) begin
          op[c] = OpRead;
        end else if (!slot_redo_i[slot] && slot_failed_i[slot]) begin
          // a failed retry may hold fewer good beats than were delivered before
          op[c] = OpErrEnd;
        end
      end
      credit = out_count[c] + OutCountWidth'(s1_valid_q && s1_client_q == ClientWidth'(c)) <
               OutCountWidth'(RdOutDepth);

      // a failed parity check rewinds the client this cycle
      eligible[c] = (op[c] != OpNone) && (op[c] == OpDrop || credit) &&
                    !(s1_perr && s1_client_q == ClientWidth'(c));
    end
  end

  mnc_dma_arb #(
    .Width(NumRdClients)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .request_i(eligible),
    .advance_i(1'b1),
    .valid_o  (grant_valid),
    .index_o  (grant)
  );

  assign grant_op         = grant_valid ? op[grant] : OpNone;
  assign grant_head       = head[grant];
  assign grant_beat       = beat_q[grant];
  assign grant_burst_end  = grant_beat == slot_last_beat_i[grant_head.slot];
  assign grant_stream_end = grant_burst_end && grant_head.last;

  assign ram_rd_en_o      = grant_op == OpRead;
  assign ram_rd_addr_o    = {grant_head.slot, grant_beat};

  // order queues and delivery state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumRdClients; c++) begin
        wr_ptr_q[c]       <= '0;
        rd_ptr_q[c]       <= '0;
        commit_ptr_q[c]   <= '0;
        beat_q[c]         <= '0;
        flush_q[c]        <= 1'b0;
        flush_offset_q[c] <= '0;
        flush_job_q[c]    <= 1'b0;
        discard_q[c]      <= 1'b0;
        done_q[c]         <= '0;
        pushed_last_q[c]  <= '0;
      end
    end else begin
      if (push_valid_i) begin
        wr_ptr_q[push_client_i] <= wr_ptr_q[push_client_i] + 1'b1;
        if (push_entry_i.last) begin
          pushed_last_q[push_client_i] <= pushed_last_q[push_client_i] + 1'b1;
        end
      end

      if (s1_valid_q && !s1_perr && s1_pop_q) begin
        commit_ptr_q[s1_client_q] <= commit_ptr_q[s1_client_q] + 1'b1;
      end

      // rewind to the state before the failed read
      if (s1_perr) begin
        rd_ptr_q[s1_client_q] <= s1_rd_ptr_q;
        beat_q[s1_client_q]   <= s1_snap_beat_q;
        flush_q[s1_client_q]  <= 1'b0;
        done_q[s1_client_q]   <= s1_done_q;
      end

      unique case (grant_op)
        OpRead: begin
          beat_q[grant] <= grant_beat + 1'b1;
          if (grant_burst_end) begin
            rd_ptr_q[grant] <= rd_ptr_q[grant] + 1'b1;
            beat_q[grant]   <= '0;
          end
          if (grant_stream_end) begin
            if (grant_head.flush) begin
              flush_q[grant]        <= 1'b1;
              flush_offset_q[grant] <= grant_head.offset;
              flush_job_q[grant]    <= grant_head.job;
            end else begin
              done_q[grant] <= done_q[grant] + 1'b1;
            end
          end
        end
        OpFlush: begin
          flush_q[grant] <= 1'b0;
          done_q[grant]  <= done_q[grant] + 1'b1;
        end
        OpErrEnd: begin
          rd_ptr_q[grant] <= rd_ptr_q[grant] + 1'b1;
          beat_q[grant]   <= '0;
          if (grant_head.last) begin
            done_q[grant] <= done_q[grant] + 1'b1;
          end else begin
            discard_q[grant] <= 1'b1;
          end
        end
        OpDrop: begin
          rd_ptr_q[grant] <= rd_ptr_q[grant] + 1'b1;
          beat_q[grant]   <= '0;
          if (grant_head.last) begin
            discard_q[grant] <= 1'b0;
            done_q[grant]    <= done_q[grant] + 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // queue storage needs no reset
  always_ff @(posedge clk_i) begin
    if (push_valid_i) begin
      queue_q[push_client_i][wr_ptr_q[push_client_i][QueueIndexWidth-1:0]] <= push_entry_i;
    end
  end

  for (genvar c = 0; c < NumRdClients; c++) begin : g_client_status
    assign queue_space_o[c] = ptr_t'(wr_ptr_q[c] - commit_ptr_q[c]) < ptr_t'(RdQueueDepth);
    assign cut_o[c]         = discard_q[c] && pushed_last_q[c] == done_q[c];
  end

  // check stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q     <= 1'b0;
      s1_client_q    <= '0;
      s1_op_q        <= OpNone;
      s1_slot_q      <= '0;
      s1_beat_q      <= '0;
      s1_offset_q    <= '0;
      s1_prime_q     <= 1'b0;
      s1_last_q      <= 1'b0;
      s1_job_q       <= 1'b0;
      s1_pop_q       <= 1'b0;
      s1_marker_q    <= 1'b0;
      s1_rd_ptr_q    <= '0;
      s1_snap_beat_q <= '0;
      s1_done_q      <= '0;
    end else begin
      s1_valid_q <= grant_op != OpNone;
      if (grant_op != OpNone) begin
        s1_client_q <= grant;
        s1_op_q <= grant_op;
        s1_slot_q <= grant_head.slot;
        s1_beat_q <= grant_beat;
        // the flushed stream's entry has left the queue already
        s1_offset_q <= (grant_op == OpFlush) ? flush_offset_q[grant] : grant_head.offset;
        s1_prime_q <= grant_head.first && grant_beat == '0 && grant_head.offset != '0;
        s1_last_q <= grant_stream_end && !grant_head.flush;
        s1_job_q <= (grant_op == OpFlush) ? flush_job_q[grant] : grant_head.job;
        s1_pop_q       <= grant_op == OpErrEnd || grant_op == OpDrop ||
                          (grant_op == OpRead && grant_burst_end);
        s1_marker_q <= grant_head.marker;
        s1_rd_ptr_q <= rd_ptr_q[grant];
        s1_snap_beat_q <= grant_beat;
        s1_done_q <= done_q[grant];
      end
    end
  end

  assign s1_mem = ram_rd_data_i[AxiDataWidth-1:0];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_parity
    assign s1_parity[lane] = ^{ram_rd_data_i[AxiDataWidth+lane], s1_mem[lane*8+:8]};
  end

  assign s1_perr = s1_valid_q && s1_op_q == OpRead && |s1_parity;
  assign s1_push = s1_valid_q && !s1_perr &&
                   ((s1_op_q == OpRead && !s1_prime_q) || s1_op_q == OpFlush ||
                    s1_op_q == OpErrEnd);

  // realign: stream byte i leaves in lane i mod 16
  assign s1_joined = {(s1_op_q == OpFlush) ? '0 : s1_mem, residue_q[s1_client_q]};
  assign s1_shift = (s1_offset_q == '0) ? (LaneWidth + 1)'(Lanes) : {1'b0, s1_offset_q};

  always_comb begin
    s1_out = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      s1_out.rdata.data[lane*8+:8] = s1_joined[(lane+int'(s1_shift))*8+:8];
    end
    if (s1_op_q == OpErrEnd) begin
      s1_out.rdata.data = '0;
    end
    s1_out.rdata.last = s1_op_q == OpRead ? s1_last_q : 1'b1;
    s1_out.rdata.err  = s1_op_q == OpErrEnd;
    s1_out.job        = s1_job_q;
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q && !s1_perr && s1_op_q == OpRead) begin
      residue_q[s1_client_q] <= s1_mem;
    end
  end

  assign perr_valid_o    = s1_perr;
  assign perr_slot_o     = s1_slot_q;
  assign perr_beat_o     = s1_beat_q;
  assign release_valid_o = s1_valid_q && !s1_perr && s1_op_q == OpRead && s1_pop_q;
  assign release_slot_o  = s1_slot_q;
  assign orphan_valid_o  = s1_valid_q && (s1_op_q == OpErrEnd || s1_op_q == OpDrop) && !s1_marker_q;
  assign orphan_slot_o   = s1_slot_q;

  // client data streams
  for (genvar c = 0; c < NumRdClients; c++) begin : g_out
    assign out_push[c] = s1_push && s1_client_q == ClientWidth'(c);

    mnc_fifo #(
      .T    (mnc_dma_rd_out_t),
      .Depth(RdOutDepth)
    ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_push[c]),
      .in_ready_o (out_ready[c]),
      .in_data_i  (s1_out),
      .out_valid_o(data_valid_o[c]),
      .out_ready_i(data_ready_i[c]),
      .out_data_o (data_o[c]),
      .count_o    (out_count[c])
    );
  end

  // verilog_format: off
`ifndef SYNTHESIS
  for (genvar c = 0; c < NumRdClients; c++) begin : g_assert
    a_out_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_push[c] |-> out_ready[c]);
    a_queue_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i && push_client_i == ClientWidth'(c) |-> queue_space_o[c]);
    a_commit_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ptr_t'(wr_ptr_q[c] - commit_ptr_q[c]) <= ptr_t'(RdQueueDepth) &&
      ptr_t'(rd_ptr_q[c] - commit_ptr_q[c]) <= ptr_t'(2));
  end
  a_rewind_no_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_perr |-> !(grant_valid && grant == s1_client_q));
`endif
  // verilog_format: on

endmodule
