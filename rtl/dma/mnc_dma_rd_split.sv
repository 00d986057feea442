module mnc_dma_rd_split
  import mnc_pkg::*;
  import mnc_dma_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    req_valid_i,
  output logic                    req_ready_o,
  input  mnc_dma_req_t            req_i,
  input  logic              [1:0] abort_job_i,
  input  logic                    cut_i,
  output logic                    burst_valid_o,
  input  logic                    burst_ready_i,
  output mnc_dma_rd_burst_t       burst_o,
  output logic              [1:0] busy_job_o,
  output logic                    tmr_mismatch_o
);

  typedef struct packed {
    logic                  active;
    mnc_dma_beat_addr_t    beat_addr;
    mnc_dma_stream_beats_t remaining;
    logic                  first;
    logic [LaneWidth-1:0]  offset;
    logic                  flush;
    logic                  job;
  } state_t;

  state_t                                     state;
  state_t                                     state_next;
  logic                                       state_mismatch;
  logic                                       queue_mismatch;
  logic                                       active_q;
  mnc_dma_beat_addr_t                         beat_addr_q;
  mnc_dma_stream_beats_t                      remaining_q;
  logic                                       first_q;
  logic                  [     LaneWidth-1:0] offset_q;
  logic                                       flush_q;
  logic                                       job_q;

  logic                                       queue_valid;
  // fill levels of these queues are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  [               1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       queue_ready;
  mnc_dma_req_t                               queue_req;
  logic                                       load;
  logic                  [     LaneWidth-1:0] load_offset;
  logic                  [     LaneWidth-1:0] tail_bytes;
  mnc_dma_stream_beats_t                      load_beats;
  logic                                       load_flush;
  logic                  [BeatCountWidth-1:0] room;
  logic                  [BeatCountWidth-1:0] burst_beats;
  logic                                       burst_last;

  mnc_dma_fifo #(
    .T    (mnc_dma_req_t),
    .Depth(2)
  ) u_queue (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tmr_mismatch_o(queue_mismatch),
    .in_valid_i (req_valid_i),
    .in_ready_o (req_ready_o),
    .in_data_i  (req_i),
    .out_valid_o(queue_valid),
    .out_ready_i(queue_ready),
    .out_data_o (queue_req),
    .count_o    (queue_count)
  );

  // stream geometry
  // When the tail fits beside the start offset, the stream has as many memory
  // beats as output beats, and its last output beat is sent from the held
  // residue alone (flush).
  assign load_offset = queue_req.addr[LaneWidth-1:0];
  assign tail_bytes = queue_req.len[LaneWidth-1:0] - 1'b1;
  assign load_beats  = StreamBeatWidth'(({1'b0, queue_req.len} + (LenWidth + 1)'(load_offset) +
                                         (LenWidth + 1)'(Lanes - 1)) >> LaneWidth);
  assign load_flush  = (load_offset != '0) &&
                       ((LaneWidth + 1)'(load_offset) + (LaneWidth + 1)'(tail_bytes) <
                        (LaneWidth + 1)'(Lanes));

  assign load = !active_q && queue_valid;
  assign queue_ready = load;

  // bursts end on 16-beat boundaries, so none crosses 4 KB
  assign room = BeatCountWidth'(BurstBeats) - BeatCountWidth'(beat_addr_q[BeatWidth-1:0]);
  assign burst_last = remaining_q <= StreamBeatWidth'(room);
  assign burst_beats = burst_last ? BeatCountWidth'(remaining_q) : room;

  assign burst_valid_o = active_q;
  assign burst_o.marker = cut_i || abort_job_i[job_q];
  assign burst_o.beat_addr = beat_addr_q;
  assign burst_o.last_beat = BeatWidth'(burst_beats - 1'b1);
  assign burst_o.first = first_q;
  assign burst_o.last = burst_last || burst_o.marker;
  assign burst_o.offset = offset_q;
  assign burst_o.flush = flush_q;
  assign burst_o.job = job_q;

  always_comb begin
    state_next = state;
    if (load) begin
      state_next.active    = 1'b1;
      state_next.beat_addr = queue_req.addr[AddrWidthMax-1:LaneWidth];
      state_next.remaining = load_beats;
      state_next.first     = 1'b1;
      state_next.offset    = load_offset;
      state_next.flush     = load_flush;
      state_next.job       = queue_req.job;
    end else if (burst_valid_o && burst_ready_i) begin
      // Only a burst that is not the last one moves on, so the next burst starts on the next
      // 16-beat boundary. This keeps the length compare out of the address adder.
      if (burst_o.last) begin
        state_next.active = 1'b0;
      end
      state_next.beat_addr = {state.beat_addr[BeatAddrWidth-1:BeatWidth] + 1'b1, BeatWidth'(0)};
      state_next.remaining = state.remaining - StreamBeatWidth'(room);
      state_next.first     = 1'b0;
    end
  end

  mnc_tmr_reg #(
    .T(state_t)
  ) u_state (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (state_next),
    .q_o       (state),
    .mismatch_o(state_mismatch)
  );

  assign active_q       = state.active;
  assign beat_addr_q    = state.beat_addr;
  assign remaining_q    = state.remaining;
  assign first_q        = state.first;
  assign offset_q       = state.offset;
  assign flush_q        = state.flush;
  assign job_q          = state.job;
  assign tmr_mismatch_o = state_mismatch || queue_mismatch;

  assign busy_job_o[0] = active_q && !job_q;
  assign busy_job_o[1] = active_q && job_q;

  // verilog_format: off
`ifndef SYNTHESIS
  a_len_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> req_i.len != '0);
  a_burst_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid_o && !burst_ready_i && !burst_o.marker |=> burst_valid_o &&
      burst_o.beat_addr == $past(
      burst_o.beat_addr
  ));
  a_no_page_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid_o && !burst_o.marker |->
      {1'b0, burst_o.beat_addr[7:0]} + 9'(burst_o.last_beat) < 9'd256);
`endif
  // verilog_format: on

endmodule
