module mnc_crc_attach_read
  import mnc_pkg::*;
#(
  parameter type dma_req_t = mnc_dma_req_t,
  parameter type dma_rdata_t = mnc_dma_rdata_t,
  parameter int unsigned Depth = 68,
  localparam int unsigned WordWidth = AxiDataWidth,
  localparam int unsigned BeatWidth = WordWidth + secded_check_width(WordWidth),
  localparam int unsigned BeatIndexWidth = $clog2(Depth + 1),
  localparam int unsigned BufAddrWidth = $clog2(Depth),
  localparam int unsigned WordShiftWidth = $clog2(WordWidth)
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      awake_i,
  input  logic                      start_i,
  input  logic                      drop_i,
  input  logic                      run_i,
  input  logic                      job_i,
  input  mnc_addr_t                 addr_i,
  input  logic [LenWidth-1:0]       len_i,
  input  logic [BeatIndexWidth-1:0] beats_i,
  input  logic [WordShiftWidth-1:0] pad_i,
  input  logic [WordShiftWidth-1:0] shift_i,
  input  logic                      lead_i,
  output logic                      rd_req_valid_o,
  input  logic                      rd_req_ready_i,
  output dma_req_t                  rd_req_o,
  input  logic                      rd_data_valid_i,
  output logic                      rd_data_ready_o,
  input  dma_rdata_t                rd_data_i,
  output logic                      buf_wr_en_o,
  output logic [BufAddrWidth-1:0]   buf_wr_addr_o,
  output logic [BeatWidth-1:0]      buf_wr_data_o,
  output logic                      buf_rd_en_o,
  output logic [BufAddrWidth-1:0]   buf_rd_addr_o,
  input  logic [BeatWidth-1:0]      buf_rd_data_i,
  output logic                      word_valid_o,
  input  logic                      word_take_i,
  output logic [WordWidth-1:0]      word_o,
  output logic                      pending_o,
  output logic                      complete_o,
  output logic                      bus_err_o,
  output logic [1:0]                corrected_o,
  output logic [1:0]                uncorrectable_o,
  output logic                      beat_differ_o,
  output logic                      tmr_mismatch_o
);

  localparam int unsigned CheckWidth = secded_check_width(WordWidth);

  // request, beat counts and the read-ahead of the word source
  typedef struct packed {
    logic                      pending;
    logic                      complete;
    logic                      bus_err;
    logic [BeatIndexWidth-1:0] beats_in;
    logic [BeatIndexWidth-1:0] fetch;
    logic                      hold;
    logic                      primed;
    logic                      first_done;
  } read_t;

  typedef struct packed {
    logic valid;
    logic last;
    logic err;
  } beat_flags_t;

  read_t                     rd_q;
  read_t                     rd_d;
  logic                      beat_fire;
  beat_flags_t               beat_flags_d;
  beat_flags_t               beat_flags_q;
  logic                      beat_flags_mismatch;
  logic                      read_mismatch;
  logic [1:0][WordWidth-1:0] beat_data_q;
  logic [CheckWidth-1:0]     beat_check;
  logic                      ram_re;
  logic                      re_stay;
  logic                      re_next;
  logic [BeatIndexWidth-1:0] issue_index;
  logic [BeatWidth-1:0]      lo_q;
  logic                      lo_seen_corrected_q;
  logic                      lo_seen_uncorrectable_q;
  logic [WordWidth-1:0]      hi_data;
  logic [WordWidth-1:0]      hi_fixed;
  logic                      hi_corrected;
  logic                      hi_uncorrectable;
  logic [WordWidth-1:0]      lo_fixed;
  logic                      lo_corrected;
  logic                      lo_uncorrectable;
  logic                      hi_zero;
  logic                      hi_avail;
  logic                      prime;
  logic                      consume;
  logic [WordWidth-1:0]      pad_mask;

  assign beat_fire = rd_data_valid_i && rd_data_ready_o;

  // request and beats
  assign rd_req_valid_o  = rd_q.pending;
  assign rd_data_ready_o = awake_i;

  always_comb begin
    rd_req_o      = '0;
    rd_req_o.addr = addr_i;
    rd_req_o.len  = len_i;
    rd_req_o.job  = job_i;
  end

  // word source
  assign hi_zero  = rd_q.fetch >= beats_i || (rd_q.complete && rd_q.fetch >= rd_q.beats_in);
  assign hi_avail = hi_zero || rd_q.hold;
  assign hi_fixed = hi_zero ? '0 : hi_data;

  assign prime        = run_i && lead_i && !rd_q.primed && hi_avail;
  assign word_valid_o = run_i && (rd_q.primed || !lead_i) && hi_avail;
  assign consume      = prime || word_take_i;

  // one beat is read ahead, and the ram holds its output until the next read
  // both outcomes of the consume are compared ahead, so consume only selects
  assign issue_index = consume ? rd_q.fetch + 1'b1 : rd_q.fetch;
  assign re_stay     = !rd_q.hold && rd_q.fetch < rd_q.beats_in && rd_q.fetch < beats_i;
  assign re_next     = rd_q.fetch + 1'b1 < rd_q.beats_in && rd_q.fetch + 1'b1 < beats_i;
  assign ram_re      = run_i && (consume ? re_next : re_stay);

  always_comb begin
    rd_d = rd_q;
    if (start_i) begin
      rd_d          = '0;
      rd_d.pending  = !drop_i && len_i != '0;
      rd_d.complete = drop_i || len_i == '0;
    end else begin
      if (consume) begin
        rd_d.fetch = rd_q.fetch + 1'b1;
      end
      if (prime) begin
        rd_d.primed = 1'b1;
      end
      if (word_take_i) begin
        rd_d.first_done = 1'b1;
      end
      rd_d.hold = ram_re ? 1'b1 : (consume ? 1'b0 : rd_q.hold);
    end
    if (rd_req_valid_o && rd_req_ready_i) begin
      rd_d.pending = 1'b0;
    end
    if (beat_flags_q.valid) begin
      rd_d.beats_in = rd_q.beats_in + 1'b1;
      if (beat_flags_q.last) begin
        rd_d.complete = 1'b1;
      end
      if (beat_flags_q.err) begin
        rd_d.bus_err = 1'b1;
      end
    end
  end

  mnc_tmr_reg #(
    .T(read_t)
  ) u_read_tmr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (rd_d),
    .q_o       (rd_q),
    .mismatch_o(read_mismatch)
  );

  // Every beat is registered before its check bits are formed, because the read data port
  // comes straight from the DMA's queue correction. The data is held twice and compared at
  // the write, since it has no check bits yet, and the flags are voted.
  assign beat_flags_d.valid = beat_fire;
  assign beat_flags_d.last  = rd_data_i.last;
  assign beat_flags_d.err   = rd_data_i.err;

  mnc_tmr_reg #(
    .T(beat_flags_t)
  ) u_beat_tmr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (beat_flags_d),
    .q_o       (beat_flags_q),
    .mismatch_o(beat_flags_mismatch)
  );

  // each copy is a kept instance, so synthesis cannot merge the two
  for (genvar c = 0; c < 2; c++) begin : g_beat
    mnc_tmr_copy #(
      .T(logic [WordWidth-1:0])
    ) u_data (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (rd_data_i.data),
      .q_o   (beat_data_q[c])
    );
  end

  assign beat_differ_o  = beat_flags_q.valid && beat_data_q[0] != beat_data_q[1];
  assign tmr_mismatch_o = read_mismatch || beat_flags_mismatch;

  // beat buffer ports, the buffer itself sits in the parent
  mnc_secded_enc #(
    .DataWidth(WordWidth)
  ) u_beat_ecc (
    .data_i (beat_data_q[0]),
    .check_o(beat_check)
  );

  assign buf_wr_en_o   = beat_flags_q.valid && !rd_q.complete &&
                         rd_q.beats_in < BeatIndexWidth'(Depth);
  assign buf_wr_addr_o = BufAddrWidth'(rd_q.beats_in);
  assign buf_wr_data_o = {beat_check, beat_data_q[0]};
  assign buf_rd_en_o   = ram_re;
  assign buf_rd_addr_o = BufAddrWidth'(issue_index);

  mnc_secded_dec #(
    .DataWidth(WordWidth)
  ) u_hi_dec (
    .data_i         (buf_rd_data_i[WordWidth-1:0]),
    .check_i        (buf_rd_data_i[BeatWidth-1:WordWidth]),
    .data_o         (hi_data),
    .corrected_o    (hi_corrected),
    .uncorrectable_o(hi_uncorrectable)
  );

  mnc_secded_dec #(
    .DataWidth(WordWidth)
  ) u_lo_dec (
    .data_i         (lo_q[WordWidth-1:0]),
    .check_i        (lo_q[BeatWidth-1:WordWidth]),
    .data_o         (lo_fixed),
    .corrected_o    (lo_corrected),
    .uncorrectable_o(lo_uncorrectable)
  );

  // the low beat is kept as read, beside the events already reported for it, so an error is
  // reported once. New check bits would put the decoder and the encoder in series behind the
  // buffer macro. The code is linear, so zeros carry zero check bits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lo_q                    <= '0;
      lo_seen_corrected_q     <= 1'b0;
      lo_seen_uncorrectable_q <= 1'b0;
    end else if (start_i) begin
      lo_q                    <= '0;
      lo_seen_corrected_q     <= 1'b0;
      lo_seen_uncorrectable_q <= 1'b0;
    end else if (consume) begin
      lo_q                    <= hi_zero ? '0 : buf_rd_data_i;
      lo_seen_corrected_q     <= !hi_zero && hi_corrected;
      lo_seen_uncorrectable_q <= !hi_zero && hi_uncorrectable;
    end
  end

  // funnel over two beats, zeros ahead of the payload
  always_comb begin
    for (int unsigned j = 0; j < WordWidth; j++) begin
      pad_mask[j] = WordShiftWidth'(j) >= pad_i;
    end
  end

  assign word_o = WordWidth'({hi_fixed, lo_fixed} >> shift_i) & (rd_q.first_done ? '1 : pad_mask);

  assign pending_o       = rd_q.pending;
  assign complete_o      = rd_q.complete;
  assign bus_err_o       = rd_q.bus_err;
  assign corrected_o     = {word_take_i && lo_corrected && !lo_seen_corrected_q,
                            consume && !hi_zero && hi_corrected};
  assign uncorrectable_o = {word_take_i && lo_uncorrectable && !lo_seen_uncorrectable_q,
                            consume && !hi_zero && hi_uncorrectable};

`ifndef SYNTHESIS
  a_req_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(rd_req_o));
  a_beat_fits: assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_flags_q.valid |-> rd_q.beats_in < BeatIndexWidth'(Depth) && !rd_q.complete);
  a_beats_bounded: assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_i |-> beats_i <= BeatIndexWidth'(Depth));
  a_read_before_use: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ram_re |-> issue_index < rd_q.beats_in);
  a_take_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_take_i |-> word_valid_o);
`endif

endmodule
