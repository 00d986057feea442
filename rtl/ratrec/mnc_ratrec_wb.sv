module mnc_ratrec_wb
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  parameter type req_t = mnc_dma_req_t,
  parameter type wdata_t = mnc_dma_wdata_t,
  parameter type wresp_t = mnc_dma_wresp_t,
  localparam int unsigned ChW = Cfg.ChWidth,
  localparam int unsigned ChunkLanes = 32,
  localparam int unsigned HalfLanes = Cfg.ZMax / 2,
  localparam int unsigned HalfBanks = (HalfLanes + ChunkLanes - 1) / ChunkLanes,
  localparam int unsigned BankWidth = $clog2(2 * HalfBanks)
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  input  logic                                     cmd_valid_i,
  output logic                                     cmd_ready_o,
  input  mnc_blk_cmd_t                             cmd_i,
  output logic                                     done_valid_o,
  input  logic                                     done_ready_i,
  output mnc_load_done_t                           done_o,
  output logic                                     req_valid_o,
  input  logic                                     req_ready_i,
  output req_t                                     req_o,
  output logic                                     data_valid_o,
  input  logic                                     data_ready_i,
  output wdata_t                                   data_o,
  input  logic                                     resp_valid_i,
  output logic                                     resp_ready_o,
  input  wresp_t                                   resp_i,
  output logic                                     rd_valid_o,
  input  logic                                     rd_ready_i,
  output logic                                     rd_slot_o,
  output logic                                     rd_job_o,
  output logic           [  ColWidth-1:0]          rd_col_o,
  output logic           [ BankWidth-1:0]          rd_bank_o,
  input  logic           [ChunkLanes-1:0][ChW-1:0] rd_data_i,
  input  logic                                     rd_uncorrectable_i,
  input  logic                                     beat_perr_i,
  output logic                                     busy_dual_o,
  output logic                                     busy_half_o,
  input  logic           [           1:0]          abort_job_i,
  output logic           [           1:0]          idle_job_o
);

  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned FillWidth = $clog2(BeatBytes);
  localparam int unsigned StopWidth = $clog2(BeatBytes + 1);
  localparam int unsigned CurWidth = $clog2(ChunkLanes + 1);
  localparam int unsigned EndWidth = $clog2(BeatBytes + ChunkLanes);
  localparam int unsigned LastLanes = HalfLanes - ChunkLanes * (HalfBanks - 1);
  localparam int unsigned IndexWidth = $clog2(HalfBanks);
  localparam int unsigned IndexBits = (IndexWidth > 0) ? IndexWidth : 1;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned NumPending = 2;

  typedef logic [ChunkLanes-1:0][ChW-1:0] gran_t;
  typedef logic [BeatBytes-1:0][7:0] beat_t;

  typedef struct packed {
    gran_t data;
    logic  erased;
  } word_t;

  typedef struct packed {
    gran_t                    data;
    logic [CurWidth-1:0]      cnt;
    logic [1:0][CurWidth-1:0] cnt_copy;
  } piece_t;

  typedef struct packed {
    logic               job;
    logic [CbWidth-1:0] cb;
    logic               slot;
    logic               half;
    logic               ecc;
    logic               redo;
    logic               aborted;
  } pending_t;

  // walk and funnel control, triplicated and voted
  typedef struct packed {
    logic                 active;
    logic                 job;
    logic [CbWidth-1:0]   cb;
    logic                 slot;
    logic                 half;
    logic                 dual;
    logic [ZcWidth-1:0]   zc;
    logic [NcbWidth-1:0]  ncb;
    mnc_addr_t            addr;
    logic                 req_pending;
    logic                 aborted;
    logic                 ecc;
    logic                 redo;
    logic [ColWidth-1:0]  col;
    logic [IndexBits-1:0] bank;
    logic                 upper;
    logic [ZcWidth-1:0]   col_left;
    logic [NcbWidth-1:0]  rd_left;
    logic                 meta_valid;
    logic [CurWidth-1:0]  meta_cnt;
    logic                 word_valid;
    logic [CurWidth-1:0]  word_cnt;
    logic                 cur_valid;
    logic [EndWidth-1:0]  cur_end;
    logic [FillWidth-1:0] fill;
    logic [StopWidth-1:0] stop;
    logic [NcbWidth-1:0]  wr_left;
    logic                 out_valid;
    logic                 out_last;
  } ctl_t;

  localparam int unsigned CtlWidth = $bits(ctl_t);

  ctl_t ctl_q;
  ctl_t ctl_d;
  logic ctl_mismatch;

  // blocks waiting for their response, triplicated and voted
  typedef struct packed {
    pending_t [NumPending-1:0] pend;
    logic                      pend_head;
    logic [1:0]                pend_count;
    logic                      done_valid;
    mnc_load_done_t            done;
  } resp_t;

  localparam int unsigned RespWidth = $bits(resp_t);

  resp_t resp_q;
  resp_t resp_d;
  logic resp_mismatch;

  // no command is taken while the unit is in reset
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // block context
  logic                     active_q;
  logic                     job_q;
  logic      [ CbWidth-1:0] cb_q;
  logic                     slot_q;
  logic                     half_q;
  logic                     dual_q;
  logic      [ ZcWidth-1:0] zc_q;
  logic      [NcbWidth-1:0] ncb_q;
  mnc_addr_t                addr_q;
  logic                     req_pending_q;
  logic                     aborted_q;
  logic                     ecc_q;
  logic                     redo_q;

  logic                     cmd_take;
  logic                     cmd_start;
  logic                     last_beat;
  logic      [         1:0] pend_count_q;
  logic                     pend_push;

  assign cmd_ready_o = alive_q && !active_q && pend_count_q != 2'(NumPending);
  assign cmd_take    = cmd_valid_i && cmd_ready_o;
  assign cmd_start   = cmd_take && !abort_job_i[cmd_i.job];
  assign last_beat   = data_valid_o && data_ready_i && data_o.last;
  assign pend_push   = active_q && last_beat;

  // column walk
  logic [ ColWidth-1:0] col_q;
  logic [IndexBits-1:0] bank_q;
  logic                 upper_q;
  logic [  ZcWidth-1:0] col_left_q;
  logic [ NcbWidth-1:0] rd_left_q;
  logic                 meta_valid_q;
  logic [ CurWidth-1:0] meta_cnt_q;
  logic                 word_valid_q;
  logic [ CurWidth-1:0] word_cnt_q;
  logic [          2:0] fifo_count;

  logic [ CurWidth-1:0] bank_cnt;
  logic                 bank_last;
  logic                 col_short;
  logic                 col_end;
  logic                 rd_cut;
  logic [ CurWidth-1:0] rd_cnt;
  logic                 rd_take;

  logic [ ColWidth-1:0] col_next;
  logic [IndexBits-1:0] bank_next;
  logic                 upper_next;
  logic [  ZcWidth-1:0] col_left_next;
  logic [ NcbWidth-1:0] rd_left_next;

  // The count of a read is the least of the bank word, the column and the region. The three
  // comparisons and both remainders of the region come from registers side by side, so the
  // sums do not wait for the count.
  always_comb begin
    bank_last = IndexWidth == 0 || bank_q == IndexBits'(HalfBanks - 1);
    bank_cnt  = bank_last ? CurWidth'(LastLanes) : CurWidth'(ChunkLanes);
    col_short = col_left_q < ZcWidth'(bank_cnt);
    col_end   = col_left_q <= ZcWidth'(bank_cnt);
    rd_cut    = col_short ? rd_left_q < NcbWidth'(col_left_q) : rd_left_q < NcbWidth'(bank_cnt);

    if (rd_cut) begin
      rd_cnt = CurWidth'(rd_left_q);
    end else if (col_short) begin
      rd_cnt = CurWidth'(col_left_q);
    end else begin
      rd_cnt = bank_cnt;
    end

    if (rd_cut) begin
      rd_left_next = '0;
    end else if (col_end) begin
      rd_left_next = rd_left_q - NcbWidth'(col_left_q);
    end else begin
      rd_left_next = rd_left_q - NcbWidth'(bank_cnt);
    end

    // walk banks of the half, then columns
    col_next      = col_q;
    bank_next     = bank_q + 1'b1;
    upper_next    = upper_q;
    col_left_next = col_left_q - ZcWidth'(bank_cnt);
    if (bank_last) begin
      bank_next  = '0;
      upper_next = 1'b1;
    end
    if (col_end) begin
      col_next      = col_q + 1'b1;
      bank_next     = '0;
      upper_next    = 1'b0;
      col_left_next = zc_q;
    end
  end

  // A read is issued only when its piece has a place in the queue, counting both reads in
  // flight. The decoder's grant comes late, so it only selects the walk's next state.
  assign rd_valid_o = active_q && !aborted_q && rd_left_q != '0 &&
                      32'(fifo_count) + 32'(meta_valid_q) + 32'(word_valid_q) < FifoDepth;
  assign rd_take = rd_valid_o && rd_ready_i;
  assign rd_slot_o = slot_q;
  assign rd_job_o = job_q;
  assign rd_col_o = col_q;
  assign rd_bank_o = BankWidth'((dual_q ? half_q : upper_q) ? HalfBanks : 0) + BankWidth'(bank_q);

  // Read words are registered as they come, in two copies compared a cycle later, so that no
  // logic follows the RAM read and its correction. The copy stands in for the parity that the
  // queue forms only from the registered word, and it sits in a kept instance so that synthesis
  // cannot merge the two.
  word_t word_in;
  word_t word_q;
  word_t word_copy_q;
  logic  word_mismatch;
  logic  word_uncorrectable;

  assign word_in = '{data: rd_data_i, erased: rd_uncorrectable_i};

  always_ff @(posedge clk_i) begin
    word_q <= word_in;
  end

  mnc_tmr_copy #(
    .T(word_t)
  ) u_word_copy (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (word_in),
    .q_o   (word_copy_q)
  );

  assign word_mismatch      = word_valid_q && word_q != word_copy_q;
  assign word_uncorrectable = word_valid_q && word_q.erased && word_copy_q.erased;

  // pieces of bank words
  piece_t                 piece_in;
  piece_t                 piece_head;
  logic                   piece_valid;
  logic                   piece_pop;
  logic                   piece_perr;
  logic                   fifo_flush;
  logic                   unused_fifo_ready;
  logic  [  CurWidth-1:0] piece_cnt;
  logic  [ChunkLanes-1:0] piece_par;

  // an uncorrectable word goes out as zeros, which the region holds as erasures
  assign piece_in.data     = word_q.erased ? '0 : word_q.data;
  assign piece_in.cnt      = word_cnt_q;
  assign piece_in.cnt_copy = {2{word_cnt_q}};
  assign fifo_flush        = aborted_q || cmd_start;

  mnc_ratrec_fifo #(
    .T    (piece_t),
    .Depth(FifoDepth)
  ) u_pieces (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (fifo_flush),
    .in_valid_i (word_valid_q),
    .in_ready_o (unused_fifo_ready),
    .in_data_i  (piece_in),
    .out_valid_o(piece_valid),
    .out_ready_i(piece_pop),
    .out_data_o (piece_head),
    .out_perr_o (piece_perr),
    .count_o    (fifo_count)
  );

  // the byte count is voted so that the walk keeps its length, and a piece that failed its
  // parity makes the block's write-back repeat
  assign piece_cnt = (piece_head.cnt & piece_head.cnt_copy[0]) |
                     (piece_head.cnt & piece_head.cnt_copy[1]) |
                     (piece_head.cnt_copy[0] & piece_head.cnt_copy[1]);

  always_comb begin
    for (int unsigned a = 0; a < ChunkLanes; a++) begin
      piece_par[a] = ^piece_head.data[a];
    end
  end

  // Byte funnel into 16-byte beats. Every byte carries its parity bit from the piece queue to
  // the beat register, which is checked as the beat leaves.
  gran_t                  cur_q;
  logic  [ChunkLanes-1:0] cur_par_q;
  logic                   cur_valid_q;
  logic  [  EndWidth-1:0] cur_end_q;
  logic  [ FillWidth-1:0] fill_q;
  logic  [ StopWidth-1:0] stop_q;
  logic  [  NcbWidth-1:0] wr_left_q;
  beat_t                  acc_q;
  logic  [ BeatBytes-1:0] acc_par_q;
  logic                   out_valid_q;
  beat_t                  out_data_q;
  logic  [ BeatBytes-1:0] out_par_q;
  logic                   out_last_q;

  logic                   room;
  logic                   run;
  logic                   step;
  logic                   reach;
  logic                   spent;
  logic                   spill;
  logic                   beat_done;
  logic                   wr_last;
  logic                   cur_free;
  logic                   load;
  logic  [ FillWidth-1:0] fill_next;
  logic  [  EndWidth-1:0] load_end;
  logic  [ StopWidth-1:0] stop_next;
  logic  [ FillWidth-1:0] fill_inv;
  beat_t                  shifted;
  logic  [ BeatBytes-1:0] shifted_par;
  beat_t                  placed;
  logic  [ BeatBytes-1:0] placed_par;
  logic  [ BeatBytes-1:0] take_byte;
  beat_t                  merged;
  logic  [ BeatBytes-1:0] merged_par;
  gran_t                  rest;
  logic  [ChunkLanes-1:0] rest_par;
  logic                   funnel_perr;

  // The current piece ends at beat position cur_end, and the beat at stop (16, or the bytes
  // left in the region on its last beat). Both are registered, so the bytes of the cycle and
  // the end of the beat are plain comparisons with the registered fill.
  assign room      = !out_valid_q || data_ready_i;
  assign run       = active_q && !req_pending_q && wr_left_q != '0 && room;
  assign step      = run && (cur_valid_q || aborted_q);
  assign reach     = EndWidth'(stop_q) <= cur_end_q;
  assign spent     = cur_end_q <= EndWidth'(stop_q);
  assign spill     = step && cur_valid_q && !aborted_q && !spent;
  assign beat_done = step && (aborted_q || reach);
  assign wr_last   = wr_left_q <= NcbWidth'(BeatBytes);
  assign cur_free  = !cur_valid_q || (step && spent);
  assign load      = cur_free && piece_valid && !aborted_q;
  assign piece_pop = load;

  // the next piece starts where this cycle leaves the beat
  always_comb begin
    fill_next = fill_q;
    load_end  = EndWidth'(fill_q) + EndWidth'(piece_cnt);
    if (beat_done) begin
      fill_next = '0;
      load_end  = EndWidth'(piece_cnt);
    end else if (step) begin
      fill_next = cur_end_q[FillWidth-1:0];
      load_end  = EndWidth'(cur_end_q[FillWidth-1:0]) + EndWidth'(piece_cnt);
    end
  end

  // the beat after this one ends at the region's end when that lies within it
  assign stop_next = (wr_left_q <= NcbWidth'(2 * BeatBytes)) ?
                     wr_left_q[StopWidth-1:0] ^ StopWidth'(BeatBytes) : StopWidth'(BeatBytes);

  // an aborted block still sends every beat of its request, with zero data
  always_comb begin
    fill_inv    = ~fill_q;
    shifted     = cur_q[BeatBytes-1:0] << (ChW * fill_q);
    shifted_par = cur_par_q[BeatBytes-1:0] << fill_q;
    placed      = aborted_q ? '0 : shifted;
    placed_par  = aborted_q ? '0 : shifted_par;
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      take_byte[i]  = FillWidth'(i) >= fill_q && StopWidth'(i) < stop_q &&
                      (aborted_q || EndWidth'(i) < cur_end_q);
      merged[i]     = take_byte[i] ? placed[i] : acc_q[i];
      merged_par[i] = take_byte[i] ? placed_par[i] : acc_par_q[i];
    end

    // a piece that spills over is left with the bytes above the 16 - fill it gave
    rest     = (cur_q >> ChW) >> (ChW * fill_inv);
    rest_par = (cur_par_q >> 1) >> fill_inv;
  end

  always_comb begin
    funnel_perr = 1'b0;
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      funnel_perr |= out_valid_q && data_ready_i && (^out_data_q[i] != out_par_q[i]);
    end
  end

  always_comb begin
    ctl_d = ctl_q;
    ctl_d.word_valid = meta_valid_q;
    ctl_d.word_cnt   = meta_cnt_q;

    if (cmd_start) begin
      ctl_d.active      = 1'b1;
      ctl_d.job         = cmd_i.job;
      ctl_d.cb          = cmd_i.cb;
      ctl_d.slot        = cmd_i.slot;
      ctl_d.half        = cmd_i.half && cmd_i.dual;
      ctl_d.dual        = cmd_i.dual;
      ctl_d.zc          = cmd_i.zc;
      ctl_d.ncb         = cmd_i.ncb;
      ctl_d.addr        = cmd_i.harq_addr;
      ctl_d.req_pending = 1'b1;
      ctl_d.aborted     = 1'b0;
      ctl_d.ecc         = 1'b0;
      ctl_d.redo        = 1'b0;
      ctl_d.col         = ColWidth'(2);
      ctl_d.bank        = '0;
      ctl_d.upper       = 1'b0;
      ctl_d.col_left    = cmd_i.zc;
      ctl_d.rd_left     = cmd_i.ncb;
      ctl_d.cur_valid   = 1'b0;
      ctl_d.cur_end     = '0;
      ctl_d.fill        = '0;
      ctl_d.stop        = (cmd_i.ncb <= NcbWidth'(BeatBytes)) ? cmd_i.ncb[StopWidth-1:0] :
                                                                StopWidth'(BeatBytes);
      ctl_d.wr_left     = cmd_i.ncb;
    end

    if (req_valid_o && req_ready_i) begin
      ctl_d.req_pending = 1'b0;
    end
    if (active_q && abort_job_i[job_q]) begin
      ctl_d.aborted = 1'b1;
    end
    if (word_uncorrectable) begin
      ctl_d.ecc = 1'b1;
    end
    if (beat_perr_i || (piece_valid && piece_perr) || funnel_perr || word_mismatch) begin
      ctl_d.redo = 1'b1;
    end

    // funnel
    if (step) begin
      ctl_d.fill = fill_next;
    end
    if (spill) begin
      ctl_d.cur_end = cur_end_q - EndWidth'(BeatBytes);
    end
    if (load) begin
      ctl_d.cur_valid = 1'b1;
      ctl_d.cur_end   = load_end;
    end else if (cur_free || aborted_q) begin
      ctl_d.cur_valid = 1'b0;
    end
    if (beat_done) begin
      ctl_d.stop      = stop_next;
      ctl_d.wr_left   = wr_last ? '0 : wr_left_q - NcbWidth'(BeatBytes);
      ctl_d.out_valid = 1'b1;
      ctl_d.out_last  = wr_last;
    end else if (data_ready_i) begin
      ctl_d.out_valid = 1'b0;
    end

    if (pend_push) begin
      ctl_d.active = 1'b0;
    end

    ctl_d.meta_valid = rd_take;
    if (rd_take) begin
      ctl_d.meta_cnt = rd_cnt;
      ctl_d.col      = col_next;
      ctl_d.bank     = bank_next;
      ctl_d.upper    = upper_next;
      ctl_d.col_left = col_left_next;
      ctl_d.rd_left  = rd_left_next;
    end
  end

  mnc_tmr_reg #(
    .T(logic [CtlWidth-1:0])
  ) u_ctl (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (ctl_d),
    .q_o       (ctl_q),
    .mismatch_o(ctl_mismatch)
  );


  // data only, no reset needed
  always_ff @(posedge clk_i) begin
    if (cmd_start) begin
      acc_q     <= '0;
      acc_par_q <= '0;
    end else if (step) begin
      acc_q     <= beat_done ? '0 : merged;
      acc_par_q <= beat_done ? '0 : merged_par;
    end
    if (load) begin
      cur_q     <= piece_head.data;
      cur_par_q <= piece_par;
    end else if (spill) begin
      cur_q     <= rest;
      cur_par_q <= rest_par;
    end
    if (beat_done) begin
      out_data_q <= merged;
      out_par_q  <= merged_par;
    end
  end

  // request and data streams
  always_comb begin
    req_o       = '0;
    req_o.addr  = addr_q;
    req_o.len   = LenWidth'(ncb_q);
    req_o.job   = job_q;
    data_o      = '0;
    data_o.data = out_data_q;
    data_o.last = out_last_q;
  end

  assign req_valid_o  = active_q && req_pending_q;
  assign data_valid_o = out_valid_q;

  // blocks waiting for their write response
  pending_t       [NumPending-1:0] pend_q;
  logic                            pend_head_q;
  pending_t                        pend_head;
  pending_t                        pend_new;
  logic                            resp_take;
  logic                            done_valid_q;
  mnc_load_done_t                  done_q;

  assign pend_head    = pend_q[pend_head_q];
  assign resp_ready_o = pend_count_q != '0 && !done_valid_q;
  assign resp_take    = resp_valid_i && resp_ready_o;

  always_comb begin
    pend_new         = '0;
    pend_new.job     = job_q;
    pend_new.cb      = cb_q;
    pend_new.slot    = slot_q;
    pend_new.half    = half_q;
    pend_new.ecc     = ecc_q || word_uncorrectable;
    pend_new.redo    = redo_q || beat_perr_i || (piece_valid && piece_perr) || funnel_perr ||
                       word_mismatch;
    pend_new.aborted = aborted_q || abort_job_i[job_q];
  end

  always_comb begin
    resp_d = resp_q;
    // a beat that failed its parity on the way out cannot be matched to its block, so every
    // block still in flight is marked
    if (beat_perr_i) begin
      for (int unsigned e = 0; e < NumPending; e++) begin
        resp_d.pend[e].redo = 1'b1;
      end
    end
    if (pend_push) begin
      resp_d.pend[pend_head_q ^ pend_count_q[0]] = pend_new;
    end
    if (resp_take) begin
      resp_d.pend_head = !pend_head_q;
    end
    resp_d.pend_count = pend_count_q + 2'(pend_push) - 2'(resp_take);

    // job control ignores the done record of an aborted job, so it is dropped
    if (resp_take && !pend_head.aborted && !abort_job_i[pend_head.job]) begin
      resp_d.done_valid  = 1'b1;
      resp_d.done        = '0;
      resp_d.done.job    = pend_head.job;
      resp_d.done.cb     = pend_head.cb;
      resp_d.done.slot   = pend_head.slot;
      resp_d.done.half   = pend_head.half;
      resp_d.done.status = StageOk;
      resp_d.done.kind   = FaultNone;
      if (resp_i.err) begin
        resp_d.done.status = StageFatal;
        resp_d.done.kind   = FaultSlvErr;
      end else if (pend_head.ecc) begin
        resp_d.done.status = StageFatal;
        resp_d.done.kind   = FaultEccUncorr;
      end else if (pend_head.redo) begin
        // a register upset on the way out, the held slot is still good
        resp_d.done.status = StageRetry;
        resp_d.done.kind   = FaultParity;
      end
    end else if (done_valid_q && (done_ready_i || abort_job_i[done_q.job])) begin
      resp_d.done_valid = 1'b0;
    end
  end

  mnc_tmr_reg #(
    .T(logic [RespWidth-1:0])
  ) u_resp (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (resp_d),
    .q_o       (resp_q),
    .mismatch_o(resp_mismatch)
  );


  assign done_valid_o = done_valid_q;
  assign done_o       = done_q;

  always_comb begin
    for (int unsigned j = 0; j < 2; j++) begin
      idle_job_o[j] = !(active_q && job_q == j[0]) && !(done_valid_q && done_q.job == j[0]);
      for (int unsigned e = 0; e < NumPending; e++) begin
        if (2'(e) < pend_count_q && pend_q[pend_head_q^e[0]].job == j[0]) begin
          idle_job_o[j] = 1'b0;
        end
      end
    end
  end

  assign busy_dual_o = dual_q;
  assign busy_half_o = half_q;

  logic unused_inputs;
  assign unused_inputs = ^{unused_fifo_ready, resp_i.job};

  // control fields
  assign active_q = ctl_q.active;
  assign job_q = ctl_q.job;
  assign cb_q = ctl_q.cb;
  assign slot_q = ctl_q.slot;
  assign half_q = ctl_q.half;
  assign dual_q = ctl_q.dual;
  assign zc_q = ctl_q.zc;
  assign ncb_q = ctl_q.ncb;
  assign addr_q = ctl_q.addr;
  assign req_pending_q = ctl_q.req_pending;
  assign aborted_q = ctl_q.aborted;
  assign ecc_q = ctl_q.ecc;
  assign redo_q = ctl_q.redo;
  assign col_q = ctl_q.col;
  assign bank_q = ctl_q.bank;
  assign upper_q = ctl_q.upper;
  assign col_left_q = ctl_q.col_left;
  assign rd_left_q = ctl_q.rd_left;
  assign meta_valid_q = ctl_q.meta_valid;
  assign meta_cnt_q = ctl_q.meta_cnt;
  assign word_valid_q = ctl_q.word_valid;
  assign word_cnt_q = ctl_q.word_cnt;
  assign cur_valid_q = ctl_q.cur_valid;
  assign cur_end_q = ctl_q.cur_end;
  assign fill_q = ctl_q.fill;
  assign stop_q = ctl_q.stop;
  assign wr_left_q = ctl_q.wr_left;
  assign out_valid_q = ctl_q.out_valid;
  assign out_last_q = ctl_q.out_last;
  assign pend_q = resp_q.pend;
  assign pend_head_q = resp_q.pend_head;
  assign pend_count_q = resp_q.pend_count;
  assign done_valid_q = resp_q.done_valid;
  assign done_q = resp_q.done;

  logic unused_mismatch;
  assign unused_mismatch = ctl_mismatch ^ resp_mismatch;

  // verilog_format: off
`ifndef SYNTHESIS
  logic         cmd_wait_q;
  mnc_blk_cmd_t cmd_prev_q;
  logic         req_wait_q;
  req_t         req_prev_q;
  logic         data_wait_q;
  wdata_t       data_prev_q;
  logic         done_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_wait_q  <= 1'b0;
      req_wait_q  <= 1'b0;
      data_wait_q <= 1'b0;
      done_wait_q <= 1'b0;
    end else begin
      cmd_wait_q  <= cmd_valid_i && !cmd_ready_o;
      req_wait_q  <= req_valid_o && !req_ready_i;
      data_wait_q <= data_valid_o && !data_ready_i;
      done_wait_q <= done_valid_o && !done_ready_i && !abort_job_i[done_q.job];
    end
  end

  always_ff @(posedge clk_i) begin
    cmd_prev_q  <= cmd_i;
    req_prev_q  <= req_o;
    data_prev_q <= data_o;
  end

  a_cmd_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_wait_q |-> (cmd_valid_i && cmd_i == cmd_prev_q) || abort_job_i[cmd_prev_q.job]);
  a_req_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_wait_q |-> req_valid_o && req_o == req_prev_q);
  a_data_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_wait_q |-> data_valid_o && data_o == data_prev_q);
  a_done_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_wait_q |-> done_valid_o);
  a_addr_aligned: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_start |-> cmd_i.harq_addr[3:0] == '0 && cmd_i.ncb != '0);
  a_piece_room: assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_valid_q |-> fifo_count != 3'(FifoDepth) || aborted_q);
  a_resp_expected: assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_valid_i |-> pend_count_q != '0);
  a_resp_job: assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_take |-> resp_i.job == pend_head.job);
  a_reads_done_first: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pend_push && !aborted_q |-> rd_left_q == '0 && !meta_valid_q && !word_valid_q &&
                                fifo_count == '0 && !cur_valid_q);
  a_data_after_req: assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_valid_o |-> !req_pending_q || !active_q);
  a_cur_span: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cur_valid_q && !aborted_q |-> cur_end_q > EndWidth'(fill_q) &&
                                  cur_end_q <= EndWidth'(fill_q) + EndWidth'(ChunkLanes));
  a_stop_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q && wr_left_q != '0 |-> stop_q != '0 && stop_q <= StopWidth'(BeatBytes));
  a_spill_whole_beat: assert property (@(posedge clk_i) disable iff (!rst_ni)
    spill |-> stop_q == StopWidth'(BeatBytes) && !wr_last);
  a_stop_region: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q && wr_left_q != '0 |-> wr_last == (NcbWidth'(stop_q) == wr_left_q));
  a_col_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_o |-> col_q >= ColWidth'(2) && col_q < ColWidth'(NumColsMax));

  // slot reads held off by the decoder, beats held off by the DMA through the skid buffer
  c_rd_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_o && !rd_ready_i);
  c_data_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
    data_valid_o && !data_ready_i && !aborted_q);
  c_data_held_aborted: cover property (@(posedge clk_i) disable iff (!rst_ni)
    data_valid_o && !data_ready_i && aborted_q);
`endif
// verilog_format: on

endmodule
