module mnc_crc
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  parameter type dma_req_t = mnc_dma_req_t,
  parameter type dma_wdata_t = mnc_dma_wdata_t,
  parameter type dma_wresp_t = mnc_dma_wresp_t
) (
  input  logic                clk_i,
  input  logic                rst_ni,

  // block commands from job control
  input  logic                unload_cmd_valid_i,
  output logic                unload_cmd_ready_o,
  // verilator lint_off UNUSEDSIGNAL
  // the command is shared by every stage, and this one reads only a few fields
  input  mnc_blk_cmd_t        unload_cmd_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic                verdict_valid_o,
  input  logic                verdict_ready_i,
  output mnc_verdict_t        verdict_o,
  input  logic                commit_valid_i,
  output logic                commit_ready_o,
  input  mnc_commit_t         commit_i,
  output logic                unload_done_valid_o,
  input  logic                unload_done_ready_i,
  output mnc_unload_done_t    unload_done_o,

  // decoder read-out
  input  logic                hd_valid_i,
  output logic                hd_ready_o,
  input  mnc_hd_ctl_t         hd_ctl_i,
  input  logic [Cfg.ZMax-1:0] hd_bits_i,

  // dma write client
  output logic                out_req_valid_o,
  input  logic                out_req_ready_i,
  output dma_req_t            out_req_o,
  output logic                out_data_valid_o,
  input  logic                out_data_ready_i,
  output dma_wdata_t          out_data_o,
  input  logic                out_resp_valid_i,
  output logic                out_resp_ready_o,
  input  dma_wresp_t          out_resp_i,

  input  logic [1:0]          abort_job_i,
  output logic [1:0]          idle_job_o,
  output mnc_err_t            err_o
);

  localparam int unsigned WordWidth = AxiDataWidth;
  localparam int unsigned WordCountWidth = $clog2(WordWidth);
  localparam int unsigned ByteShift = $clog2(AxiStrbWidth);
  localparam int unsigned WordAddrWidth = AddrWidthMax - ByteShift;
  localparam int unsigned TotalWidth = KWidth + 1;
  localparam int unsigned PendingWidth = CbWidth + 1;
  localparam int unsigned CrcWidth = 24;
  localparam int unsigned CbCrcBits = 24;

  localparam logic [CrcWidth-1:0] PolyCrc24A = 24'h864cfb;
  localparam logic [CrcWidth-1:0] PolyCrc24B = 24'h800063;
  localparam logic [15:0] PolyCrc16 = 16'h1021;

  typedef enum logic [2:0] {
    StIdle,
    StCheck,
    StVerdict,
    StCommit,
    StEmit,
    StDrain,
    StDone,
    StRedo
  } state_e;

  typedef enum logic [1:0] {
    Crc24A,
    Crc24B,
    Crc16
  } crc_sel_e;

  // block in progress
  typedef struct packed {
    state_e                   state;
    logic                     job;
    logic [CbWidth-1:0]       cb;
    logic                     last_cb;
    logic                     multi;
    logic                     first;
    logic                     hd_buf;
    logic                     half;
    logic [ZcWidth-1:0]       zc;
    logic [KWidth-1:0]        kprime;
    logic                     crc16;
    logic [WordAddrWidth-1:0] out_word;
    logic [KWidth-1:0]        words;
    logic                     ecc_uncorr;
    logic                     check_mismatch;
    logic                     emit_retry;
    logic                     self_check;
    logic                     fifo_lost;
    logic                     cb_crc_ok;
  } block_t;

  // output stream of the job being emitted
  typedef struct packed {
    logic [WordAddrWidth-1:0]  word_addr;
    logic [WordWidth-1:0]      residue;
    logic [WordCountWidth-1:0] residue_count;
    logic [CrcWidth-1:0]       tb_crc;
    logic [CrcWidth-1:0]       tb_crc_start;
  } stream_t;

  typedef struct packed {
    logic                    aborting;
    logic                    wr_err;
    logic [PendingWidth-1:0] pending;
  } job_t;

  typedef struct packed {
    logic                valid;
    mnc_addr_t           addr;
    logic [LenWidth-1:0] len;
    logic                job;
  } request_t;

  logic live_q;

  block_t     block_q;
  block_t     block_d;
  stream_t    stream_q;
  stream_t    stream_d;
  job_t [1:0] jobs_q;
  job_t [1:0] jobs_d;
  request_t   request_q;
  request_t   request_d;
  logic [6:0] tmr_mismatch;

  logic [1:0] aborting;
  logic [1:0] job_idle;
  logic       block_aborting;
  logic       cmd_accept;
  logic       cmd_start;
  logic       commit_accept;
  logic       commit_ours;
  logic       emit_start;
  logic       req_fire;
  logic       resp_fire;
  logic       data_fire;

  logic                      extract_start;
  logic                      extract_abort;
  logic                      extract_buf;
  logic                      extract_half;
  logic [ZcWidth-1:0]        extract_zc;
  logic [KWidth-1:0]         extract_len;
  logic                      extract_flush;
  logic [WordWidth-1:0]      extract_residue;
  logic [WordCountWidth-1:0] extract_residue_count;
  logic                      extract_busy;
  logic [WordWidth-1:0]      extract_residue_out;
  logic [WordCountWidth-1:0] extract_residue_count_out;
  logic [1:0]                extract_corrected;
  logic [1:0]                extract_uncorrectable;
  logic [3:0]                corrected_count;
  logic [1:0]                uncorrectable_count;
  mnc_err_t                  err_d;
  logic                      word_valid;
  logic                      word_ready;
  logic [WordWidth-1:0]      word;

  logic                rd_en;
  logic                rd_buf;
  logic [ColWidth-1:0] rd_col;
  logic [Cfg.ZMax-1:0] rd_data;
  logic [1:0]          rd_corrected;
  logic [1:0]          rd_uncorrectable;

  logic                      emit_first;
  logic [WordCountWidth-1:0] emit_residue_count;
  logic [WordAddrWidth-1:0]  emit_word_addr;
  logic [KWidth-1:0]         emit_len;
  logic [TotalWidth-1:0]     emit_total;
  logic [TotalWidth-1:0]     emit_total_words;
  logic [TotalWidth-1:0]     emit_total_bytes;
  logic [KWidth-1:0]         emit_words;
  logic [LenWidth-1:0]       emit_bytes;

  logic                 fifo_in_valid;
  logic                 fifo_in_ready;
  logic [WordWidth-1:0] fifo_out;
  logic [1:0]           fifo_count;
  logic                 fifo_error;
  logic                 fifo_lost;
  logic                 dropping;
  logic                 pad_beat;
  logic                 fifo_valid;
  logic [KWidth-1:0]    words_sent_q;
  logic [KWidth-1:0]    words_sent_d;

  crc_sel_e             crc_sel;
  logic [CrcWidth-1:0]  crc_state;
  logic [WordWidth-1:0] crc_data;
  logic [CrcWidth-1:0]  crc_next_24a;
  logic [CrcWidth-1:0]  crc_next_24b;
  logic [15:0]          crc_next_16;
  logic [CrcWidth-1:0]  crc_next;
  logic [CrcWidth-1:0]  block_crc_q;
  logic [CrcWidth-1:0]  shadow_crc;
  logic                 check_retry;
  logic                 extract_parity;
  logic                 out_parity_q;
  logic                 emit_mismatch;
  logic                 tb_crc_mismatch;
  logic                 emit_end;
  logic                 redo_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // triplicated control state
  mnc_tmr_reg #(
    .T(block_t)
  ) u_block_tmr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (block_d),
    .q_o       (block_q),
    .mismatch_o(tmr_mismatch[0])
  );

  mnc_tmr_reg #(
    .T(stream_t)
  ) u_stream_tmr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (stream_d),
    .q_o       (stream_q),
    .mismatch_o(tmr_mismatch[1])
  );

  mnc_tmr_reg #(
    .T(job_t[1:0])
  ) u_jobs_tmr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (jobs_d),
    .q_o       (jobs_q),
    .mismatch_o(tmr_mismatch[2])
  );

  mnc_tmr_reg #(
    .T(request_t)
  ) u_request_tmr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (request_d),
    .q_o       (request_q),
    .mismatch_o(tmr_mismatch[3])
  );

  // abort takes effect one cycle late, which keeps the input off the datapath
  assign aborting           = {jobs_q[1].aborting, jobs_q[0].aborting};
  assign block_aborting     = aborting[block_q.job];

  // handshakes
  assign unload_cmd_ready_o = live_q && block_q.state == StIdle;
  assign cmd_accept         = unload_cmd_valid_i && unload_cmd_ready_o;
  assign cmd_start          = cmd_accept && !aborting[unload_cmd_i.job];

  // commits of an aborted job are taken and dropped
  assign commit_ours        = block_q.state == StCommit && commit_i.job == block_q.job;
  assign commit_ready_o     = live_q && (commit_ours || aborting[commit_i.job]);
  assign commit_accept      = commit_valid_i && commit_ready_o && commit_ours && !block_aborting;
  assign redo_start         = block_q.state == StRedo && !block_aborting;
  assign emit_start         = (commit_accept && !commit_i.discard && !check_retry) || redo_start;

  assign out_resp_ready_o   = live_q;
  assign req_fire           = out_req_valid_o && out_req_ready_i;
  assign resp_fire          = out_resp_valid_i && out_resp_ready_o;
  assign data_fire          = out_data_valid_o && out_data_ready_i;

  // emitted part of the block
  assign emit_first         = block_q.first;
  assign emit_residue_count = emit_first ? '0 : stream_q.residue_count;
  assign emit_word_addr     = emit_first ? block_q.out_word : stream_q.word_addr;
  assign emit_len           = block_q.multi ? block_q.kprime - KWidth'(CbCrcBits) : block_q.kprime;
  assign emit_total         = TotalWidth'(emit_len) + TotalWidth'(emit_residue_count);

  // the last block also writes its partial word, the others keep it as residue
  assign emit_total_words   = emit_total + TotalWidth'(WordWidth - 1);
  assign emit_total_bytes   = emit_total + TotalWidth'(7);

  always_comb begin
    if (block_q.last_cb) begin
      emit_words = KWidth'(emit_total_words >> WordCountWidth);
      emit_bytes = LenWidth'(emit_total_bytes >> 3);
    end else begin
      emit_words = KWidth'(emit_total >> WordCountWidth);
      emit_bytes = LenWidth'(emit_words) << ByteShift;
    end
  end

  // extraction passes
  always_comb begin
    extract_start         = cmd_start || emit_start;
    extract_abort         = block_q.state == StCheck && block_aborting;
    extract_buf           = unload_cmd_i.hd_buf;
    extract_half          = unload_cmd_i.half;
    extract_zc            = unload_cmd_i.zc;
    extract_len           = unload_cmd_i.kprime;
    extract_flush         = 1'b1;
    extract_residue       = '0;
    extract_residue_count = '0;
    if (block_q.state == StCommit || block_q.state == StRedo) begin
      extract_buf           = block_q.hd_buf;
      extract_half          = block_q.half;
      extract_zc            = block_q.zc;
      extract_len           = emit_len;
      extract_flush         = block_q.last_cb;
      extract_residue       = emit_first ? '0 : stream_q.residue;
      extract_residue_count = emit_residue_count;
    end
  end

  mnc_crc_hd_buf #(
    .Cfg(Cfg)
  ) u_hd_buf (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .hd_valid_i        (hd_valid_i),
    .hd_ready_o        (hd_ready_o),
    .hd_ctl_i          (hd_ctl_i),
    .hd_bits_i         (hd_bits_i),
    .rd_en_i           (rd_en),
    .rd_buf_i          (rd_buf),
    .rd_col_i          (rd_col),
    .rd_data_o         (rd_data),
    .rd_corrected_o    (rd_corrected),
    .rd_uncorrectable_o(rd_uncorrectable),
    .tmr_mismatch_o    (tmr_mismatch[6])
  );

  mnc_crc_extract #(
    .Cfg(Cfg)
  ) u_extract (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .start_i           (extract_start),
    .abort_i           (extract_abort),
    .buf_i             (extract_buf),
    .half_i            (extract_half),
    .zc_i              (extract_zc),
    .len_i             (extract_len),
    .flush_i           (extract_flush),
    .sink_ready_i      (cmd_start),
    .residue_i         (extract_residue),
    .residue_count_i   (extract_residue_count),
    .busy_o            (extract_busy),
    .tmr_mismatch_o    (tmr_mismatch[4]),
    .parity_o          (extract_parity),
    .residue_o         (extract_residue_out),
    .residue_count_o   (extract_residue_count_out),
    .rd_en_o           (rd_en),
    .rd_buf_o          (rd_buf),
    .rd_col_o          (rd_col),
    .rd_data_i         (rd_data),
    .rd_corrected_i    (rd_corrected),
    .rd_uncorrectable_i(rd_uncorrectable),
    .corrected_o       (extract_corrected),
    .uncorrectable_o   (extract_uncorrectable),
    .word_valid_o      (word_valid),
    .word_ready_i      (word_ready),
    .word_o            (word)
  );

  // packed words to the dma
  // A FIFO error loses the words the FIFO held. The rest of the pass is then
  // taken from the extractor and dropped, and filler beats complete the request,
  // so the DMA still gets every beat it was promised, and the pass is repeated.
  // The fillers are zero from the cycle after the error. Their data is selected
  // by the registered flag alone, because the beat count compare in front of the
  // CRC engines left under 0.1 ns of slack.
  assign dropping      = block_q.state == StEmit && block_q.fifo_lost;
  assign fifo_lost     = dropping || block_q.state == StEmit && fifo_error;
  assign pad_beat      = fifo_lost && words_sent_q != block_q.words;
  assign word_ready    = fifo_in_ready || dropping;
  assign fifo_in_valid = word_valid && block_q.state == StEmit && !dropping;

  // Last is formed at the FIFO output from the voted count of beats sent, so no
  // unchecked flop decides where the burst ends.
  always_comb begin
    words_sent_d = words_sent_q;
    if (emit_start) begin
      words_sent_d = '0;
    end else if (data_fire) begin
      words_sent_d = words_sent_q + 1'b1;
    end
  end

  mnc_tmr_reg #(
    .T(logic [KWidth-1:0])
  ) u_words_tmr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (words_sent_d),
    .q_o       (words_sent_q),
    .mismatch_o(tmr_mismatch[5])
  );

  mnc_fifo #(
    .T    (logic [WordWidth-1:0]),
    .Depth(2)
  ) u_out_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (fifo_in_valid),
    .in_ready_o (fifo_in_ready),
    .in_data_i  (word),
    .out_valid_o(fifo_valid),
    .out_ready_i(out_data_ready_i),
    .out_data_o (fifo_out),
    .count_o    (fifo_count),
    .error_o    (fifo_error)
  );

  assign out_data_valid_o = fifo_valid || pad_beat;

  always_comb begin
    out_data_o      = '0;
    out_data_o.data = dropping ? '0 : fifo_out;
    out_data_o.last = words_sent_q == block_q.words - 1'b1;
  end

  always_comb begin
    out_req_valid_o = request_q.valid;
    out_req_o       = '0;
    out_req_o.addr  = request_q.addr;
    out_req_o.len   = request_q.len;
    out_req_o.job   = request_q.job;
  end

  // Every bit that entered the emit pass either left in a word or stays as
  // residue, so the parities must agree. A mismatch repeats the pass from the
  // stream checkpoint.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_parity_q <= 1'b0;
    end else if (emit_start) begin
      out_parity_q <= 1'b0;
    end else if (data_fire) begin
      out_parity_q <= out_parity_q ^ (^out_data_o.data);
    end
  end

  assign emit_end      = block_q.state == StEmit && !extract_busy && fifo_count == '0 &&
                         !request_q.valid && !pad_beat;
  assign emit_mismatch = out_parity_q ^ extract_parity ^ (^extract_residue_out);

  // crc engines, shared by the check pass and the output stream
  always_comb begin
    if (block_q.state == StCheck) begin
      crc_state = block_crc_q;
      crc_data  = word;
      if (block_q.multi) begin
        crc_sel = Crc24B;
      end else if (block_q.crc16) begin
        crc_sel = Crc16;
      end else begin
        crc_sel = Crc24A;
      end
    end else begin
      crc_state = stream_q.tb_crc;
      crc_data  = out_data_o.data;
      crc_sel   = (!block_q.multi && block_q.crc16) ? Crc16 : Crc24A;
    end
  end

  mnc_crc_step #(
    .Width(CrcWidth),
    .Poly (PolyCrc24A)
  ) u_crc24a (
    .state_i(crc_state),
    .data_i (crc_data),
    .state_o(crc_next_24a)
  );

  mnc_crc_step #(
    .Width(CrcWidth),
    .Poly (PolyCrc24B)
  ) u_crc24b (
    .state_i(crc_state),
    .data_i (crc_data),
    .state_o(crc_next_24b)
  );

  mnc_crc_step #(
    .Width(16),
    .Poly (PolyCrc16)
  ) u_crc16 (
    .state_i(crc_state[15:0]),
    .data_i (crc_data),
    .state_o(crc_next_16)
  );

  always_comb begin
    case (crc_sel)
      Crc24B:  crc_next = crc_next_24b;
      Crc16:   crc_next = CrcWidth'(crc_next_16);
      default: crc_next = crc_next_24a;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_crc_q <= '0;
    end else if (cmd_start) begin
      block_crc_q <= '0;
    end else if (block_q.state == StCheck && word_valid) begin
      block_crc_q <= crc_next;
    end
  end

  // Run the block check a second time in its own engine and register. The
  // shared engines also serve the output stream, so the two paths differ in
  // structure and a disagreement at the verdict asks for a new decode. In the
  // emit pass the copy starts from the TB CRC checkpoint and follows the
  // accepted words, and a disagreement at the end of the pass repeats it.
  mnc_crc_check #(
    .Width    (CrcWidth),
    .DataWidth(WordWidth)
  ) u_check_shadow (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (cmd_start),
    .load_i      (emit_start),
    .load_state_i(emit_first ? '0 : stream_q.tb_crc),
    .advance_i   ((block_q.state == StCheck && word_valid) || data_fire),
    .check_i     (block_q.state == StCheck),
    .multi_i     (block_q.multi),
    .crc16_i     (block_q.crc16),
    .word_i      (word),
    .out_word_i  (out_data_o.data),
    .state_o     (shadow_crc)
  );

  assign tb_crc_mismatch = shadow_crc != stream_q.tb_crc;

  assign check_retry = block_q.ecc_uncorr || block_q.check_mismatch;

  // block sequence
  always_comb begin
    block_d = block_q;

    if (block_q.state == StCheck || block_q.state == StEmit) begin
      block_d.ecc_uncorr = block_q.ecc_uncorr || |extract_uncorrectable;
    end
    block_d.fifo_lost = fifo_lost;

    unique case (block_q.state)
      StIdle: begin
        if (cmd_start) begin
          block_d.state     = StCheck;
          block_d.job       = unload_cmd_i.job;
          block_d.cb        = unload_cmd_i.cb;
          block_d.last_cb   = unload_cmd_i.last_cb;
          block_d.multi     = unload_cmd_i.num_cb > CbWidth'(1);
          block_d.first     = unload_cmd_i.cb == '0;
          block_d.hd_buf    = unload_cmd_i.hd_buf;
          block_d.half      = unload_cmd_i.half;
          block_d.zc        = unload_cmd_i.zc;
          block_d.kprime    = unload_cmd_i.kprime;
          block_d.crc16     = unload_cmd_i.crc16;
          block_d.out_word  = unload_cmd_i.out_addr[AddrWidthMax-1:ByteShift];
          block_d.words     = '0;
          block_d.ecc_uncorr      = 1'b0;
          block_d.check_mismatch  = 1'b0;
          block_d.emit_retry      = 1'b0;
          block_d.self_check      = 1'b0;
          block_d.cb_crc_ok       = 1'b0;
        end
      end

      StCheck: begin
        if (block_aborting) begin
          block_d.state = StIdle;
        end else if (!extract_busy) begin
          block_d.state          = StVerdict;
          block_d.check_mismatch = block_crc_q != shadow_crc;
          block_d.cb_crc_ok      = block_crc_q == '0 && shadow_crc == '0 && !block_q.ecc_uncorr;
        end
      end

      StVerdict: begin
        if (block_aborting) begin
          block_d.state = StIdle;
        end else if (verdict_ready_i) begin
          block_d.state = StCommit;
        end
      end

      StCommit: begin
        if (block_aborting) begin
          block_d.state = StIdle;
        end else if (commit_accept) begin
          if (commit_i.discard) begin
            block_d.state = StIdle;
          end else if (check_retry) begin
            block_d.state = StDrain;
          end else begin
            block_d.state = StEmit;
            block_d.words = emit_words;
          end
        end
      end

      // an aborted block still sends every beat of its request
      StEmit: begin
        if (emit_end) begin
          if (block_aborting) begin
            block_d.state = StIdle;
          end else if ((emit_mismatch || tb_crc_mismatch || fifo_lost) && !block_q.ecc_uncorr) begin
            block_d.state      = StDone;
            block_d.emit_retry = 1'b1;
            block_d.self_check = !emit_mismatch || fifo_lost;
          end else begin
            block_d.state = StDrain;
          end
        end
      end

      StDrain: begin
        if (block_aborting) begin
          block_d.state = StIdle;
        end else if (!block_q.last_cb || jobs_q[block_q.job].pending == '0) begin
          block_d.state = StDone;
        end
      end

      StDone: begin
        if (block_aborting) begin
          block_d.state = StIdle;
        end else if (unload_done_ready_i) begin
          block_d.state = block_q.emit_retry ? StRedo : StIdle;
        end
      end

      StRedo: begin
        block_d.state           = block_aborting ? StIdle : StEmit;
        block_d.words           = emit_words;
        block_d.emit_retry      = 1'b0;
        block_d.self_check      = 1'b0;
      end

      default: block_d.state = StIdle;
    endcase
  end

  // stream checkpoint
  always_comb begin
    stream_d = stream_q;

    if (commit_accept && !commit_i.discard && emit_first) begin
      stream_d.word_addr     = block_q.out_word;
      stream_d.residue       = '0;
      stream_d.residue_count = '0;
      stream_d.tb_crc        = '0;
    end

    if (emit_start) begin
      stream_d.tb_crc_start = emit_first ? '0 : stream_q.tb_crc;
    end

    if (data_fire) begin
      stream_d.tb_crc = crc_next;
    end

    if (block_q.state == StEmit && block_d.emit_retry) begin
      stream_d.tb_crc = stream_q.tb_crc_start;
    end else if (block_q.state == StEmit && block_d.state != StEmit) begin
      stream_d.word_addr     = stream_q.word_addr + WordAddrWidth'(block_q.words);
      stream_d.residue       = extract_residue_out;
      stream_d.residue_count = extract_residue_count_out;
    end
  end

  // one request per emitted block
  always_comb begin
    request_d = request_q;
    if (emit_start) begin
      request_d.valid = emit_bytes != '0;
      request_d.addr  = mnc_addr_t'(emit_word_addr) << ByteShift;
      request_d.len   = emit_bytes;
      request_d.job   = block_q.job;
    end else if (req_fire) begin
      request_d.valid = 1'b0;
    end
  end

  // per-job write accounting
  always_comb begin
    jobs_d = jobs_q;
    for (int unsigned j = 0; j < 2; j++) begin
      if (abort_job_i[j]) begin
        jobs_d[j].aborting = 1'b1;
      end else if (jobs_q[j].aborting && job_idle[j]) begin
        jobs_d[j].aborting = 1'b0;
        jobs_d[j].wr_err   = 1'b0;
      end

      jobs_d[j].pending = jobs_q[j].pending + PendingWidth'(req_fire && request_q.job == 1'(j)) -
                          PendingWidth'(resp_fire && out_resp_i.job == 1'(j));

      if (resp_fire && out_resp_i.job == 1'(j) && out_resp_i.err) begin
        jobs_d[j].wr_err = 1'b1;
      end
    end

    if (unload_done_valid_o && unload_done_ready_i && block_q.last_cb && !block_q.emit_retry) begin
      jobs_d[block_q.job].wr_err = 1'b0;
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < 2; j++) begin
      job_idle[j] = !(block_q.state != StIdle && block_q.job == 1'(j)) &&
                    jobs_q[j].pending == '0 && !(request_q.valid && request_q.job == 1'(j));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_job_o <= '0;
    end else begin
      idle_job_o <= job_idle;
    end
  end

  // results to job control
  assign verdict_valid_o = block_q.state == StVerdict && !block_aborting;

  always_comb begin
    verdict_o           = '0;
    verdict_o.job       = block_q.job;
    verdict_o.cb        = block_q.cb;
    verdict_o.hd_buf    = block_q.hd_buf;
    verdict_o.half      = block_q.half;
    verdict_o.cb_crc_ok = block_q.cb_crc_ok;
    verdict_o.status    = StageOk;
    verdict_o.kind      = FaultNone;
    if (block_q.ecc_uncorr) begin
      verdict_o.status    = StageRetry;
      verdict_o.kind      = FaultEccUncorr;
      verdict_o.cb_crc_ok = 1'b0;
    end else if (block_q.check_mismatch) begin
      verdict_o.status    = StageRetry;
      verdict_o.kind      = FaultSelfCheck;
      verdict_o.cb_crc_ok = 1'b0;
    end
  end

  assign unload_done_valid_o = block_q.state == StDone && !block_aborting;

  always_comb begin
    unload_done_o           = '0;
    unload_done_o.job       = block_q.job;
    unload_done_o.cb        = block_q.cb;
    unload_done_o.hd_buf    = block_q.hd_buf;
    unload_done_o.half      = block_q.half;
    unload_done_o.job_last  = block_q.last_cb && !block_q.emit_retry;
    unload_done_o.tb_crc_ok = block_q.last_cb && stream_q.tb_crc == '0 && !check_retry &&
                              !block_q.emit_retry;
    unload_done_o.status    = StageOk;
    unload_done_o.kind      = FaultNone;
    if (block_q.ecc_uncorr) begin
      unload_done_o.status = StageFatal;
      unload_done_o.kind   = FaultEccUncorr;
    end else if (block_q.check_mismatch) begin
      unload_done_o.status = StageFatal;
      unload_done_o.kind   = FaultSelfCheck;
    end else if (block_q.emit_retry) begin
      unload_done_o.status = StageRetry;
      unload_done_o.kind   = block_q.self_check ? FaultSelfCheck : FaultParity;
    end else if (jobs_q[block_q.job].wr_err) begin
      unload_done_o.status = StageFatal;
      unload_done_o.kind   = FaultSlvErr;
    end
  end

  // memory and voting events, several in one cycle go in the more_ counts
  always_comb begin
    corrected_count = 4'(extract_corrected[0]) + 4'(extract_corrected[1]);
    for (int unsigned i = 0; i < $bits(tmr_mismatch); i++) begin
      corrected_count = corrected_count + 4'(tmr_mismatch[i]);
    end
    uncorrectable_count = 2'(extract_uncorrectable[0]) + 2'(extract_uncorrectable[1]);
  end

  always_comb begin
    err_d               = '0;
    err_d.job           = block_q.job;
    err_d.valid         = corrected_count != '0 || uncorrectable_count != '0;
    err_d.corrected     = corrected_count != '0;
    err_d.uncorrectable = uncorrectable_count != '0;
    if (corrected_count > 4'd3) begin
      err_d.more_corrected = ErrCountWidth'(3);
    end else if (corrected_count != '0) begin
      err_d.more_corrected = ErrCountWidth'(corrected_count - 1'b1);
    end
    if (uncorrectable_count == 2'd2) begin
      err_d.more_uncorrectable = ErrCountWidth'(1);
    end
    if (uncorrectable_count != '0) begin
      err_d.kind = FaultEccUncorr;
    end else if (extract_corrected == '0) begin
      err_d.kind = FaultTmr;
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
  a_cmd_stable: assert property (@(posedge clk_i) disable iff (!rst_ni || |abort_job_i)
    unload_cmd_valid_i && !unload_cmd_ready_o |=> unload_cmd_valid_i && $stable(unload_cmd_i));
  a_commit_stable: assert property (@(posedge clk_i) disable iff (!rst_ni || |abort_job_i)
    commit_valid_i && !commit_ready_o |=> commit_valid_i && $stable(commit_i));
  a_verdict_stable: assert property (@(posedge clk_i) disable iff (!rst_ni || block_aborting)
    verdict_valid_o && !verdict_ready_i |=> verdict_valid_o && $stable(verdict_o));
  a_done_stable: assert property (@(posedge clk_i) disable iff (!rst_ni || block_aborting)
    unload_done_valid_o && !unload_done_ready_i |=> unload_done_valid_o && $stable(unload_done_o));
  a_req_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_req_valid_o && !out_req_ready_i |=> out_req_valid_o && $stable(out_req_o));
  a_req_aligned: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_req_valid_o |-> out_req_o.addr[ByteShift-1:0] == '0);
  a_out_addr_aligned: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_start && unload_cmd_i.cb == '0 |-> unload_cmd_i.out_addr[ByteShift-1:0] == '0);
  a_retry_discarded: assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_accept && check_retry |-> commit_i.discard);
  a_commit_block: assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_accept |-> commit_i.cb == block_q.cb);
  a_multi_kprime: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_start && unload_cmd_i.num_cb > CbWidth'(1) |-> unload_cmd_i.kprime > KWidth'(CbCrcBits));
  a_no_pending_underflow: assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_fire |-> jobs_q[out_resp_i.job].pending != '0);
  a_words_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_fire |-> words_sent_q < block_q.words);
  a_no_write_to_held_buf: assert property (@(posedge clk_i) disable iff (!rst_ni)
    hd_valid_i && (block_q.state inside {StCheck, StVerdict, StCommit, StEmit, StRedo} ||
                   block_q.state == StDone && block_q.emit_retry) |->
      hd_ctl_i.buf_sel != block_q.hd_buf);
  a_last_beat: assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_q.state == StEmit && block_d.state != StEmit |-> words_sent_q == block_q.words);

  // output stream held by the dma in the emit pass, by what the beat comes from
  c_request_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
    out_req_valid_o && !out_req_ready_i);
  c_word_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
    out_data_valid_o && !out_data_ready_i && !pad_beat && fifo_count == 2'd1);
  c_word_held_full: cover property (@(posedge clk_i) disable iff (!rst_ni)
    out_data_valid_o && !out_data_ready_i && !pad_beat && fifo_count == 2'd2);
  c_filler_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
    out_data_valid_o && !out_data_ready_i && pad_beat);
`endif
// verilog_format: on

endmodule
