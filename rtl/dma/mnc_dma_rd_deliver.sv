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
  output mnc_dma_rd_out_t   [         NumRdClients-1:0]                     data_o,
  output logic              [                      1:0][$clog2(NumRdClients+1)-1:0] out_perr_count_o,
  output logic              [                      1:0][$clog2(NumRdClients+2)-1:0] out_corr_count_o,
  output logic                                                              tmr_mismatch_o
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

  // per client order queue and delivery state, triplicated
  typedef mnc_dma_rd_entry_t [NumRdClients-1:0][RdQueueDepth-1:0] order_t;

  typedef struct packed {
    ptr_t                 wr_ptr;
    ptr_t                 rd_ptr;
    ptr_t                 commit_ptr;
    logic [BeatWidth-1:0] beat;
    logic                 flush;
    logic [LaneWidth-1:0] flush_offset;
    logic                 flush_job;
    logic                 discard;
    ptr_t                 done;
    ptr_t                 pushed_last;
    mnc_dma_rd_entry_t    head;
  } client_t;

  typedef client_t [NumRdClients-1:0] clients_t;

  typedef struct packed {
    logic                   valid;
    logic [ClientWidth-1:0] client;
    op_e                    op;
    logic [RdSlotWidth-1:0] slot;
    logic [BeatWidth-1:0]   beat;
    logic [LaneWidth-1:0]   offset;
    logic                   prime;
    logic                   last;
    logic                   job;
    logic                   pop;
    logic                   marker;
    ptr_t                   rd_ptr;
    logic [BeatWidth-1:0]   snap_beat;
    ptr_t                   done;
  } check_t;

  order_t                                 queue_q;
  order_t                                 queue_next;
  clients_t                               clients;
  clients_t                               clients_next;
  check_t                                 check;
  check_t                                 check_next;
  check_t                                 verify;
  check_t                                 verify_next;
  logic              [AxiDataWidth+Lanes-1:0] mem_word_q;
  logic                                   queue_mismatch;
  logic                                   clients_mismatch;
  logic                                   check_mismatch;
  logic                                   verify_mismatch;
  logic              [  NumRdClients-1:0] out_mismatch;
  logic                                   arb_mismatch;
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
  logic              [         Lanes-1:0] residue_par_q    [NumRdClients];
  logic              [RdOutCheckWidth-1:0] residue_check_q [NumRdClients];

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
  logic              [  NumRdClients-1:0] grant_hot;
  logic              [  NumRdClients-1:0] burst_end;
  logic              [  NumRdClients-1:0] stream_end;
  clients_t                               clients_base;
  clients_t                               clients_granted;
  mnc_dma_rd_entry_t                      head_stay        [NumRdClients];
  mnc_dma_rd_entry_t                      head_advance     [NumRdClients];
  mnc_dma_rd_entry_t                      head_rewind;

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
  logic              [       2*Lanes-1:0] s1_joined_par;
  logic              [         Lanes-1:0] s1_mem_par;
  logic              [RdOutCheckWidth-1:0] s1_mem_check;
  logic              [AxiDataWidth+Lanes-1:0] s1_residue_fixed;
  logic              [       LaneWidth:0] s1_shift;
  mnc_dma_rd_out_t                        s1_out;
  logic              [RdOutCheckWidth-1:0] s1_out_check;
  mnc_dma_rd_out_t                        s1_out_checked;
  logic              [  NumRdClients-1:0] out_push;
  logic              [  NumRdClients-1:0] out_ready;
  mnc_dma_rd_out_t   [  NumRdClients-1:0] out_head;
  logic              [  NumRdClients-1:0] out_bad;
  logic                                   s1_residue_corrected;
  logic                                   residue_fixed_q;
  logic                                   residue_job_q;
  logic              [  NumRdClients-1:0] out_fixed_q;
  logic              [  NumRdClients-1:0] out_failed_q;
  logic              [  NumRdClients-1:0] out_job_q;
  logic                                   late_mismatch;
  logic              [AxiDataWidth+Lanes-1:0] residue_fixed [NumRdClients];
  logic              [  NumRdClients-1:0] residue_corrected;
  // verilator lint_off UNUSEDSIGNAL
  // two errors in the residue are past the single-upset protection and go unseen
  logic              [  NumRdClients-1:0] residue_uncorrectable;
  // verilator lint_on UNUSEDSIGNAL
  logic              [  NumRdClients-1:0] out_corrected;
  logic              [  NumRdClients-1:0] out_uncorrectable;

  // next operation of each client
  always_comb begin
    for (int c = 0; c < NumRdClients; c++) begin
      logic [RdSlotWidth-1:0] slot;
      logic                   credit;
      head[c] = clients[c].head;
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
      credit = out_count[c] + OutCountWidth'(check.valid && check.client == ClientWidth'(c)) +
               OutCountWidth'(s1_valid_q && s1_client_q == ClientWidth'(c)) <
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
    .index_o  (grant),
    .tmr_mismatch_o(arb_mismatch)
  );

  assign grant_op         = grant_valid ? op[grant] : OpNone;
  assign grant_head       = head[grant];
  assign grant_beat       = beat_q[grant];
  assign grant_burst_end  = burst_end[grant];
  assign grant_stream_end = grant_burst_end && grant_head.last;

  for (genvar c = 0; c < NumRdClients; c++) begin : g_grant
    assign grant_hot[c]  = grant_valid && grant == ClientWidth'(c);
    assign burst_end[c]  = beat_q[c] == slot_last_beat_i[head[c].slot];
    assign stream_end[c] = burst_end[c] && head[c].last;
  end

  assign ram_rd_en_o      = grant_op == OpRead;
  assign ram_rd_addr_o    = {grant_head.slot, grant_beat};

  // The head entry of each order queue is kept in the client state, so the queue lookup
  // is made a cycle ahead and stays off the loop through the arbiter. Each candidate reads
  // the queue as it will be after this cycle's push.
  function automatic mnc_dma_rd_entry_t queue_entry(logic [ClientWidth-1:0] client, ptr_t ptr);
    if (push_valid_i && push_client_i == client && wr_ptr_q[client] == ptr) begin
      return push_entry_i;
    end
    return queue_q[client][ptr[QueueIndexWidth-1:0]];
  endfunction

  always_comb begin
    for (int c = 0; c < NumRdClients; c++) begin
      head_stay[c]    = queue_entry(ClientWidth'(c), rd_ptr_q[c]);
      head_advance[c] = queue_entry(ClientWidth'(c), rd_ptr_q[c] + 1'b1);
    end
    head_rewind = queue_entry(s1_client_q, s1_rd_ptr_q);
  end

  // order queues and delivery state
  always_comb begin
    clients_base = clients;
    for (int c = 0; c < NumRdClients; c++) begin
      clients_base[c].head = head_stay[c];
    end
    if (push_valid_i) begin
      clients_base[push_client_i].wr_ptr = wr_ptr_q[push_client_i] + 1'b1;
      if (push_entry_i.last) begin
        clients_base[push_client_i].pushed_last = pushed_last_q[push_client_i] + 1'b1;
      end
    end

    if (s1_valid_q && !s1_perr && s1_pop_q) begin
      clients_base[s1_client_q].commit_ptr = commit_ptr_q[s1_client_q] + 1'b1;
    end

    // Rewind to the state before the failed read. The client's next operation may have been
    // issued meanwhile and is dropped in the read stage, so discard is restored as well.
    if (s1_perr) begin
      clients_base[s1_client_q].rd_ptr  = s1_rd_ptr_q;
      clients_base[s1_client_q].beat    = s1_snap_beat_q;
      clients_base[s1_client_q].flush   = 1'b0;
      clients_base[s1_client_q].discard = 1'b0;
      clients_base[s1_client_q].done    = s1_done_q;
      clients_base[s1_client_q].head    = head_rewind;
    end
  end

  // The state after a grant is formed for every client beside the arbiter, so only a
  // select by the grant follows it on the loop back into the client state.
  always_comb begin
    clients_granted = clients_base;
    for (int c = 0; c < NumRdClients; c++) begin
      unique case (op[c])
        OpRead: begin
          clients_granted[c].beat = beat_q[c] + 1'b1;
          if (burst_end[c]) begin
            clients_granted[c].rd_ptr = rd_ptr_q[c] + 1'b1;
            clients_granted[c].beat   = '0;
            clients_granted[c].head   = head_advance[c];
          end
          if (stream_end[c]) begin
            if (head[c].flush) begin
              clients_granted[c].flush        = 1'b1;
              clients_granted[c].flush_offset = head[c].offset;
              clients_granted[c].flush_job    = head[c].job;
            end else begin
              clients_granted[c].done = done_q[c] + 1'b1;
            end
          end
        end
        OpFlush: begin
          clients_granted[c].flush = 1'b0;
          clients_granted[c].done  = done_q[c] + 1'b1;
        end
        OpErrEnd: begin
          clients_granted[c].rd_ptr = rd_ptr_q[c] + 1'b1;
          clients_granted[c].beat   = '0;
          clients_granted[c].head   = head_advance[c];
          if (head[c].last) begin
            clients_granted[c].done = done_q[c] + 1'b1;
          end else begin
            clients_granted[c].discard = 1'b1;
          end
        end
        OpDrop: begin
          clients_granted[c].rd_ptr = rd_ptr_q[c] + 1'b1;
          clients_granted[c].beat   = '0;
          clients_granted[c].head   = head_advance[c];
          if (head[c].last) begin
            clients_granted[c].discard = 1'b0;
            clients_granted[c].done    = done_q[c] + 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  for (genvar c = 0; c < NumRdClients; c++) begin : g_next
    assign clients_next[c] = grant_hot[c] ? clients_granted[c] : clients_base[c];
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

  for (genvar c = 0; c < NumRdClients; c++) begin : g_client
    assign wr_ptr_q[c]       = clients[c].wr_ptr;
    assign rd_ptr_q[c]       = clients[c].rd_ptr;
    assign commit_ptr_q[c]   = clients[c].commit_ptr;
    assign beat_q[c]         = clients[c].beat;
    assign flush_q[c]        = clients[c].flush;
    assign flush_offset_q[c] = clients[c].flush_offset;
    assign flush_job_q[c]    = clients[c].flush_job;
    assign discard_q[c]      = clients[c].discard;
    assign done_q[c]         = clients[c].done;
    assign pushed_last_q[c]  = clients[c].pushed_last;
  end

  always_comb begin
    queue_next = queue_q;
    queue_next[push_client_i][wr_ptr_q[push_client_i][QueueIndexWidth-1:0]] = push_entry_i;
  end

  mnc_tmr_reg #(
    .T(order_t)
  ) u_queue (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (push_valid_i),
    .d_i       (queue_next),
    .q_o       (queue_q),
    .mismatch_o(queue_mismatch)
  );

  for (genvar c = 0; c < NumRdClients; c++) begin : g_client_status
    assign queue_space_o[c] = ptr_t'(wr_ptr_q[c] - commit_ptr_q[c]) < ptr_t'(RdQueueDepth);
    // a discard may still be undone by a rewind while a read of the client is checked
    assign cut_o[c]         = discard_q[c] && pushed_last_q[c] == done_q[c] &&
                              !(s1_valid_q && s1_client_q == ClientWidth'(c) && s1_op_q == OpRead);
  end

  // issue stage
  always_comb begin
    check_next = check;
    check_next.valid = grant_op != OpNone;
    if (grant_op != OpNone) begin
      check_next.client = grant;
      check_next.op = grant_op;
      check_next.slot = grant_head.slot;
      check_next.beat = grant_beat;
      // the flushed stream's entry has left the queue already
      check_next.offset = (grant_op == OpFlush) ? flush_offset_q[grant] : grant_head.offset;
      check_next.prime = grant_head.first && grant_beat == '0 && grant_head.offset != '0;
      check_next.last = grant_stream_end && !grant_head.flush;
      check_next.job = (grant_op == OpFlush) ? flush_job_q[grant] : grant_head.job;
      check_next.pop       = grant_op == OpErrEnd || grant_op == OpDrop ||
                        (grant_op == OpRead && grant_burst_end);
      check_next.marker = grant_head.marker;
      check_next.rd_ptr = rd_ptr_q[grant];
      check_next.snap_beat = grant_beat;
      check_next.done = done_q[grant];
    end
  end

  mnc_tmr_reg #(
    .T(check_t)
  ) u_check (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (check_next),
    .q_o       (check),
    .mismatch_o(check_mismatch)
  );

  // Buffer read stage. The macro's read data is registered before it is checked, because
  // its access time leaves too little of the cycle for the parity check and the rewind.
  // A read of the client that is rewound in the check stage is dropped here.
  always_comb begin
    verify_next       = check;
    verify_next.valid = check.valid && !(s1_perr && check.client == s1_client_q);
  end

  mnc_tmr_reg #(
    .T(check_t)
  ) u_verify (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (verify_next),
    .q_o       (verify),
    .mismatch_o(verify_mismatch)
  );

  // an upset here fails the byte parity like one in the buffer
  always_ff @(posedge clk_i) begin
    if (check.valid && check.op == OpRead) begin
      mem_word_q <= ram_rd_data_i;
    end
  end

  // check stage
  assign s1_valid_q     = verify.valid;
  assign s1_client_q    = verify.client;
  assign s1_op_q        = verify.op;
  assign s1_slot_q      = verify.slot;
  assign s1_beat_q      = verify.beat;
  assign s1_offset_q    = verify.offset;
  assign s1_prime_q     = verify.prime;
  assign s1_last_q      = verify.last;
  assign s1_job_q       = verify.job;
  assign s1_pop_q       = verify.pop;
  assign s1_marker_q    = verify.marker;
  assign s1_rd_ptr_q    = verify.rd_ptr;
  assign s1_snap_beat_q = verify.snap_beat;
  assign s1_done_q      = verify.done;

  assign s1_mem     = mem_word_q[AxiDataWidth-1:0];
  assign s1_mem_par = mem_word_q[AxiDataWidth+:Lanes];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_parity
    assign s1_parity[lane] = ^{mem_word_q[AxiDataWidth+lane], s1_mem[lane*8+:8]};
  end

  assign s1_perr = s1_valid_q && s1_op_q == OpRead && |s1_parity;
  assign s1_push = s1_valid_q && !s1_perr &&
                   ((s1_op_q == OpRead && !s1_prime_q) || s1_op_q == OpFlush ||
                    s1_op_q == OpErrEnd);

  // The residue is corrected on its way into the realign, so a single upset while it
  // waits for the next beat of its stream is masked. Its parity bits are part of the
  // corrected word, because they still travel to the client port.
  mnc_secded_enc #(
    .DataWidth(AxiDataWidth + Lanes)
  ) u_residue_enc (
    .data_i (mem_word_q),
    .check_o(s1_mem_check)
  );

  // every client has its own decoder, so the client select follows the correction
  for (genvar c = 0; c < NumRdClients; c++) begin : g_residue
    mnc_secded_dec #(
      .DataWidth(AxiDataWidth + Lanes)
    ) u_residue_dec (
      .data_i         ({residue_par_q[c], residue_q[c]}),
      .check_i        (residue_check_q[c]),
      .data_o         (residue_fixed[c]),
      .corrected_o    (residue_corrected[c]),
      .uncorrectable_o(residue_uncorrectable[c])
    );
  end

  assign s1_residue_fixed     = residue_fixed[s1_client_q];
  assign s1_residue_corrected = residue_corrected[s1_client_q];

  // realign: stream byte i leaves in lane i mod 16
  assign s1_joined = {(s1_op_q == OpFlush) ? '0 : s1_mem, s1_residue_fixed[AxiDataWidth-1:0]};

  // the parity bits of the buffer travel with their bytes to the client port
  assign s1_joined_par = {(s1_op_q == OpFlush) ? '0 : s1_mem_par,
                          s1_residue_fixed[AxiDataWidth+:Lanes]};
  assign s1_shift = (s1_offset_q == '0) ? (LaneWidth + 1)'(Lanes) : {1'b0, s1_offset_q};

  always_comb begin
    s1_out = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      s1_out.rdata.data[lane*8+:8] = s1_joined[(lane+int'(s1_shift))*8+:8];
      s1_out.par[lane]             = s1_joined_par[lane+int'(s1_shift)];
    end
    if (s1_op_q == OpErrEnd) begin
      s1_out.rdata.data = '0;
      s1_out.par        = '0;
    end
    s1_out.rdata.last = s1_op_q == OpRead ? s1_last_q : 1'b1;
    s1_out.rdata.err  = s1_op_q == OpErrEnd;
    s1_out.job        = s1_job_q;
    s1_out.copy[0]    = '{s1_out.rdata.last, s1_out.rdata.err, s1_job_q};
    s1_out.copy[1]    = s1_out.copy[0];
    s1_out.check      = '0;
  end

  mnc_secded_enc #(
    .DataWidth(AxiDataWidth + Lanes)
  ) u_out_enc (
    .data_i ({s1_out.par, s1_out.rdata.data}),
    .check_o(s1_out_check)
  );

  always_comb begin
    s1_out_checked       = s1_out;
    s1_out_checked.check = s1_out_check;
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q && !s1_perr && s1_op_q == OpRead) begin
      residue_q[s1_client_q]       <= s1_mem;
      residue_par_q[s1_client_q]   <= s1_mem_par;
      residue_check_q[s1_client_q] <= s1_mem_check;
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

    mnc_dma_fifo #(
      .T      (mnc_dma_rd_out_t),
      .Depth  (RdOutDepth),
      .TmrData(1'b0)
    ) u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tmr_mismatch_o(out_mismatch[c]),
      .in_valid_i (out_push[c]),
      .in_ready_o (out_ready[c]),
      .in_data_i  (s1_out_checked),
      .out_valid_o(data_valid_o[c]),
      .out_ready_i(data_ready_i[c]),
      .out_data_o (out_head[c]),
      .count_o    (out_count[c])
    );

    // A queued word is corrected before its parity check, so only an upset ahead of the
    // queue or two in one word make an error beat. The flags are voted.
    mnc_dma_flags_t                    flags;
    logic [AxiDataWidth+Lanes-1:0] head_fixed;

    assign flags = vote_flags('{out_head[c].rdata.last, out_head[c].rdata.err, out_head[c].job},
                              out_head[c].copy[0], out_head[c].copy[1]);

    mnc_secded_dec #(
      .DataWidth(AxiDataWidth + Lanes)
    ) u_out_dec (
      .data_i         ({out_head[c].par, out_head[c].rdata.data}),
      .check_i        (out_head[c].check),
      .data_o         (head_fixed),
      .corrected_o    (out_corrected[c]),
      .uncorrectable_o(out_uncorrectable[c])
    );

    assign out_bad[c] = data_valid_o[c] && (out_uncorrectable[c] ||
                        lane_parity(head_fixed[AxiDataWidth-1:0]) != head_fixed[AxiDataWidth+:Lanes]);

    always_comb begin
      data_o[c]            = out_head[c];
      data_o[c].rdata.data = head_fixed[AxiDataWidth-1:0];
      data_o[c].par        = head_fixed[AxiDataWidth+:Lanes];
      data_o[c].rdata.last = flags.last;
      data_o[c].rdata.err  = flags.err || out_bad[c];
      data_o[c].job        = flags.job;
      if (out_bad[c]) begin
        data_o[c].rdata.data = '0;
      end
    end
  end

  // Queue events. A queue word that fails its parity and a corrected one count at their
  // handshake, and a corrected residue when its bytes are used, which needs a start offset.
  // The residue of a stream at offset zero is never written, so its check is not looked at.
  typedef struct packed {
    logic                    residue_fixed;
    logic                    residue_job;
    logic [NumRdClients-1:0] fixed;
    logic [NumRdClients-1:0] failed;
    logic [NumRdClients-1:0] job;
  } late_t;

  late_t late;
  late_t late_next;

  always_comb begin
    late_next               = '0;
    late_next.residue_fixed = s1_push && s1_op_q != OpErrEnd && s1_offset_q != '0 &&
                              s1_residue_corrected;
    late_next.residue_job   = s1_job_q;
    for (int c = 0; c < NumRdClients; c++) begin
      late_next.fixed[c] = data_valid_o[c] && data_ready_i[c] && out_corrected[c] && !out_bad[c];
      late_next.job[c]   = data_o[c].job;
      if (out_bad[c] && data_ready_i[c]) begin
        late_next.failed[c] = 1'b1;
      end
    end
  end

  // Every event is counted a cycle late, which keeps the decoders off the paths into the
  // delivery state and the event register. The flags are voted like the counts they feed.
  mnc_tmr_reg #(
    .T(late_t)
  ) u_late (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (late_next),
    .q_o       (late),
    .mismatch_o(late_mismatch)
  );

  assign residue_fixed_q = late.residue_fixed;
  assign residue_job_q   = late.residue_job;
  assign out_fixed_q     = late.fixed;
  assign out_failed_q    = late.failed;
  assign out_job_q       = late.job;

  // several clients can meet an event in one cycle
  always_comb begin
    out_perr_count_o = '0;
    for (int c = 0; c < NumRdClients; c++) begin
      if (out_failed_q[c]) begin
        out_perr_count_o[out_job_q[c]] += 1'b1;
      end
    end
  end

  always_comb begin
    out_corr_count_o = '0;
    for (int c = 0; c < NumRdClients; c++) begin
      if (out_fixed_q[c]) begin
        out_corr_count_o[out_job_q[c]] += 1'b1;
      end
    end
    if (residue_fixed_q) begin
      out_corr_count_o[residue_job_q] += 1'b1;
    end
  end

  assign tmr_mismatch_o = queue_mismatch || clients_mismatch || check_mismatch || verify_mismatch ||
                          arb_mismatch || late_mismatch || (|out_mismatch);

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
    a_head_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      head[c] == queue_q[c][rd_ptr_q[c][QueueIndexWidth-1:0]]);
  end
  a_rewind_no_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_perr |-> !(grant_valid && grant == s1_client_q));
  a_rewind_drops_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_perr |=> !(s1_valid_q && s1_client_q == $past(s1_client_q)));

  // read data held by rate recovery, with room left in the output queue and with it full
  c_llr_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    data_valid_o[RdClientLlr] && !data_ready_i[RdClientLlr] &&
      out_count[RdClientLlr] != OutCountWidth'(RdOutDepth));
  c_llr_held_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    data_valid_o[RdClientLlr] && !data_ready_i[RdClientLlr] &&
      out_count[RdClientLlr] == OutCountWidth'(RdOutDepth));
  c_harq_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    data_valid_o[RdClientHarq] && !data_ready_i[RdClientHarq] &&
      out_count[RdClientHarq] != OutCountWidth'(RdOutDepth));
  c_harq_held_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    data_valid_o[RdClientHarq] && !data_ready_i[RdClientHarq] &&
      out_count[RdClientHarq] == OutCountWidth'(RdOutDepth));
`endif
  // verilog_format: on

endmodule
