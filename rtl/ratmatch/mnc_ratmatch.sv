module mnc_ratmatch
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgCodec,
  parameter type cmd_t = mnc_blk_cmd_t,
  parameter type done_t = mnc_unload_done_t,
  parameter type col_t = mnc_col_t,
  parameter type dma_req_t = mnc_dma_req_t,
  parameter type dma_wdata_t = mnc_dma_wdata_t,
  parameter type dma_wresp_t = mnc_dma_wresp_t,
  localparam int unsigned ZMax = Cfg.ZMax
) (
  input  logic            clk_i,
  input  logic            rst_ni,

  // block commands from job control
  input  logic            cmd_valid_i,
  output logic            cmd_ready_o,
  // verilator lint_off UNUSEDSIGNAL
  // the command is shared by every stage, and this one reads only a few fields
  input  cmd_t            cmd_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic            done_valid_o,
  input  logic            done_ready_i,
  output done_t           done_o,

  // checked codeword columns from the encoder
  input  logic            cw_valid_i,
  output logic            cw_ready_o,
  input  col_t            cw_col_i,
  input  logic [ZMax-1:0] cw_bits_i,

  // dma write client
  output logic            out_req_valid_o,
  input  logic            out_req_ready_i,
  output dma_req_t        out_req_o,
  output logic            out_data_valid_o,
  input  logic            out_data_ready_i,
  output dma_wdata_t      out_data_o,
  input  logic            out_resp_valid_i,
  output logic            out_resp_ready_o,
  // verilator lint_off UNUSEDSIGNAL
  // one request is outstanding at a time, so the response's job is known
  input  dma_wresp_t      out_resp_i,
  // verilator lint_on UNUSEDSIGNAL

  input  logic [1:0]      abort_job_i,
  output logic [1:0]      idle_job_o,
  output mnc_err_t        err_o
);

  localparam int unsigned WordWidth = 128;
  localparam int unsigned WordCheck = secded_check_width(WordWidth);
  localparam int unsigned RamWidth = WordWidth + WordCheck;
  localparam int unsigned WordsMax = ((ColsBg1 - 2) * ZMax + WordWidth - 1) / WordWidth;
  localparam int unsigned BankDepth = WordsMax / 2 + 1;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned WordAddrWidth = BankAddrWidth + 1;
  localparam int unsigned ResidueWidth = $clog2(WordWidth);
  localparam int unsigned TotalWidth = EWidth + 1;
  localparam int unsigned AddrSplit = 20;
  localparam int unsigned BeatShift = $clog2(WordWidth / 8);

  typedef enum logic [3:0] {
    RmIdle,
    RmFill,
    RmRefill,
    RmDivQ,
    RmDivR,
    RmRequest,
    RmRun,
    RmResp,
    RmDone,
    RmHeld
  } rm_state_e;

  // block parameters, voted
  typedef struct packed {
    logic                job;
    logic [CbWidth-1:0]  cb;
    logic                last_cb;
    logic                bg;
    logic [ZcWidth-1:0]  zc;
    logic [KWidth-1:0]   kprime;
    logic [KWidth-1:0]   filler;
    logic [EWidth-1:0]   e;
    logic [NcbWidth-1:0] ncb;
    logic [NcbWidth-1:0] k0;
    logic [3:0]          qm;
    mnc_addr_t           out_addr;
  } block_t;

  // stream state at the start of the next block of the job
  typedef struct packed {
    logic [LenWidth-1:0]     beat;
    logic [ResidueWidth-1:0] residue_count;
    logic [WordWidth-1:0]    residue_bits;
  } stream_t;

  // block sequencing, voted
  typedef struct packed {
    rm_state_e           state;
    logic                div_started;
    logic [EWidth-1:0]   per_stream;
    logic [NcbWidth-1:0] step;
    logic [NcbWidth-1:0] length;
    logic [LenWidth-1:0] beats_left;
    logic                req_needed;
    logic                req_sent;
    logic                run_started;
    logic                lost;
    logic                fill_lost;
    logic                last_taken;
    logic                upset;
    logic                resp_err;
    logic                pack_done;
    logic                resp_seen;
    logic [1:0]          refill_wait;
  } ctrl_t;

  // k0 in packed order, the block's output size and the low half of its write address,
  // recomputed every cycle
  typedef struct packed {
    logic [NcbWidth-1:0]   info_end;
    logic [NcbWidth-1:0]   k0_over;
    logic                  k0_wrap;
    logic [NcbWidth-1:0]   k0_packed;
    logic [TotalWidth-1:0] total_bits;
    logic                  addr_carry;
    logic [AddrSplit-1:0]  addr_low;
  } geometry_t;

  // packer state at the end of the block
  typedef struct packed {
    logic [ResidueWidth-1:0] count;
    logic [WordWidth-1:0]    bits;
  } end_t;

  typedef struct packed {
    logic [1:0] abort_job;
    logic       awake;
  } inputs_t;

  block_t    block_d;
  block_t    block;
  logic      block_en;
  logic      block_mismatch;
  stream_t        saved_d;
  stream_t  [1:0] saved;
  logic     [1:0] saved_en;
  logic     [1:0] saved_mismatch;
  inputs_t   inputs_d;
  inputs_t   inputs;
  logic      inputs_mismatch;
  logic [1:0] abort_q;
  logic       awake_q;

  mnc_tmr_reg #(
    .T(block_t)
  ) u_block (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (block_en),
    .d_i       (block_d),
    .q_o       (block),
    .mismatch_o(block_mismatch)
  );

  // one saved state per job, as blocks of the two jobs may alternate
  for (genvar j = 0; j < 2; j++) begin : g_saved
    mnc_tmr_reg #(
      .T(stream_t)
    ) u_saved (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (saved_en[j]),
      .d_i       (saved_d),
      .q_o       (saved[j]),
      .mismatch_o(saved_mismatch[j])
    );
  end

  always_comb begin
    block_d          = '0;
    block_d.job      = cmd_i.job;
    block_d.cb       = cmd_i.cb;
    block_d.last_cb  = cmd_i.last_cb;
    block_d.bg       = cmd_i.bg;
    block_d.zc       = cmd_i.zc;
    block_d.kprime   = cmd_i.kprime;
    block_d.filler   = cmd_i.filler;
    block_d.e        = cmd_i.e;
    block_d.ncb      = cmd_i.ncb;
    block_d.k0       = cmd_i.k0;
    block_d.qm       = cmd_i.qm;
    block_d.out_addr = cmd_i.out_addr;
  end

  // inputs are refused in reset and in the first cycle after it
  assign inputs_d.abort_job = abort_job_i;
  assign inputs_d.awake = 1'b1;

  mnc_tmr_reg #(
    .T(inputs_t)
  ) u_inputs (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (inputs_d),
    .q_o       (inputs),
    .mismatch_o(inputs_mismatch)
  );

  assign abort_q = inputs.abort_job;
  assign awake_q = inputs.awake;

  // sequencing registers
  ctrl_t     ctrl_d;
  ctrl_t     ctrl;
  logic      ctrl_mismatch;
  rm_state_e state_q;
  logic      div_started_q;
  logic [EWidth-1:0]   per_stream_q;
  logic [NcbWidth-1:0] step_q;
  logic [NcbWidth-1:0] length_q;
  logic [LenWidth-1:0] beats_left_q;
  logic      req_needed_q;
  logic      req_sent_q;
  logic      run_started_q;
  logic      lost_q;
  logic      fill_lost_q;
  logic      last_taken_q;
  logic      upset_q;
  logic      resp_err_q;
  logic      packed_q;
  logic      resp_seen_q;
  logic [1:0] refill_wait_q;

  // RmIdle is encoded as zero, so the reset value is all zeros
  mnc_tmr_reg #(
    .T(ctrl_t)
  ) u_ctrl (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (ctrl_d),
    .q_o       (ctrl),
    .mismatch_o(ctrl_mismatch)
  );

  assign state_q       = ctrl.state;
  assign div_started_q = ctrl.div_started;
  assign per_stream_q  = ctrl.per_stream;
  assign step_q        = ctrl.step;
  assign length_q      = ctrl.length;
  assign beats_left_q  = ctrl.beats_left;
  assign req_needed_q  = ctrl.req_needed;
  assign req_sent_q    = ctrl.req_sent;
  assign run_started_q = ctrl.run_started;
  assign lost_q        = ctrl.lost;
  assign fill_lost_q   = ctrl.fill_lost;
  assign last_taken_q  = ctrl.last_taken;
  assign upset_q       = ctrl.upset;
  assign resp_err_q    = ctrl.resp_err;
  assign packed_q      = ctrl.pack_done;
  assign resp_seen_q   = ctrl.resp_seen;
  assign refill_wait_q = ctrl.refill_wait;

  // command intake, a held block whose write failed is sent again without a new fill
  logic cmd_fire;
  logic cmd_drop;
  logic cmd_repeat;
  logic block_drop;

  assign cmd_drop    = abort_q[cmd_i.job];
  assign cmd_repeat  = state_q == RmHeld && block.job == cmd_i.job && block.cb == cmd_i.cb;
  assign cmd_ready_o = cmd_valid_i && awake_q && (cmd_drop || state_q == RmIdle || state_q == RmHeld);
  assign cmd_fire    = cmd_valid_i && cmd_ready_o;
  assign block_en    = cmd_fire && !cmd_drop;
  assign block_drop  = abort_q[block.job];

  // geometry of the packed buffer, k0 less the fillers before it in three registered steps
  // because the read-out starts many cycles after the command is taken
  geometry_t           geometry_d;
  geometry_t           geometry;
  logic                geometry_mismatch;
  logic [NcbWidth-1:0] info_end;
  logic [NcbWidth-1:0] two_zc;
  logic [NcbWidth-1:0] k0_packed_q;
  stream_t             start_state;
  mnc_addr_t           start_addr;

  assign start_addr = mnc_addr_t'(start_state.beat) << BeatShift;
  assign two_zc     = NcbWidth'(block.zc) << 1;
  assign info_end   = (NcbWidth'(block.kprime) > two_zc) ? NcbWidth'(block.kprime) - two_zc : '0;

  always_comb begin
    geometry_d.info_end   = info_end;
    geometry_d.k0_over    = (block.k0 > geometry.info_end) ? block.k0 - geometry.info_end : '0;
    // a k0 among fillers that reach Ncb starts at packed position 0
    geometry_d.k0_wrap    = block.k0 >= geometry.info_end &&
        (NcbWidth + 1)'(geometry.info_end) + (NcbWidth + 1)'(block.filler) >= (NcbWidth + 1)'(block.ncb);
    if (geometry.k0_wrap && geometry.k0_over < NcbWidth'(block.filler)) begin
      geometry_d.k0_packed = '0;
    end else begin
      geometry_d.k0_packed = block.k0 - ((geometry.k0_over < NcbWidth'(block.filler)) ?
          geometry.k0_over : NcbWidth'(block.filler));
    end
    geometry_d.total_bits = TotalWidth'(start_state.residue_count) + TotalWidth'(block.e);
    {geometry_d.addr_carry, geometry_d.addr_low} = (AddrSplit + 1)'(block.out_addr[AddrSplit-1:0]) +
        (AddrSplit + 1)'(start_addr[AddrSplit-1:0]);
  end

  mnc_tmr_reg #(
    .T(geometry_t)
  ) u_geometry (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (geometry_d),
    .q_o       (geometry),
    .mismatch_o(geometry_mismatch)
  );

  assign k0_packed_q = geometry.k0_packed;

  // fill, run twice in step and compared
  logic                           fill_enable;
  logic                           col_match;
  logic [1:0]                     fill_cw_ready;
  logic [1:0]                     fill_wr_en;
  logic [1:0][WordAddrWidth-1:0]  fill_wr_word;
  logic [1:0][WordWidth-1:0]      fill_wr_data;
  logic [1:0]                     filled;
  logic [1:0]                     fill_bad;
  logic [1:0][NcbWidth-1:0]       length;
  logic                           fill_differ;
  logic                           fill_feed;
  logic                           last_fire;

  // Once the copies disagree, the rest of the delivery is taken and dropped up to its last
  // column, so that no column of it is left waiting for the delivery that replaces it.
  assign fill_enable = state_q == RmFill;
  assign col_match   = cw_col_i.job == block.job && cw_col_i.cb == block.cb;
  assign fill_feed   = fill_enable && col_match && !fill_lost_q;
  assign cw_ready_o  = cw_valid_i && awake_q &&
      (fill_feed ? fill_cw_ready[0] : ((fill_enable && col_match) || abort_q[cw_col_i.job]));
  assign last_fire   = fill_enable && col_match && cw_valid_i && cw_ready_o && cw_col_i.last;

  for (genvar c = 0; c < 2; c++) begin : g_fill
    mnc_ratmatch_fill #(
      .Cfg          (Cfg),
      .col_t        (col_t),
      .WordAddrWidth(WordAddrWidth)
    ) u_fill (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (fill_enable),
      .bg_i      (block.bg),
      .zc_i      (block.zc),
      .info_end_i(info_end),
      .ncb_i     (block.ncb),
      .cw_valid_i(cw_valid_i && fill_feed),
      .cw_ready_o(fill_cw_ready[c]),
      .cw_col_i  (cw_col_i),
      .cw_bits_i (cw_bits_i),
      .wr_en_o   (fill_wr_en[c]),
      .wr_word_o (fill_wr_word[c]),
      .wr_data_o (fill_wr_data[c]),
      .filled_o  (filled[c]),
      .bad_o     (fill_bad[c]),
      .length_o  (length[c])
    );
  end

  assign fill_differ = fill_cw_ready[0] != fill_cw_ready[1] || fill_wr_en[0] != fill_wr_en[1] ||
      fill_wr_word[0] != fill_wr_word[1] || fill_wr_data[0] != fill_wr_data[1] ||
      filled[0] != filled[1] || fill_bad[0] != fill_bad[1] || length[0] != length[1];

  // divisions, E / Qm and then that modulo the buffer length, run twice and compared
  logic                      div_start;
  logic [EWidth-1:0]         div_num;
  logic [NcbWidth-1:0]       div_den;
  logic [1:0]                div_busy_pair;
  logic [1:0][EWidth-1:0]    div_quo;
  logic [1:0][NcbWidth-1:0]  div_rem;
  logic                      div_busy;
  logic                      div_differ;

  // a division left running by an aborted block ends before the next one starts
  assign div_busy  = div_busy_pair != '0;
  assign div_start = (state_q == RmDivQ || state_q == RmDivR) && !div_started_q && !div_busy;
  assign div_num   = (state_q == RmDivQ) ? block.e : per_stream_q;
  assign div_den   = (state_q == RmDivQ) ? NcbWidth'(block.qm) : length_q;

  for (genvar c = 0; c < 2; c++) begin : g_div
    mnc_ratmatch_div #(
      .NumWidth(EWidth),
      .DenWidth(NcbWidth)
    ) u_div (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(div_start),
      .num_i  (div_num),
      .den_i  (div_den),
      .busy_o (div_busy_pair[c]),
      .quo_o  (div_quo[c]),
      .rem_o  (div_rem[c])
    );
  end

  assign div_differ = div_busy_pair[0] != div_busy_pair[1] || div_quo[0] != div_quo[1] ||
      div_rem[0] != div_rem[1];

  // block output size, counted from the saved residue, which is registered during the first
  // division because its select and the address sum behind it are long
  stream_t               start_state_d;
  logic                  start_mismatch;
  logic [TotalWidth-1:0] total_bits;
  logic [LenWidth-1:0]   beats;
  logic [LenWidth-1:0]   bytes;

  always_comb begin
    start_state_d = saved[block.job];
    if (block.cb == '0) begin
      start_state_d = '0;
    end
  end

  mnc_tmr_reg #(
    .T(stream_t)
  ) u_start (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (state_q == RmDivQ),
    .d_i       (start_state_d),
    .q_o       (start_state),
    .mismatch_o(start_mismatch)
  );

  assign total_bits = geometry.total_bits;

  always_comb begin
    if (block.last_cb) begin
      beats = LenWidth'((total_bits + TotalWidth'(WordWidth - 1)) >> $clog2(WordWidth));
      bytes = LenWidth'((total_bits + TotalWidth'(7)) >> 3);
    end else begin
      beats = LenWidth'(total_bits >> $clog2(WordWidth));
      bytes = beats << $clog2(WordWidth / 8);
    end
  end

  // read and pack
  logic                          read_start;
  logic                          stream_idle;
  logic                          rd_en;
  logic [1:0][BankAddrWidth-1:0] rd_addr;
  logic [1:0][RamWidth-1:0]      rd_data;
  logic                          rd_corrected;
  logic                          rd_uncorrectable;
  logic                          rd_lost;
  logic                          pack_finish;
  logic [ResidueWidth-1:0]       end_count;
  logic [WordWidth-1:0]          end_bits;
  logic                          beat_valid;
  logic                          beat_ready;
  dma_wdata_t                    beat;
  logic                          stream_differ;

  assign read_start = state_q == RmRun && !run_started_q;

  mnc_ratmatch_stream #(
    .dma_wdata_t  (dma_wdata_t),
    .BankAddrWidth(BankAddrWidth)
  ) u_stream (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (read_start),
    .qm_i           (block.qm),
    .length_i       (length_q),
    .first_pos_i    (k0_packed_q),
    .step_i         (step_q),
    .per_stream_i   (per_stream_q),
    .last_cb_i      (block.last_cb),
    .beats_i        (beats),
    .residue_count_i(start_state.residue_count),
    .residue_bits_i (start_state.residue_bits),
    .idle_o         (stream_idle),
    .finish_o       (pack_finish),
    .residue_count_o(end_count),
    .residue_bits_o (end_bits),
    .rd_en_o        (rd_en),
    .rd_addr_o      (rd_addr),
    .rd_data_i      (rd_data),
    .corrected_o    (rd_corrected),
    .uncorrectable_o(rd_uncorrectable),
    .lost_o         (rd_lost),
    .out_valid_o    (beat_valid),
    .out_ready_i    (beat_ready),
    .out_o          (beat),
    .differ_o       (stream_differ)
  );

  // buffer banks, even words in bank 0
  logic [WordCheck-1:0] wr_check;

  mnc_secded_enc #(
    .DataWidth(WordWidth)
  ) u_wr_ecc (
    .data_i (fill_wr_data[0]),
    .check_o(wr_check)
  );

  for (genvar b = 0; b < 2; b++) begin : g_bank
    mnc_ram_1r1w #(
      .Width(RamWidth),
      .Depth(BankDepth)
    ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (fill_wr_en[0] && fill_wr_word[0][0] == 1'(b)),
      .wr_addr_i(BankAddrWidth'(fill_wr_word[0] >> 1)),
      .wr_data_i({wr_check, fill_wr_data[0]}),
      .wr_mask_i(1'b1),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr[b]),
      .rd_data_o(rd_data[b])
    );
  end

  // write data, counted by the voted beat count, and zeros in place of the packer's beats
  // once a pair disagrees, because an accepted request must get all its beats
  logic data_window;
  logic data_fire;

  assign data_window      = ((state_q == RmRun && run_started_q) || state_q == RmResp) &&
      beats_left_q != '0;
  assign out_data_valid_o = data_window && (upset_q || beat_valid);
  assign beat_ready       = out_data_ready_i && data_window && !upset_q;
  assign data_fire        = out_data_valid_o && out_data_ready_i;

  always_comb begin
    out_data_o      = beat;
    out_data_o.last = beats_left_q == LenWidth'(1);
    if (upset_q) begin
      out_data_o.data = '0;
    end
  end

  // block sequencing
  logic resp_fire;
  logic stream_window;

  assign out_req_valid_o  = state_q == RmRequest && req_needed_q && !req_sent_q;
  assign out_resp_ready_o = 1'b1;
  assign resp_fire        = out_resp_valid_i && out_resp_ready_o;
  assign stream_window    = (state_q == RmRun && run_started_q) || state_q == RmResp;

  // The request is registered when the divisions end. Its address is summed in two halves,
  // the low one with the geometry a cycle ahead, to keep the carry short.
  dma_req_t req_d;
  dma_req_t req_q;
  logic     req_mismatch;

  always_comb begin
    req_d      = '0;
    req_d.addr = {block.out_addr[$bits(mnc_addr_t)-1:AddrSplit] +
                  start_addr[$bits(mnc_addr_t)-1:AddrSplit] +
                  ($bits(mnc_addr_t) - AddrSplit)'(geometry.addr_carry), geometry.addr_low};
    req_d.len  = bytes;
    req_d.job  = block.job;
  end

  mnc_tmr_reg #(
    .T(dma_req_t)
  ) u_req (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (state_q == RmDivR),
    .d_i       (req_d),
    .q_o       (req_q),
    .mismatch_o(req_mismatch)
  );

  assign out_req_o = req_q;

  always_comb begin
    ctrl_d = ctrl;
    if (rd_lost) begin
      ctrl_d.lost = 1'b1;
    end
    if (fill_enable && fill_differ) begin
      ctrl_d.fill_lost = 1'b1;
    end
    if (last_fire) begin
      ctrl_d.last_taken = 1'b1;
    end
    // a pair is compared from its own start on, which clears an earlier disagreement
    if (((state_q == RmDivQ || state_q == RmDivR) && div_started_q && div_differ) ||
        (stream_window && stream_differ)) begin
      ctrl_d.upset = 1'b1;
    end
    if (pack_finish) begin
      ctrl_d.pack_done = 1'b1;
    end
    if (out_req_valid_o && out_req_ready_i) begin
      ctrl_d.req_sent = 1'b1;
    end
    if (data_fire) begin
      ctrl_d.beats_left = beats_left_q - LenWidth'(1);
    end
    if (resp_fire) begin
      ctrl_d.resp_seen = 1'b1;
      if (out_resp_i.err) begin
        ctrl_d.resp_err = 1'b1;
      end
    end
    case (state_q)
      RmIdle, RmHeld: begin
        if (block_en) begin
          ctrl_d.state       = cmd_repeat ? RmDivQ : RmRefill;
          ctrl_d.refill_wait = '0;
          ctrl_d.lost        = 1'b0;
          ctrl_d.fill_lost   = 1'b0;
          ctrl_d.last_taken  = 1'b0;
          ctrl_d.upset       = 1'b0;
        end else if (state_q == RmHeld && block_drop) begin
          ctrl_d.state = RmIdle;
        end
        ctrl_d.div_started = 1'b0;
      end
      RmFill: begin
        // A lost fill ends without a write, and the block is delivered again. A copy that
        // claims the end in the cycle of the disagreement is not believed.
        if (block_drop) begin
          ctrl_d.state = RmIdle;
        end else if (fill_lost_q) begin
          if (last_taken_q) begin
            ctrl_d.state = RmDone;
          end
        end else if (filled[0] && !fill_differ) begin
          ctrl_d.state       = fill_bad[0] ? RmRefill : RmDivQ;
          ctrl_d.refill_wait = '0;
          ctrl_d.length      = length[0];
        end
      end
      RmRefill: begin
        // the fill loads the block geometry in three steps while the wait lasts
        ctrl_d.refill_wait = refill_wait_q + 2'd1;
        ctrl_d.last_taken  = 1'b0;
        if (refill_wait_q == 2'd2) begin
          ctrl_d.state = RmFill;
        end
      end
      RmDivQ: begin
        ctrl_d.div_started = div_started_q || div_start;
        if (block_drop) begin
          ctrl_d.state = RmIdle;
        end else if (div_started_q && !div_busy) begin
          ctrl_d.per_stream  = div_quo[0];
          ctrl_d.div_started = 1'b0;
          ctrl_d.state       = RmDivR;
        end
      end
      RmDivR: begin
        ctrl_d.div_started = div_started_q || div_start;
        if (block_drop) begin
          ctrl_d.state = RmIdle;
        end else if (div_started_q && !div_busy) begin
          ctrl_d.step        = div_rem[0];
          ctrl_d.div_started = 1'b0;
          ctrl_d.req_needed  = beats != '0;
          ctrl_d.beats_left  = beats;
          ctrl_d.req_sent    = 1'b0;
          ctrl_d.state       = RmRequest;
        end
      end
      RmRequest: begin
        if (!req_needed_q || req_sent_q || out_req_ready_i) begin
          ctrl_d.state       = RmRun;
          ctrl_d.run_started = 1'b0;
          ctrl_d.lost        = 1'b0;
          ctrl_d.resp_err    = 1'b0;
          ctrl_d.resp_seen   = 1'b0;
          ctrl_d.pack_done   = 1'b0;
        end
      end
      RmRun: begin
        ctrl_d.run_started = 1'b1;
        // once the pairs disagree the unit waits only for its own beat count
        if (run_started_q && (upset_q ? beats_left_q == '0 :
            packed_q && stream_idle)) begin
          ctrl_d.state = req_needed_q ? RmResp : RmDone;
        end
      end
      RmResp: begin
        if (resp_fire || resp_seen_q) begin
          ctrl_d.state = RmDone;
        end
      end
      RmDone: begin
        if (block_drop) begin
          ctrl_d.state = RmIdle;
        end else if (done_ready_i) begin
          ctrl_d.state = ((resp_err_q || upset_q) && !lost_q && !fill_lost_q) ? RmHeld : RmIdle;
        end
      end
      default: begin
        ctrl_d.state = RmIdle;
      end
    endcase
  end

  // done record and the saved stream state of a block that is written
  end_t end_d;
  end_t end_q;
  logic end_mismatch;

  assign end_d.count = end_count;
  assign end_d.bits  = end_bits;

  mnc_tmr_reg #(
    .T(end_t)
  ) u_end (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (pack_finish),
    .d_i       (end_d),
    .q_o       (end_q),
    .mismatch_o(end_mismatch)
  );

  assign done_valid_o = state_q == RmDone && !block_drop;

  always_comb begin
    done_o          = '0;
    done_o.job      = block.job;
    done_o.cb       = block.cb;
    done_o.job_last = block.last_cb;
    done_o.status   = StageOk;
    done_o.kind     = FaultNone;
    if (lost_q) begin
      done_o.status = StageFatal;
      done_o.kind   = FaultEccUncorr;
    end else if (fill_lost_q) begin
      done_o.status = StageFatal;
      done_o.kind   = FaultSelfCheck;
    end else if (upset_q) begin
      done_o.status = StageRetry;
      done_o.kind   = FaultSelfCheck;
    end else if (resp_err_q) begin
      done_o.status = StageRetry;
      done_o.kind   = FaultSlvErr;
    end
  end

  always_comb begin
    saved_en = '0;
    saved_en[block.job] = done_valid_o && done_ready_i && done_o.status == StageOk;
  end

  always_comb begin
    saved_d               = '0;
    saved_d.beat          = start_state.beat + beats;
    saved_d.residue_count = block.last_cb ? '0 : end_q.count;
    saved_d.residue_bits  = block.last_cb ? '0 : end_q.bits;
  end

  // error events, one record a cycle; a pair that disagrees is reported once as it starts
  logic [2:0] differ_d;
  logic [2:0] differ_q;
  logic [2:0] differ_new;
  logic [3:0] corrected_events;
  logic [3:0] uncorrectable_events;
  mnc_err_t   err_d;
  logic       vote_mismatch;
  logic [1:0] idle_d;
  logic [1:0] idle_q;
  logic       idle_mismatch;

  assign differ_d   = {stream_differ, div_differ, fill_differ};
  assign differ_new = differ_d & ~differ_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      differ_q <= '0;
    end else begin
      differ_q <= differ_d;
    end
  end

  assign vote_mismatch = block_mismatch || saved_mismatch != '0 || inputs_mismatch ||
      ctrl_mismatch || geometry_mismatch || start_mismatch || req_mismatch || end_mismatch ||
      idle_mismatch;

  always_comb begin
    corrected_events = 4'(rd_corrected) + 4'(block_mismatch) + 4'(saved_mismatch[0]) +
        4'(saved_mismatch[1]) + 4'(inputs_mismatch) + 4'(ctrl_mismatch) +
        4'(geometry_mismatch) + 4'(start_mismatch) + 4'(req_mismatch) + 4'(end_mismatch) +
        4'(idle_mismatch);
    uncorrectable_events = 4'(rd_uncorrectable) + 4'(differ_new[0]) + 4'(differ_new[1]) +
        4'(differ_new[2]);
  end

  function automatic logic [ErrCountWidth-1:0] more_of(logic [3:0] events);
    logic [3:0] more;
    more = (events > 4'd1) ? events - 4'd1 : '0;
    return (more > 4'((1 << ErrCountWidth) - 1)) ? '1 : ErrCountWidth'(more);
  endfunction

  always_comb begin
    err_d                    = '0;
    err_d.valid              = corrected_events != '0 || uncorrectable_events != '0;
    err_d.job                = block.job;
    err_d.corrected          = corrected_events != '0;
    err_d.uncorrectable      = uncorrectable_events != '0;
    err_d.more_corrected     = more_of(corrected_events);
    err_d.more_uncorrectable = more_of(uncorrectable_events);
    err_d.kind               = rd_uncorrectable ? FaultEccUncorr :
        (differ_new != '0) ? FaultSelfCheck :
        (vote_mismatch && !rd_corrected) ? FaultTmr : FaultNone;
  end

  mnc_err_reg u_err_reg (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (err_d),
    .q_o   (err_o)
  );

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      idle_d[j] = state_q == RmIdle || block.job != 1'(j);
    end
  end

  mnc_tmr_reg #(
    .T         (logic [1:0]),
    .ResetValue(2'b11)
  ) u_idle (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (idle_d),
    .q_o       (idle_q),
    .mismatch_o(idle_mismatch)
  );

  assign idle_job_o = idle_q;

`ifndef SYNTHESIS
  a_done_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && !done_ready_i && !abort_q[done_o.job] |=> done_valid_o && $stable(done_o));
  a_req_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_req_valid_o && !out_req_ready_i |=> out_req_valid_o && $stable(out_req_o));
  a_req_addr: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_req_valid_o |-> out_req_o.addr == block.out_addr + start_addr);
  a_req_aligned: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_req_valid_o |-> out_req_o.addr[3:0] == '0);
  a_resp_expected: assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_fire |-> state_q inside {RmRun, RmResp} && req_sent_q && !resp_seen_q);
  a_col_of_block: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cw_valid_i && fill_enable && !abort_q[cw_col_i.job] |-> col_match);
  a_fill_fits: assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_wr_en[0] && !fill_lost_q |-> fill_wr_word[0] < WordAddrWidth'(WordsMax + 1));
  a_qm_divides_e: assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == RmDivR && div_start && !upset_q |->
      32'(per_stream_q) * 32'(block.qm) == 32'(block.e));
  a_beats_match: assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid && data_window && !upset_q |-> beat.last == out_data_o.last);
  a_no_beat_outside: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_data_valid_o |-> req_needed_q && req_sent_q);

  // write data held by the dma, the beats being packed or zeros after a copy mismatch
  c_beat_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
    out_data_valid_o && !out_data_ready_i && !upset_q);
  c_zero_beat_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
    out_data_valid_o && !out_data_ready_i && upset_q);
`endif

endmodule
