module mnc_crc_attach
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg         = MncCfgCodec,
  parameter type      cmd_t       = mnc_blk_cmd_t,
  parameter type      done_t      = mnc_load_done_t,
  parameter type      col_t       = mnc_col_t,
  parameter type      dma_req_t   = mnc_dma_req_t,
  parameter type      dma_rdata_t = mnc_dma_rdata_t,
  localparam int unsigned ZMax    = Cfg.ZMax
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic            cmd_valid_i,
  output logic            cmd_ready_o,
  // verilator lint_off UNUSEDSIGNAL
  // the command is shared by every stage, and this one reads only a few fields
  input  cmd_t            cmd_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic            done_valid_o,
  input  logic            done_ready_i,
  output done_t           done_o,
  output logic            rd_req_valid_o,
  input  logic            rd_req_ready_i,
  output dma_req_t        rd_req_o,
  input  logic            rd_data_valid_i,
  output logic            rd_data_ready_o,
  input  dma_rdata_t      rd_data_i,
  output logic            info_valid_o,
  input  logic            info_ready_i,
  output col_t            info_col_o,
  output logic [ZMax-1:0] info_bits_o,
  input  logic [1:0]      abort_job_i,
  output logic [1:0]      idle_job_o,
  output mnc_err_t        err_o
);

  localparam int unsigned WordWidth = AxiDataWidth;
  localparam int unsigned BeatWidth = WordWidth + secded_check_width(WordWidth);
  localparam int unsigned Depth = 68;
  localparam int unsigned BeatIndexWidth = $clog2(Depth + 1);
  localparam int unsigned BufAddrWidth = $clog2(Depth);
  localparam int unsigned WordShiftWidth = $clog2(WordWidth);
  localparam int unsigned PosWidth = KWidth + CbWidth;
  localparam int unsigned ByteWidth = PosWidth - 3;
  localparam int unsigned LenBits = KWidth - 2;
  localparam int unsigned CrcWidth = 24;
  localparam int unsigned SerialWidth = $clog2(CrcWidth + 1);
  localparam int unsigned NumTmr = 8;
  localparam int unsigned AddrSplit = 20;
  localparam int unsigned ParityGroups = 32;
  localparam int unsigned ParityGroupWidth = WordWidth / ParityGroups;

  typedef enum logic [3:0] {
    StIdle,
    StSetup1,
    StSetup2,
    StSetup3,
    StSetup4,
    StSetup5,
    StStart,
    StRun,
    StDone,
    StDrain
  } state_e;

  // block command, derived geometry and state
  typedef struct packed {
    state_e                  state;
    logic                    aborted;
    logic                    job;
    logic [CbWidth-1:0]      cb;
    logic [CbWidth-1:0]      num_cb;
    logic                    bg;
    logic [ZcWidth-1:0]      zc;
    logic [KWidth-1:0]       kprime;
    logic                    crc16;
    mnc_addr_t               base_addr;
    logic                    multi;
    logic [ColWidth-1:0]     kb;
    logic [KWidth-1:0]       payload;
    logic [PosWidth-1:0]     start;
    logic [PosWidth-1:0]     total;
    logic [PosWidth-1:0]     tb_bits;
    logic [PosWidth-1:0]     block_end;
    logic [PosWidth-1:0]     mem_end;
    logic [KWidth-1:0]       mem_bits;
    logic [SerialWidth-1:0]  tail_bits;
    logic [SerialWidth-1:0]  tail_offset;
    logic [WordShiftWidth-1:0]   pad;
    logic [WordShiftWidth-1:0]   shift;
    logic                    lead;
    logic [BeatIndexWidth-1:0] mem_words;
    logic [BeatIndexWidth-1:0] beats;
    logic [LenBits-1:0]      len;
    logic                    addr_carry;
    mnc_addr_t               addr;
  } block_t;

  // word count, crc sequence and the word register flags
  typedef struct packed {
    logic [BeatIndexWidth-1:0] words;
    logic                      tail_sent;
    logic                      w_valid;
    logic                      w_mem;
    logic                      w_first;
    logic [BeatIndexWidth-1:0] crc_words;
    logic [SerialWidth-1:0]    serial;
    logic                      crc_final;
  } source_t;

  typedef struct packed {
    logic uncorrectable;
    logic self_check;
    logic parity;
  } errors_t;

  block_t                  blk_q;
  block_t                  blk_d;
  source_t                 src_q;
  source_t                 src_d;
  errors_t                 errs_q;
  errors_t                 errs_d;
  logic [CrcWidth-1:0]     checkpoint_q;
  logic                    checkpoint_en;
  logic [CrcWidth-1:0]     tb_final_q;
  logic [NumTmr-1:0]       tmr_mismatch;
  logic                    awake_q;
  logic [1:0]              abort_q;
  logic                    drop;
  logic                    cmd_fire;
  logic                    done_fire;
  logic                    start;

  // reader
  logic                    run;
  logic                    rd_pending;
  logic                    rd_complete;
  logic                    rd_bus_err;
  logic                    mem_valid;
  logic [WordWidth-1:0]    mem_word;
  logic [1:0]              ecc_corrected;
  logic [1:0]              ecc_uncorrectable;
  logic                    beat_differ;
  logic                    buf_wr_en;
  logic [BufAddrWidth-1:0] buf_wr_addr;
  logic [BeatWidth-1:0]    buf_wr_data;
  logic                    buf_rd_en;
  logic [BufAddrWidth-1:0] buf_rd_addr;
  logic [BeatWidth-1:0]    buf_rd_data;

  // word register
  logic [WordWidth-1:0]    pad_mask;
  logic [WordWidth-1:0]    tail_word;
  logic [WordWidth-1:0]    w_d;
  logic [WordWidth-1:0]    w_q;
  logic                    w_load;
  logic                    w_take;
  logic                    w_free;
  logic                    load_mem;
  logic                    load_tail;
  logic                    load_zero;
  logic                    in_parity_q;
  logic [ParityGroups-1:0] mem_parity_q;
  logic                    mem_loaded_q;

  // crc pair
  logic                    crc_word;
  logic                    crc_serial;
  logic [WordWidth-1:0]    crc_data;
  logic [1:0]              rewound;
  logic [1:0][CrcWidth-1:0] tb_crc;
  logic [1:0][CrcWidth-1:0] cb_crc;
  logic [CrcWidth-1:0]     tb_start;
  logic [WordShiftWidth-1:0]   rewind;
  logic [SerialWidth-1:0]  serial_pos;
  logic                    crc_mismatch;

  // packer
  logic                    pack_ready;
  logic                    pack_finished;
  logic                    parity_fail;
  logic                    column_err;
  logic [2:0]              corrected_count;
  logic [1:0]              uncorrectable_count;
  mnc_err_t                err_d;

  assign drop      = blk_q.aborted || abort_q[blk_q.job];
  assign start     = blk_q.state == StStart;
  assign cmd_fire  = cmd_valid_i && cmd_ready_o;
  assign done_fire = done_valid_o && done_ready_i;
  assign run       = blk_q.state == StRun && !drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  // a wrong abort would end the block without a done record, so the abort view is voted.
  mnc_tmr_reg #(
    .T(logic [1:0])
  ) u_abort_tmr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (abort_job_i),
    .q_o       (abort_q),
    .mismatch_o(tmr_mismatch[6])
  );

  // block sequence
  assign cmd_ready_o = awake_q && blk_q.state == StIdle;

  always_comb begin
    logic [PosWidth-1:0] mem_end;
    logic [PosWidth-1:0] tail_start;
    logic [ByteWidth-1:0] byte_lo;
    logic [ByteWidth-1:0] byte_hi;
    logic [WordShiftWidth-1:0] pad;
    blk_d      = blk_q;
    mem_end    = blk_q.block_end < blk_q.tb_bits ? blk_q.block_end : blk_q.tb_bits;
    tail_start = blk_q.start > blk_q.tb_bits ? blk_q.start : blk_q.tb_bits;
    byte_lo    = blk_q.start[PosWidth-1:3];
    byte_hi    = ByteWidth'((blk_q.mem_end + PosWidth'(7)) >> 3);
    pad        = WordShiftWidth'(-blk_q.mem_bits);
    unique case (blk_q.state)
      StIdle: begin
        if (cmd_fire && !abort_q[cmd_i.job]) begin
          blk_d           = '0;
          blk_d.state     = StSetup1;
          blk_d.job       = cmd_i.job;
          blk_d.cb        = cmd_i.cb;
          blk_d.num_cb    = cmd_i.num_cb;
          blk_d.bg        = cmd_i.bg;
          blk_d.zc        = cmd_i.zc;
          blk_d.kprime    = cmd_i.kprime;
          blk_d.crc16     = cmd_i.crc16;
          blk_d.base_addr = cmd_i.llr_addr;
        end
      end
      StSetup1: begin
        blk_d.state   = StSetup2;
        blk_d.multi   = blk_q.num_cb > CbWidth'(1);
        blk_d.kb      = ColWidth'(blk_q.bg ? InfoColsBg2 : InfoColsBg1);
        blk_d.payload = blk_q.kprime - KWidth'(blk_q.num_cb > CbWidth'(1) ? 24 : 0);
      end
      StSetup2: begin
        blk_d.state = StSetup3;
        blk_d.start = PosWidth'(blk_q.cb) * PosWidth'(blk_q.payload);
        blk_d.total = PosWidth'(blk_q.num_cb) * PosWidth'(blk_q.payload);
      end
      StSetup3: begin
        blk_d.state     = StSetup4;
        blk_d.tb_bits   = blk_q.total - PosWidth'(blk_q.crc16 ? 16 : 24);
        blk_d.block_end = blk_q.start + PosWidth'(blk_q.payload);
      end
      StSetup4: begin
        blk_d.state       = StSetup5;
        blk_d.mem_end     = mem_end;
        blk_d.mem_bits    = mem_end > blk_q.start ? KWidth'(mem_end - blk_q.start) : '0;
        blk_d.tail_bits   = blk_q.block_end > tail_start ?
                            SerialWidth'(blk_q.block_end - tail_start) : '0;
        blk_d.tail_offset = SerialWidth'(tail_start - blk_q.tb_bits);
        {blk_d.addr_carry, blk_d.addr[AddrSplit-1:0]} =
            (AddrSplit + 1)'(blk_q.base_addr[AddrSplit-1:0]) + (AddrSplit + 1)'(byte_lo);
      end
      StSetup5: begin
        blk_d.state     = StStart;
        blk_d.pad       = pad;
        blk_d.shift     = WordShiftWidth'(blk_q.start[2:0]) - pad;
        blk_d.lead      = WordShiftWidth'(blk_q.start[2:0]) >= pad;
        blk_d.mem_words = BeatIndexWidth'((KWidth'(pad) + blk_q.mem_bits) >> 7);
        blk_d.len       = blk_q.mem_bits != '0 ? LenBits'(byte_hi - byte_lo) : '0;
        blk_d.beats     = blk_q.mem_bits != '0 ?
                          BeatIndexWidth'((LenBits'(byte_hi - byte_lo) + LenBits'(15)) >> 4) : '0;
        // the address is summed in two halves over two setup steps, to keep the carry short
        blk_d.addr[$bits(mnc_addr_t)-1:AddrSplit] = blk_q.base_addr[$bits(mnc_addr_t)-1:AddrSplit] +
            ($bits(mnc_addr_t) - AddrSplit)'(blk_q.addr_carry);
      end
      StStart: begin
        blk_d.state = drop ? StDrain : StRun;
      end
      StRun: begin
        if (drop) begin
          blk_d.state = StDrain;
        end else if (pack_finished && rd_complete && !rd_pending) begin
          blk_d.state = StDone;
        end
      end
      StDone: begin
        if (drop) begin
          blk_d.state = StIdle;
        end else if (done_fire) begin
          blk_d.state = StIdle;
        end
      end
      StDrain: begin
        if (rd_complete && !rd_pending) begin
          blk_d.state = StIdle;
        end
      end
      default: blk_d.state = StIdle;
    endcase
    if (blk_q.state inside {StSetup1, StSetup2, StSetup3, StSetup4, StSetup5, StStart} &&
        abort_q[blk_q.job]) begin
      blk_d.aborted = 1'b1;
    end
  end

  mnc_tmr_reg #(
    .T(block_t)
  ) u_block_tmr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (blk_d),
    .q_o       (blk_q),
    .mismatch_o(tmr_mismatch[0])
  );

  // block read and word source
  mnc_crc_attach_read #(
    .dma_req_t  (dma_req_t),
    .dma_rdata_t(dma_rdata_t),
    .Depth      (Depth)
  ) u_read (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .awake_i        (awake_q),
    .start_i        (start),
    .drop_i         (drop),
    .run_i          (run),
    .job_i          (blk_q.job),
    .addr_i         (blk_q.addr),
    .len_i          (LenWidth'(blk_q.len)),
    .beats_i        (blk_q.beats),
    .pad_i          (blk_q.pad),
    .shift_i        (blk_q.shift),
    .lead_i         (blk_q.lead),
    .rd_req_valid_o (rd_req_valid_o),
    .rd_req_ready_i (rd_req_ready_i),
    .rd_req_o       (rd_req_o),
    .rd_data_valid_i(rd_data_valid_i),
    .rd_data_ready_o(rd_data_ready_o),
    .rd_data_i      (rd_data_i),
    .buf_wr_en_o    (buf_wr_en),
    .buf_wr_addr_o  (buf_wr_addr),
    .buf_wr_data_o  (buf_wr_data),
    .buf_rd_en_o    (buf_rd_en),
    .buf_rd_addr_o  (buf_rd_addr),
    .buf_rd_data_i  (buf_rd_data),
    .word_valid_o   (mem_valid),
    .word_take_i    (load_mem),
    .word_o         (mem_word),
    .pending_o      (rd_pending),
    .complete_o     (rd_complete),
    .bus_err_o      (rd_bus_err),
    .corrected_o    (ecc_corrected),
    .uncorrectable_o(ecc_uncorrectable),
    .beat_differ_o  (beat_differ),
    .tmr_mismatch_o (tmr_mismatch[1])
  );

  // beat buffer
  mnc_ram_1r1w #(
    .Width(BeatWidth),
    .Depth(Depth)
  ) u_buf (
    .clk_i    (clk_i),
    .wr_en_i  (buf_wr_en),
    .wr_addr_i(buf_wr_addr),
    .wr_data_i(buf_wr_data),
    .wr_mask_i(1'b1),
    .rd_en_i  (buf_rd_en),
    .rd_addr_i(buf_rd_addr),
    .rd_data_o(buf_rd_data)
  );

  // word register loads
  assign w_free    = !src_q.w_valid || w_take;
  assign load_mem  = run && mem_valid && src_q.words < blk_q.mem_words && w_free;
  assign load_tail = run && src_q.words == blk_q.mem_words && !src_q.tail_sent && src_q.crc_final &&
                     w_free;
  assign load_zero = run && src_q.tail_sent && !pack_finished && w_free;
  assign w_load    = load_mem || load_tail || load_zero;

  always_comb begin
    for (int unsigned j = 0; j < WordWidth; j++) begin
      pad_mask[j] = WordShiftWidth'(j) >= blk_q.pad;
    end
  end

  // tail word: tb crc bits of this block, then the cb crc
  always_comb begin
    logic [CrcWidth-1:0] tb_order;
    logic [CrcWidth-1:0] cb_order;
    logic [CrcWidth-1:0] tb_part;
    for (int unsigned i = 0; i < CrcWidth; i++) begin
      tb_order[i] = blk_q.crc16 ? (i < 16 ? tb_crc[0][15-i] : 1'b0) : tb_crc[0][CrcWidth-1-i];
      cb_order[i] = cb_crc[0][CrcWidth-1-i];
    end
    tb_part = tb_order >> blk_q.tail_offset;
    for (int unsigned i = 0; i < CrcWidth; i++) begin
      if (SerialWidth'(i) >= blk_q.tail_bits) begin
        tb_part[i] = 1'b0;
      end
    end
    tail_word = WordWidth'(tb_part);
    if (blk_q.multi) begin
      tail_word = tail_word | (WordWidth'(cb_order) << blk_q.tail_bits);
    end
  end

  always_comb begin
    w_d = '0;
    if (load_mem) begin
      w_d = mem_word;
    end else if (load_tail) begin
      w_d = tail_word;
    end
  end

  always_comb begin
    src_d = src_q;
    if (start) begin
      src_d = '0;
    end else begin
      if (w_take) begin
        src_d.w_valid = 1'b0;
      end
      if (w_load) begin
        src_d.w_valid = 1'b1;
        src_d.w_mem   = load_mem;
        src_d.w_first = load_mem && src_q.words == '0;
      end
      if (load_mem) begin
        src_d.words = src_q.words + 1'b1;
      end
      if (load_tail) begin
        src_d.tail_sent = 1'b1;
      end
      if (crc_word) begin
        src_d.crc_words = src_q.crc_words + 1'b1;
      end
      if (crc_serial) begin
        src_d.serial = src_q.serial + 1'b1;
      end
      if (blk_q.state == StRun && src_q.crc_words == blk_q.mem_words && !crc_word &&
          !src_q.crc_final &&
          rewound[0] && (!blk_q.multi || src_q.serial == blk_q.tail_bits)) begin
        src_d.crc_final = 1'b1;
      end
      if (drop) begin
        src_d.w_valid = 1'b0;
      end
    end
  end

  mnc_tmr_reg #(
    .T(source_t)
  ) u_source_tmr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (src_d),
    .q_o       (src_q),
    .mismatch_o(tmr_mismatch[2])
  );

  // word register, covered by the block parity. The parity of a memory word is folded in one
  // cycle after the load from partial sums of its own registers, to keep the buffer read
  // path short. It is formed from the loaded word, not from w_q, so an upset of w_q is
  // still seen. The check at the last column comes well after the last fold.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_q          <= '0;
      in_parity_q  <= 1'b0;
      mem_parity_q <= '0;
      mem_loaded_q <= 1'b0;
    end else if (start) begin
      in_parity_q  <= 1'b0;
      mem_loaded_q <= 1'b0;
    end else begin
      for (int unsigned g = 0; g < ParityGroups; g++) begin
        mem_parity_q[g] <= ^mem_word[g*ParityGroupWidth+:ParityGroupWidth];
      end
      mem_loaded_q <= load_mem;
      in_parity_q  <= in_parity_q ^ (mem_loaded_q && (^mem_parity_q)) ^ (load_tail && (^tail_word));
      if (w_load) begin
        w_q <= w_d;
      end
    end
  end

  // crc pair
  assign w_take     = src_q.w_valid && pack_ready;
  assign crc_word   = w_take && src_q.w_mem;
  assign crc_data   = w_q & (src_q.w_first ? pad_mask : '1);
  assign crc_serial = blk_q.state == StRun && blk_q.multi && src_q.crc_words == blk_q.mem_words &&
                      src_q.serial != blk_q.tail_bits && rewound[0];
  assign serial_pos = blk_q.tail_offset + src_q.serial;
  assign tb_start   = blk_q.cb == '0 ? '0 : checkpoint_q;
  assign rewind     = blk_q.cb == '0 ? '0 : blk_q.pad;

  for (genvar c = 0; c < 2; c++) begin : g_crc
    mnc_crc_attach_crc #(
      .DataWidth(WordWidth)
    ) u_crc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .tb_start_i  (tb_start),
      .rewind_i    (rewind),
      .crc16_i     (blk_q.crc16),
      .word_i      (crc_word),
      .data_i      (crc_data),
      .serial_i    (crc_serial),
      .serial_pos_i(serial_pos),
      .rewound_o   (rewound[c]),
      .tb_o        (tb_crc[c]),
      .cb_o        (cb_crc[c])
    );
  end

  assign crc_mismatch = {tb_crc[0], cb_crc[0], rewound[0]} != {tb_crc[1], cb_crc[1], rewound[1]};

  // column packer
  assign column_err = rd_bus_err || errs_q.uncorrectable || errs_q.self_check;

  mnc_crc_attach_pack #(
    .ZMax (ZMax),
    .col_t(col_t)
  ) u_pack (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (start),
    .job_i         (blk_q.job),
    .cb_i          (blk_q.cb),
    .zc_i          (blk_q.zc),
    .kb_i          (blk_q.kb),
    .skip_i        (blk_q.pad),
    .drop_i        (drop || blk_q.state != StRun),
    .err_i         (column_err),
    .in_parity_i   (in_parity_q),
    .word_valid_i  (src_q.w_valid && (!src_q.w_mem || rewound[0])),
    .word_ready_o  (pack_ready),
    .word_i        (w_q),
    .info_valid_o  (info_valid_o),
    .info_ready_i  (info_ready_i),
    .info_col_o    (info_col_o),
    .info_bits_o   (info_bits_o),
    .finished_o    (pack_finished),
    .parity_fail_o (parity_fail),
    .tmr_mismatch_o(tmr_mismatch[3])
  );

  // sticky checks
  always_comb begin
    errs_d = errs_q;
    if (start) begin
      errs_d = '0;
    end else begin
      if (ecc_uncorrectable != '0) begin
        errs_d.uncorrectable = 1'b1;
      end
      if ((load_tail && crc_mismatch) || beat_differ) begin
        errs_d.self_check = 1'b1;
      end
      if (parity_fail) begin
        errs_d.parity = 1'b1;
      end
    end
  end

  mnc_tmr_reg #(
    .T(errors_t)
  ) u_error_tmr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (errs_d),
    .q_o       (errs_q),
    .mismatch_o(tmr_mismatch[4])
  );

  // the TB state is voted as soon as the two copies have been compared, because the copies
  // are not compared again before the checkpoint takes it at the end of the block.
  mnc_tmr_reg #(
    .T(logic [CrcWidth-1:0])
  ) u_tb_final_tmr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (load_tail),
    .d_i       (tb_crc[0]),
    .q_o       (tb_final_q),
    .mismatch_o(tmr_mismatch[7])
  );

  // tb crc checkpoint, moved on only by a block that ends well
  assign checkpoint_en = done_fire && done_o.status == StageOk;

  mnc_tmr_reg #(
    .T(logic [CrcWidth-1:0])
  ) u_checkpoint_tmr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (checkpoint_en),
    .d_i       (tb_final_q),
    .q_o       (checkpoint_q),
    .mismatch_o(tmr_mismatch[5])
  );

  // done record
  assign done_valid_o = blk_q.state == StDone && !drop;

  always_comb begin
    done_o        = '0;
    done_o.job    = blk_q.job;
    done_o.cb     = blk_q.cb;
    done_o.status = StageOk;
    done_o.kind   = FaultNone;
    if (rd_bus_err) begin
      done_o.status = StageFatal;
      done_o.kind   = FaultSlvErr;
    end else if (errs_q.uncorrectable) begin
      done_o.status = StageRetry;
      done_o.kind   = FaultEccUncorr;
    end else if (errs_q.self_check) begin
      done_o.status = StageRetry;
      done_o.kind   = FaultSelfCheck;
    end else if (errs_q.parity) begin
      done_o.status = StageRetry;
      done_o.kind   = FaultParity;
    end
  end

  // events and idle view
  assign corrected_count     = 3'(ecc_corrected[0]) + 3'(ecc_corrected[1]) + 3'(tmr_mismatch != '0);
  assign uncorrectable_count = 2'(ecc_uncorrectable[0]) + 2'(ecc_uncorrectable[1]);

  always_comb begin
    err_d               = '0;
    err_d.job           = blk_q.job;
    err_d.valid         = corrected_count != '0 || uncorrectable_count != '0;
    err_d.corrected     = corrected_count != '0;
    err_d.uncorrectable = uncorrectable_count != '0;
    err_d.more_corrected     = corrected_count > 3'd1 ?
                               ErrCountWidth'(corrected_count - 1'b1) : '0;
    err_d.more_uncorrectable = uncorrectable_count > 2'd1 ? ErrCountWidth'(1) : '0;
    if (uncorrectable_count != '0) begin
      err_d.kind = FaultEccUncorr;
    end else if (ecc_corrected != '0) begin
      err_d.kind = FaultNone;
    end else if (tmr_mismatch != '0) begin
      err_d.kind = FaultTmr;
    end
  end

  mnc_err_reg u_err_reg (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (err_d),
    .q_o   (err_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_job_o <= 2'b11;
    end else begin
      for (int j = 0; j < 2; j++) begin
        idle_job_o[j] <= blk_q.state == StIdle || blk_q.job != 1'(j);
      end
    end
  end

`ifndef SYNTHESIS
  a_cmd_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(cmd_i));
  a_done_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && !done_ready_i && !abort_q[done_o.job] |=> done_valid_o && $stable(done_o));
  a_info_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    info_valid_o && !info_ready_i && !abort_job_i[info_col_o.job] |=>
      $stable(info_col_o.col) && $stable(info_bits_o));
  a_beats_in_block: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_data_valid_i |-> blk_q.state inside {StRun, StDrain});
  a_column_lanes: assert property (@(posedge clk_i) disable iff (!rst_ni)
    info_valid_o |-> (info_bits_o >> blk_q.zc) == '0);

  // a block's first column held while both encoder buffers are taken
  c_first_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
    info_valid_o && !info_ready_i && info_col_o.col == '0);
`endif

endmodule
