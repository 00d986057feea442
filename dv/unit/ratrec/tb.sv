module tb;
  import mnc_pkg::*;

`ifdef MNC_TB_ZMAX96
  localparam mnc_cfg_t Cfg = MncCfgZMax96;
`else
  localparam mnc_cfg_t Cfg = MncCfgDefault;
`endif
  localparam int unsigned ChBits = Cfg.ZMax * Cfg.ChWidth;
  localparam int unsigned HalfBits = ChBits / 2;
  localparam int unsigned NumBanks = 2 * ((Cfg.ZMax / 2 + 31) / 32);
  localparam int unsigned NumFields = 16;
  localparam int unsigned MaxCases = 40;
  localparam int unsigned MaxBeats = 2048;
  localparam int unsigned MaxCols = NumColsMax - 2;
  localparam longint unsigned WatchdogCycles = 800_000;
  localparam string CaseDir = "dv/tests/cases/ratrec";

  localparam int unsigned ModeNormal = 0;
  localparam int unsigned ModeSlvErr = 1;
  localparam int unsigned ModeAbort = 2;

  // case table fields
  localparam int unsigned FBg = 0;
  localparam int unsigned FZc = 1;
  localparam int unsigned FKprime = 2;
  localparam int unsigned FFiller = 3;
  localparam int unsigned FE = 4;
  localparam int unsigned FNcb = 5;
  localparam int unsigned FK0 = 6;
  localparam int unsigned FQm = 7;
  localparam int unsigned FDual = 8;
  localparam int unsigned FHalf = 9;
  localparam int unsigned FGroup = 10;
  localparam int unsigned FMode = 11;
  localparam int unsigned FAddr = 12;
  localparam int unsigned FHarq = 15;
  localparam mnc_addr_t HarqBase = mnc_addr_t'(40'h40_0000_0000);
  localparam mnc_addr_t StoreBase = mnc_addr_t'(40'h80_0000_0000);

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  // reset falls after time zero so that it is an edge also from a random start state
  initial #1 rst_n = 1'b0;

  // unit ports
  logic                                               load_cmd_valid;
  logic                                               load_cmd_ready;
  mnc_blk_cmd_t                                       load_cmd;
  logic                                               load_done_valid;
  logic                                               load_done_ready;
  mnc_load_done_t                                     load_done;
  logic                                               wb_cmd_valid;
  logic                                               wb_cmd_ready;
  mnc_blk_cmd_t                                       wb_cmd;
  logic                                               wb_done_valid;
  logic                                               wb_done_ready;
  mnc_load_done_t                                     wb_done;
  logic                                               llr_req_valid;
  logic                                               llr_req_ready;
  mnc_dma_req_t                                       llr_req;
  logic                                               llr_data_valid;
  logic                                               llr_data_ready;
  mnc_dma_rdata_t                                     llr_data;
  logic                                               harq_req_valid;
  mnc_dma_req_t                                       harq_req;
  logic                                               harq_data_ready;
  logic                                               harq_req_ready;
  logic                                               harq_data_valid;
  mnc_dma_rdata_t                                     harq_data;
  logic                                               wb_req_valid;
  logic                                               wb_req_ready;
  mnc_dma_req_t                                       wb_req;
  logic                                               wb_data_valid;
  logic                                               wb_data_ready;
  mnc_dma_wdata_t                                     wb_data;
  logic                                               wb_resp_valid;
  logic                                               wb_resp_ready;
  mnc_dma_wresp_t                                     wb_resp;
  logic                                               ch_rd_en;
  logic                                               ch_rd_slot;
  logic           [ColWidth-1:0]                      ch_rd_col;
  logic           [  ChBits-1:0]                      ch_rd_data;
  logic                                               ch_rd_err;
  logic           [         1:0][1:0][NumColsMax-1:0] ch_active;
  logic           [         1:0]                      abort_job;
  logic           [         1:0]                      idle_job;
  mnc_err_t                                           err;

  mnc_ratrec #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .load_cmd_valid_i (load_cmd_valid),
    .load_cmd_ready_o (load_cmd_ready),
    .load_cmd_i       (load_cmd),
    .load_done_valid_o(load_done_valid),
    .load_done_ready_i(load_done_ready),
    .load_done_o      (load_done),
    .wb_cmd_valid_i   (wb_cmd_valid),
    .wb_cmd_ready_o   (wb_cmd_ready),
    .wb_cmd_i         (wb_cmd),
    .wb_done_valid_o  (wb_done_valid),
    .wb_done_ready_i  (wb_done_ready),
    .wb_done_o        (wb_done),
    .llr_req_valid_o  (llr_req_valid),
    .llr_req_ready_i  (llr_req_ready),
    .llr_req_o        (llr_req),
    .llr_data_valid_i (llr_data_valid),
    .llr_data_ready_o (llr_data_ready),
    .llr_data_i       (llr_data),
    .harq_req_valid_o (harq_req_valid),
    .harq_req_ready_i (harq_req_ready),
    .harq_req_o       (harq_req),
    .harq_data_valid_i(harq_data_valid),
    .harq_data_ready_o(harq_data_ready),
    .harq_data_i      (harq_data),
    .wb_req_valid_o   (wb_req_valid),
    .wb_req_ready_i   (wb_req_ready),
    .wb_req_o         (wb_req),
    .wb_data_valid_o  (wb_data_valid),
    .wb_data_ready_i  (wb_data_ready),
    .wb_data_o        (wb_data),
    .wb_resp_valid_i  (wb_resp_valid),
    .wb_resp_ready_o  (wb_resp_ready),
    .wb_resp_i        (wb_resp),
    .ch_rd_en_i       (ch_rd_en),
    .ch_rd_slot_i     (ch_rd_slot),
    .ch_rd_col_i      (ch_rd_col),
    .ch_rd_data_o     (ch_rd_data),
    .ch_rd_err_o      (ch_rd_err),
    .ch_active_o      (ch_active),
    .abort_job_i      (abort_job),
    .idle_job_o       (idle_job),
    .err_o            (err)
  );

  int unsigned              errors = 0;

  // vectors
  logic        [      31:0] fields     [MaxCases * NumFields];
  logic        [     127:0] llr_mem    [            MaxCases] [MaxBeats];
  logic        [     127:0] harq_mem   [            MaxCases] [MaxBeats];
  logic        [ChBits-1:0] exp_mem    [            MaxCases] [ MaxCols];
  int unsigned              num_cases;

  function automatic int unsigned field(int unsigned index, int unsigned f);
    return fields[index*NumFields+f];
  endfunction

  function automatic int unsigned cols_of(int unsigned index);
    return (field(index, FBg) == 1) ? ColsBg1 - 2 : ColsBg2 - 2;
  endfunction

  // cases above the build's lanes are left out
  function automatic bit fits(int unsigned index);
    return field(index, FZc) <= ((field(index, FDual) != 0) ? Cfg.ZMax / 2 : Cfg.ZMax);
  endfunction

  task automatic read_vectors();
    logic [     127:0] beats[MaxBeats];
    logic [ChBits-1:0] cols [ MaxCols];
    // all ones marks the rows the file leaves unset
    foreach (fields[i]) fields[i] = '1;
    $readmemh({CaseDir, "/cases.hex"}, fields);
    num_cases = 0;
    while (num_cases < MaxCases && fields[num_cases*NumFields] != '1) begin
      num_cases++;
    end
    if (num_cases == 0) begin
      $fatal(1, "no cases read from %s", CaseDir);
    end
    if (num_cases == MaxCases) begin
      $fatal(1, "%s holds more than %0d cases", CaseDir, MaxCases - 1);
    end
    for (int unsigned i = 0; i < num_cases; i++) begin
      if (!fits(i)) continue;
      foreach (beats[b]) beats[b] = '0;
      $readmemh($sformatf("%s/llr_%02d.hex", CaseDir, i), beats);
      foreach (beats[b]) llr_mem[i][b] = beats[b];
      if (field(i, FHarq) != 0) begin
        foreach (beats[b]) beats[b] = '0;
        $readmemh($sformatf("%s/harq_%02d.hex", CaseDir, i), beats);
        foreach (beats[b]) harq_mem[i][b] = beats[b];
      end
      if (field(i, FMode) == ModeNormal) begin
        foreach (cols[c]) cols[c] = '0;
        $readmemh($sformatf("%s/exp_%02d.hex", CaseDir, i), cols, 0, cols_of(i) - 1);
        foreach (cols[c]) exp_mem[i][c] = cols[c];
      end
    end
  endtask

  // dma stream model
  typedef struct {
    int unsigned index;
    int unsigned beats;
    int unsigned mode;
  } stream_t;

  stream_t         expect_req         [$];
  stream_t         streams            [$];
  int unsigned     gap_percent = 30;
  int unsigned     ready_percent = 60;
  int unsigned     beats_sent = 0;
  bit              stream_busy = 1'b0;
  bit              dma_reset = 1'b0;
  stream_t         expect_harq        [$];
  stream_t         harq_streams       [$];
  bit              harq_busy = 1'b0;
  // the boundary slice and the split stage take three beats before the engines start, so the
  // rate is timed from the fourth beat
  localparam int unsigned EarlyBeats = 3;
  longint unsigned first_beat_cycle;
  longint unsigned last_beat_cycle;
  longint unsigned cmd_cycle;
  longint unsigned done_cycle;

  // the testbench drives at the falling edge and samples just after it
  always @(negedge clk) begin
    #1;
    if (rst_n && llr_req_valid && llr_req_ready) begin
      stream_t                  s;
      mnc_addr_t                addr;
      logic      [LenWidth-1:0] len;
      if (expect_req.size() == 0) begin
        errors++;
        $error("llr request with no load outstanding");
      end else begin
        s    = expect_req.pop_front();
        addr = mnc_addr_t'(field(s.index, FAddr));
        len  = LenWidth'(field(s.index, FE));
        if (llr_req.addr != addr || llr_req.len != len) begin
          errors++;
          $error("case %0d: llr request %h/%0d, expected %h/%0d", s.index, llr_req.addr,
                 llr_req.len, addr, len);
        end
        streams.push_back(s);
      end
    end
  end

  always @(negedge clk) begin
    llr_req_ready   = $urandom_range(99) < ready_percent;
    load_done_ready = $urandom_range(99) < ready_percent;
    harq_req_ready  = $urandom_range(99) < ready_percent;
  end

  initial begin
    llr_data_valid = 1'b0;
    llr_data       = '0;
    forever begin
      stream_t s;
      @(negedge clk);
      if (streams.size() != 0) begin
        s           = streams.pop_front();
        stream_busy = 1'b1;
        for (int unsigned b = 0; b < s.beats; b++) begin
          bit fail;
          fail = s.mode == ModeSlvErr && b == s.beats / 2;
          while ($urandom_range(99) < gap_percent && !dma_reset) @(negedge clk);
          llr_data_valid = 1'b1;
          llr_data.data  = fail ? '0 : llr_mem[s.index][b];
          llr_data.last  = fail || b == s.beats - 1;
          llr_data.err   = fail;
          #1;
          while (!llr_data_ready && !dma_reset) begin
            @(negedge clk);
            #1;
          end
          if (dma_reset) begin
            llr_data_valid = 1'b0;
            break;
          end
          if (b == EarlyBeats) first_beat_cycle = cycle;
          last_beat_cycle = cycle;
          beats_sent++;
          @(negedge clk);
          llr_data_valid = 1'b0;
          if (fail) break;
        end
        stream_busy = 1'b0;
      end
    end
  end

  // stored HARQ regions, served like the LLR streams
  always @(negedge clk) begin
    #1;
    if (rst_n && harq_req_valid && harq_req_ready) begin
      stream_t   s;
      mnc_addr_t addr;
      if (expect_harq.size() == 0) begin
        errors++;
        $error("HARQ request with no combining load outstanding");
      end else begin
        s    = expect_harq.pop_front();
        addr = HarqBase + (mnc_addr_t'(s.index) << 16);
        if (harq_req.addr != addr || harq_req.len != LenWidth'(field(s.index, FNcb))) begin
          errors++;
          $error("case %0d: HARQ request %h/%0d, expected %h/%0d", s.index, harq_req.addr,
                 harq_req.len, addr, field(s.index, FNcb));
        end
        harq_streams.push_back(s);
      end
    end
  end

  initial begin
    harq_data_valid = 1'b0;
    harq_data       = '0;
    forever begin
      stream_t s;
      @(negedge clk);
      if (harq_streams.size() != 0) begin
        s         = harq_streams.pop_front();
        harq_busy = 1'b1;
        for (int unsigned b = 0; b < s.beats; b++) begin
          while ($urandom_range(99) < gap_percent && !dma_reset) @(negedge clk);
          harq_data_valid = 1'b1;
          harq_data.data  = harq_mem[s.index][b];
          harq_data.last  = b == s.beats - 1;
          harq_data.err   = 1'b0;
          #1;
          while (!harq_data_ready && !dma_reset) begin
            @(negedge clk);
            #1;
          end
          if (dma_reset) begin
            harq_data_valid = 1'b0;
            break;
          end
          @(negedge clk);
          harq_data_valid = 1'b0;
        end
        harq_busy = 1'b0;
      end
    end
  end

  // completions
  mnc_load_done_t dones[$];

  always @(negedge clk) begin
    #1;
    if (rst_n && load_done_valid && load_done_ready) begin
      dones.push_back(load_done);
      done_cycle = cycle;
    end
  end

  // cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("unit state %s, request %b, streams %0d, done %0d, stream busy %b",
               u_dut.state_q.name(), llr_req_valid, streams.size(), dones.size(), stream_busy);
      $display("beats %0d, engines done %b ready %b, stream open %b, eq %0d m0 %0d m1 %0d",
               beats_sent, u_dut.engines_done, u_dut.engines_ready, u_dut.stream_open_q, u_dut.eq_q,
               u_dut.u_engines.g_stream[0].u_stream.m_q, u_dut.u_engines.g_stream[1].u_stream.m_q);
      $fatal(1, "watchdog: ratrec test did not finish");
    end
  end

  // memory error events
  int unsigned corrected_events = 0;
  int unsigned uncorrectable_events = 0;

  always @(negedge clk) begin
    #1;
    if (rst_n && err.valid) begin
      corrected_events += int'(err.corrected);
      uncorrectable_events += int'(err.uncorrectable);
    end
  end

  // one load
  task automatic start_load(int unsigned index, bit slot, bit job);
    stream_t      s;
    mnc_blk_cmd_t cmd;
    s.index = index;
    s.beats = (field(index, FE) + 15) / 16;
    s.mode  = field(index, FMode);
    expect_req.push_back(s);

    cmd              = '0;
    cmd.job          = job;
    cmd.cb           = CbWidth'(index);
    cmd.bg           = field(index, FBg) == 2;
    cmd.zc           = ZcWidth'(field(index, FZc));
    cmd.ils          = zc_lift_set(ZcWidth'(field(index, FZc)));
    cmd.kprime       = KWidth'(field(index, FKprime));
    cmd.filler       = KWidth'(field(index, FFiller));
    cmd.e            = EWidth'(field(index, FE));
    cmd.ncb          = NcbWidth'(field(index, FNcb));
    cmd.k0           = NcbWidth'(field(index, FK0));
    cmd.qm           = 4'(field(index, FQm));
    cmd.slot         = slot;
    cmd.half         = field(index, FHalf) != 0;
    cmd.dual         = field(index, FDual) != 0;
    cmd.llr_addr     = mnc_addr_t'(field(index, FAddr));
    cmd.harq_combine = field(index, FHarq) != 0;
    cmd.harq_addr    = HarqBase + (mnc_addr_t'(index) << 16);
    if (cmd.harq_combine) begin
      s.beats = (field(index, FNcb) + 15) / 16;
      expect_harq.push_back(s);
    end
    load_cmd       = cmd;
    load_cmd_valid = 1'b1;
    #1;
    while (!load_cmd_ready) begin
      @(negedge clk);
      #1;
    end
    cmd_cycle = cycle;
    @(negedge clk);
    load_cmd_valid = 1'b0;
  endtask

  task automatic load_case(int unsigned index, bit slot, bit job);
    stream_t        s;
    mnc_load_done_t done;
    int unsigned    mode;
    bit             half;
    mode    = field(index, FMode);
    s.beats = (field(index, FE) + 15) / 16;
    @(negedge clk);
    start_load(index, slot, job);

    if (mode == ModeAbort) begin
      int unsigned sent_before;
      sent_before = beats_sent;
      while (beats_sent < sent_before + s.beats / 3) @(negedge clk);
      abort_job[job] = 1'b1;
      @(negedge clk);
      abort_job[job] = 1'b0;
      while (streams.size() != 0 || stream_busy) @(negedge clk);
      repeat (10) @(negedge clk);
      #1;
      if (!idle_job[job]) begin
        errors++;
        $error("case %0d: not idle after abort", index);
      end
      if (dones.size() != 0) begin
        errors++;
        $error("case %0d: load_done after abort", index);
      end
      return;
    end

    while (dones.size() == 0) @(negedge clk);
    done = dones.pop_front();
    half = field(index, FDual) != 0 && field(index, FHalf) != 0;
    if (done.job != job || done.cb != CbWidth'(index) || done.slot != slot ||
        done.half != half) begin
      errors++;
      $error("case %0d: load_done names job %0d cb %0d slot %0d half %0d", index, done.job,
             done.cb, done.slot, done.half);
    end
    if (mode == ModeSlvErr) begin
      if (done.status != StageFatal || done.kind != FaultSlvErr) begin
        errors++;
        $error("case %0d: load_done %s/%s after err, expected StageFatal/FaultSlvErr", index,
               done.status.name(), done.kind.name());
      end
    end else if (done.status != StageOk) begin
      errors++;
      $error("case %0d: load_done status %s", index, done.status.name());
    end
  endtask

  // decoder-port reads, answered exactly ChReadLatency cycles later
  typedef struct {
    bit                valid;
    int unsigned       group;
    int unsigned       col;
    logic [ChBits-1:0] want;
    bit                want_err;
  } read_t;

  // expected words by column, filled before the reads are issued
  logic        [ChBits-1:0] want_cols         [   NumColsMax];
  logic        [ChBits-1:0] want_mask = '1;
  bit                       want_err = 1'b0;
  int unsigned              want_group = 0;
  read_t                    read_pipe         [ChReadLatency];
  int unsigned              read_errors = 0;
  int unsigned              reads_checked = 0;

  initial begin
    foreach (read_pipe[i]) read_pipe[i].valid = 1'b0;
  end

  always @(negedge clk) begin
    read_t r;
    if (read_pipe[ChReadLatency-1].valid) begin
      r = read_pipe[ChReadLatency-1];
      reads_checked++;
      if (!r.want_err && (ch_rd_data & want_mask) !== r.want) begin
        read_errors++;
        errors++;
        $error("group %0d column %0d: channel buffer differs", r.group, r.col);
        for (int unsigned j = 0; j < Cfg.ZMax; j++) begin
          if ((ch_rd_data[j*8+:8] & want_mask[j*8+:8]) !== r.want[j*8+:8]) begin
            $display("  lane %0d: got %0d, expected %0d", j, $signed(ch_rd_data[j*8+:8]),
                     $signed(r.want[j*8+:8]));
          end
        end
      end
      if (ch_rd_err !== r.want_err) begin
        errors++;
        $error("group %0d column %0d: ch_rd_err %b", r.group, r.col, ch_rd_err);
      end
    end
  end

  always @(posedge clk) begin
    read_t r;
    for (int i = ChReadLatency - 1; i > 0; i--) begin
      read_pipe[i] = read_pipe[i-1];
    end
    r.valid      = rst_n && ch_rd_en;
    r.group      = want_group;
    r.col        = int'(ch_rd_col);
    r.want       = want_cols[ch_rd_col];
    r.want_err   = want_err;
    read_pipe[0] = r;
  end

  function automatic logic [ChBits-1:0] want_column(int unsigned index, int unsigned col);
    logic [ChBits-1:0] w;
    w = exp_mem[index][col-2];
    if (field(index, FDual) != 0 && field(index, FHalf) != 0) begin
      w = w << HalfBits;
    end
    return w;
  endfunction

  task automatic check_group(int unsigned group, bit slot, int unsigned cases[$]);
    int unsigned cols;
    cols = cols_of(cases[0]);
    want_group = group;
    want_err = 1'b0;
    want_mask = '0;
    foreach (cases[i]) begin
      if (field(cases[i], FDual) == 0) begin
        want_mask = '1;
      end else if (field(cases[i], FHalf) == 0) begin
        want_mask[HalfBits-1:0] = '1;
      end else begin
        want_mask[ChBits-1:HalfBits] = '1;
      end
    end
    for (int unsigned c = 2; c < cols + 2; c++) begin
      want_cols[c] = '0;
      foreach (cases[i]) want_cols[c] |= want_column(cases[i], c);
    end
    @(negedge clk);
    for (int unsigned c = 2; c < cols + 2; c++) begin
      ch_rd_en   = 1'b1;
      ch_rd_slot = slot;
      ch_rd_col  = ColWidth'(c);
      @(negedge clk);
    end
    ch_rd_en = 1'b0;
    repeat (ChReadLatency + 1) @(negedge clk);
    #1;

    // column activity
    foreach (cases[i]) begin
      int unsigned index;
      bit          dual;
      int unsigned zc;
      index = cases[i];
      dual  = field(index, FDual) != 0;
      zc    = field(index, FZc);
      for (int unsigned c = 2; c < cols + 2; c++) begin
        bit active;
        active = 1'b0;
        for (int unsigned j = 0; j < zc; j++) begin
          active |= exp_mem[index][c-2][j*8+:8] != '0;
        end
        for (int unsigned h = 0; h < 2; h++) begin
          if ((!dual || h == field(index, FHalf)) && ch_active[slot][h][c] !== active) begin
            errors++;
            $error("case %0d: column %0d half %0d activity %b", index, c, h, ch_active[slot][h][c]);
          end
        end
      end
    end
  endtask

  // flip a bit of one slot word
  bit          flip_slot;
  int unsigned flip_bank;
  int unsigned flip_addr;
  int unsigned flip_bit;
  event        flip_now;

  for (genvar s = 0; s < 2; s++) begin : g_flip_slot
    for (genvar b = 0; b < NumBanks; b++) begin : g_flip_bank
      always @(flip_now) begin
        if (flip_slot == s && flip_bank == b) begin
          u_dut.u_buf.g_slot[s].g_bank[b].u_ram.flip_bit(flip_addr, flip_bit);
        end
      end
    end
  end

  task automatic flip(bit slot, int unsigned bank, int unsigned addr, int unsigned bit_index);
    if (bank >= NumBanks) $fatal(1, "flip reaches banks 0 to %0d only", NumBanks - 1);
    flip_slot = slot;
    flip_bank = bank;
    flip_addr = addr;
    flip_bit  = bit_index;
    ->flip_now;
    #0;
  endtask

  task automatic read_one(bit slot, int unsigned col, logic [ChBits-1:0] want, bit with_err);
    want_group     = 99;
    want_err       = with_err;
    want_mask      = '1;
    want_cols[col] = want;
    @(negedge clk);
    ch_rd_en   = 1'b1;
    ch_rd_slot = slot;
    ch_rd_col  = ColWidth'(col);
    @(negedge clk);
    ch_rd_en = 1'b0;
    repeat (ChReadLatency + 2) @(negedge clk);
  endtask

  // HARQ write client model, requests answered in order
  typedef struct {
    mnc_addr_t       addr;
    int unsigned     len;
    bit              job;
    bit              err;
    int unsigned     beats;
    longint unsigned due;
  } wreq_t;

  wreq_t                 wreqs                 [         $];
  wreq_t                 wresps                [         $];
  logic            [7:0] wmem                  [mnc_addr_t];
  int unsigned           wb_ready_percent = 60;
  bit                    wb_err_next = 1'b0;
  int unsigned           wb_beats = 0;
  longint unsigned       wb_first_beat_cycle;
  longint unsigned       wb_last_beat_cycle;
  mnc_load_done_t        wb_dones              [         $];

  always @(negedge clk) begin
    wb_req_ready  = $urandom_range(99) < wb_ready_percent;
    wb_data_ready = wreqs.size() != 0 && $urandom_range(99) < wb_ready_percent;
    wb_done_ready = $urandom_range(99) < ready_percent;
    wb_resp_valid = wresps.size() != 0 && cycle >= wresps[0].due;
    wb_resp       = '0;
    if (wresps.size() != 0) begin
      wb_resp.job = wresps[0].job;
      wb_resp.err = wresps[0].err;
    end
  end

  always @(negedge clk) begin
    #1;
    if (rst_n && wb_req_valid && wb_req_ready) begin
      wreq_t w;
      w.addr      = wb_req.addr;
      w.len       = int'(wb_req.len);
      w.job       = wb_req.job;
      w.err       = wb_err_next;
      w.beats     = 0;
      w.due       = 0;
      wb_err_next = 1'b0;
      if (w.addr[3:0] != '0 || w.len == 0) begin
        errors++;
        $error("write-back request %h/%0d is not aligned or empty", w.addr, w.len);
      end
      wreqs.push_back(w);
    end
    if (rst_n && wb_data_valid && wb_data_ready) begin
      if (wreqs.size() == 0) begin
        errors++;
        $error("write-back data beat with no request");
      end else begin
        int unsigned num_beats;
        num_beats = (wreqs[0].len + 15) / 16;
        for (int unsigned i = 0; i < 16; i++) begin
          int unsigned offset;
          offset = wreqs[0].beats * 16 + i;
          if (offset < wreqs[0].len) begin
            wmem[wreqs[0].addr+mnc_addr_t'(offset)] = wb_data.data[i*8+:8];
          end
        end
        if (wb_data.last !== (wreqs[0].beats == num_beats - 1)) begin
          errors++;
          $error("write-back beat %0d of %0d: last %b", wreqs[0].beats, num_beats, wb_data.last);
        end
        if (wb_beats == 0) wb_first_beat_cycle = cycle;
        wb_last_beat_cycle = cycle;
        wb_beats++;
        wreqs[0].beats++;
        if (wreqs[0].beats == num_beats) begin
          wreq_t w;
          w     = wreqs.pop_front();
          w.due = cycle + longint'($urandom_range(60, 2));
          wresps.push_back(w);
        end
      end
    end
    if (rst_n && wb_resp_valid && wb_resp_ready) begin
      void'(wresps.pop_front());
    end
    if (rst_n && wb_done_valid && wb_done_ready) begin
      wb_dones.push_back(wb_done);
    end
  end

  // decoder reads of random columns while a write-back runs
  bit hammer_on = 1'b0;

  task automatic hammer(bit slot, int unsigned cols);
    while (hammer_on) begin
      @(negedge clk);
      ch_rd_en   = $urandom_range(99) < 70;
      ch_rd_slot = slot;
      ch_rd_col  = ColWidth'($urandom_range(cols + 1, 2));
    end
    ch_rd_en = 1'b0;
    repeat (ChReadLatency + 1) @(negedge clk);
  endtask

  function automatic logic [7:0] want_byte(int unsigned index, int unsigned k);
    int unsigned zc;
    zc = field(index, FZc);
    return exp_mem[index][k/zc][(k%zc)*8+:8];
  endfunction

  int unsigned wb_count = 0;
  int unsigned wb_checked = 0;
  int unsigned wb_bytes_checked = 0;

  task automatic wb_start(int unsigned index, bit slot, bit job, output mnc_addr_t addr);
    mnc_blk_cmd_t cmd;
    addr = StoreBase + (mnc_addr_t'(wb_count) << 16);
    wb_count++;
    cmd            = '0;
    cmd.job        = job;
    cmd.cb         = CbWidth'(index);
    cmd.bg         = field(index, FBg) == 2;
    cmd.zc         = ZcWidth'(field(index, FZc));
    cmd.kprime     = KWidth'(field(index, FKprime));
    cmd.filler     = KWidth'(field(index, FFiller));
    cmd.e          = EWidth'(field(index, FE));
    cmd.ncb        = NcbWidth'(field(index, FNcb));
    cmd.qm         = 4'(field(index, FQm));
    cmd.slot       = slot;
    cmd.half       = field(index, FHalf) != 0;
    cmd.dual       = field(index, FDual) != 0;
    cmd.harq_store = 1'b1;
    cmd.harq_addr  = addr;
    @(negedge clk);
    wb_cmd       = cmd;
    wb_cmd_valid = 1'b1;
    #1;
    while (!wb_cmd_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    wb_cmd_valid = 1'b0;
  endtask

  task automatic wb_check(int unsigned index, bit slot, bit job, mnc_addr_t addr,
                          mnc_stage_e status, mnc_fault_e kind);
    mnc_load_done_t done;
    int unsigned    ncb;
    int unsigned    bad;
    bit             half;
    while (wb_dones.size() == 0) @(negedge clk);
    done = wb_dones.pop_front();
    half = field(index, FDual) != 0 && field(index, FHalf) != 0;
    if (done.job != job || done.cb != CbWidth'(index) || done.slot != slot || done.half != half) begin
      errors++;
      $error("case %0d: wb_done names job %0d cb %0d slot %0d half %0d", index, done.job, done.cb,
             done.slot, done.half);
    end
    if (done.status != status || done.kind != kind) begin
      errors++;
      $error("case %0d: wb_done %s/%s, expected %s/%s", index, done.status.name(),
             done.kind.name(), status.name(), kind.name());
    end
    wb_checked++;
    if (status != StageOk) return;
    ncb = field(index, FNcb);
    wb_bytes_checked += ncb;
    bad = 0;
    for (int unsigned k = 0; k < ncb; k++) begin
      mnc_addr_t at;
      logic [7:0] got;
      at  = addr + mnc_addr_t'(k);
      got = wmem.exists(at) ? wmem[at] : 8'hxx;
      if (got !== want_byte(index, k)) begin
        if (bad < 8) begin
          $display("  case %0d byte %0d: got %h, expected %h", index, k, got, want_byte(index, k));
        end
        bad++;
      end
    end
    for (int unsigned k = ncb; k < (ncb + 15) / 16 * 16; k++) begin
      if (wmem.exists(addr + mnc_addr_t'(k))) bad++;
    end
    if (bad != 0) begin
      errors++;
      $error("case %0d: %0d write-back bytes differ", index, bad);
    end
  endtask

  // every block of a group written back while the decoder reads the same slot
  task automatic writeback_group(bit slot, int unsigned cases[$], bit job);
    mnc_addr_t addrs[$];
    hammer_on = 1'b1;
    fork
      hammer(slot, cols_of(cases[0]));
      begin
        foreach (cases[i]) begin
          mnc_addr_t addr;
          wb_start(cases[i], slot, job, addr);
          addrs.push_back(addr);
        end
        foreach (cases[i]) wb_check(cases[i], slot, job, addrs[i], StageOk, FaultNone);
        hammer_on = 1'b0;
      end
    join
  endtask

  // groups in file order, slots alternate so a check overlaps the next load
  int unsigned groups       [$] [$];
  int unsigned group_ids    [$];
  bit          wb_on = 1'b0;

  task automatic run_groups(int unsigned ids[$], int unsigned first_slot);
    int unsigned prev;
    bit          have_prev;
    bit          prev_slot;
    bit          prev_job;
    have_prev = 1'b0;
    foreach (ids[n]) begin
      int unsigned g;
      bit          slot;
      g    = ids[n];
      slot = 1'((first_slot + n) % 2);
      $display("%0t: group %0d into slot %0d", $time, g, slot);
      fork
        begin
          for (int unsigned i = 0; i < groups[g].size(); i++) begin
            load_case(groups[g][i], slot, 1'(g % 2));
          end
        end
        begin
          if (have_prev) begin
            check_group(group_ids[prev], prev_slot, groups[prev]);
            if (wb_on) writeback_group(prev_slot, groups[prev], prev_job);
          end
        end
      join
      have_prev = field(groups[g][0], FMode) == ModeNormal;
      prev      = g;
      prev_slot = slot;
      prev_job  = 1'(g % 2);
    end
    if (have_prev) begin
      check_group(group_ids[prev], prev_slot, groups[prev]);
      if (wb_on) writeback_group(prev_slot, groups[prev], prev_job);
    end
  endtask

  // One upset in the read-modify-write or the split of a load. The corrected word, the adder
  // and the split give a RETRY before the slot is used, one copy of a triplicated register
  // changes nothing. A split value is flipped with its parity, as a transient in the saturation
  // would leave it.
  typedef enum {
    UpsetBase,
    UpsetAdder,
    UpsetStage,
    UpsetClear,
    UpsetActivity,
    UpsetSplit,
    UpsetSplitCopy
  } load_upset_e;

  typedef logic [31:0][7:0] gran_t;

  gran_t                                         flip_gran;
  var type(u_dut.u_buf.u_stage.u_copy1.value_q)  flip_stage;
  var type(u_dut.u_buf.u_clear.u_copy2.value_q)  flip_clear;
  var type(u_dut.u_buf.u_activity.u_copy0.value_q) flip_activity;
  logic [127:0]                                  flip_beat;
  var type(u_dut.gather_vals)                    flip_split;
  var type(u_dut.u_wb.word_q)                    flip_word;

  task automatic upset_load(load_upset_e kind);
    int unsigned    index;
    bit             want_retry;
    mnc_load_done_t done;
    logic [1:0][1:0][NumColsMax-1:0] active_before;
    index      = groups[4][0];
    want_retry = kind inside {UpsetBase, UpsetAdder, UpsetSplit, UpsetSplitCopy};
    @(negedge clk);
    fork
      start_load(index, 1'b0, 1'b0);
      begin
        if (kind == UpsetClear) begin
          while (!u_dut.u_buf.clr_busy_q) @(negedge clk);
          repeat (3) @(negedge clk);
        end else if (kind == UpsetSplit) begin
          while (u_dut.state_q != mnc_ratrec_pkg::StRun || !u_dut.split_load) @(negedge clk);
        end else if (kind == UpsetSplitCopy) begin
          while (u_dut.state_q != mnc_ratrec_pkg::StRun || !u_dut.split_valid) @(negedge clk);
        end else begin
          repeat (30) @(negedge clk);
          while (!u_dut.u_buf.w_valid_q) @(negedge clk);
        end
        unique case (kind)
          UpsetBase: begin
            flip_gran = u_dut.u_buf.w_base_q ^ (gran_t'(1) << 26);
            force u_dut.u_buf.w_base_q = flip_gran;
          end
          UpsetAdder: begin
            flip_gran = u_dut.u_buf.w_gran_copy ^ (gran_t'(1) << 77);
            force u_dut.u_buf.w_gran_copy = flip_gran;
          end
          UpsetStage: begin
            flip_stage = ~u_dut.u_buf.u_stage.u_copy1.value_q;
            force u_dut.u_buf.u_stage.u_copy1.value_q = flip_stage;
          end
          UpsetClear: begin
            flip_clear = u_dut.u_buf.u_clear.u_copy2.value_q ^ (1 << 20);
            force u_dut.u_buf.u_clear.u_copy2.value_q = flip_clear;
          end
          UpsetActivity: begin
            while (dones.size() == 0) @(negedge clk);
            active_before = ch_active;
            flip_activity = u_dut.u_buf.u_activity.u_copy0.value_q ^ (1 << 40);
            force u_dut.u_buf.u_activity.u_copy0.value_q = flip_activity;
          end
          UpsetSplit: begin
            flip_split = u_dut.gather_vals;
            flip_split[0][0][0] = ~flip_split[0][0][0];
            flip_split[0][0][$bits(flip_split[0][0])-1] = ~flip_split[0][0][$bits(flip_split[0][0])-1];
            force u_dut.gather_vals = flip_split;
          end
          UpsetSplitCopy: begin
            flip_split = u_dut.split_copy_q.vals;
            flip_split[0][0][3] = ~flip_split[0][0][3];
            force u_dut.split_copy_q.vals = flip_split;
          end
        endcase
        @(posedge clk);
        #1;
        if (kind == UpsetActivity && ch_active !== active_before) begin
          errors++;
          $error("a flipped activity copy changed the column activity");
        end
        release u_dut.u_buf.w_base_q;
        release u_dut.u_buf.w_gran_copy;
        release u_dut.u_buf.u_stage.u_copy1.value_q;
        release u_dut.u_buf.u_clear.u_copy2.value_q;
        release u_dut.u_buf.u_activity.u_copy0.value_q;
        release u_dut.gather_vals;
        release u_dut.split_copy_q.vals;
      end
    join
    while (dones.size() == 0) @(negedge clk);
    done = dones.pop_front();
    if (want_retry && (done.status != StageRetry || done.kind != FaultEccUncorr)) begin
      errors++;
      $error("%s upset: load_done %s/%s, expected a RETRY", kind.name(), done.status.name(),
             done.kind.name());
    end
    if (!want_retry && done.status != StageOk) begin
      errors++;
      $error("%s upset: load_done %s", kind.name(), done.status.name());
    end
    if (want_retry) load_case(index, 1'b0, 1'b0);
    check_group(group_ids[4], 1'b0, groups[4]);
  endtask

  // one upset in the write-back read word or funnel bytes gives a RETRY of the write-back
  typedef enum {
    UpsetOut,
    UpsetCur,
    UpsetAcc,
    UpsetWord
  } wb_upset_e;

  task automatic upset_wb(wb_upset_e kind);
    mnc_addr_t   addr;
    int unsigned index;
    index = groups[4][0];
    fork
      wb_start(index, 1'b0, 1'b0, addr);
      begin
        repeat (5) @(negedge clk);
        unique case (kind)
          UpsetOut: begin
            while (!u_dut.u_wb.out_valid_q) @(negedge clk);
            flip_beat = u_dut.u_wb.out_data_q ^ (128'(1) << 45);
            force u_dut.u_wb.out_data_q = flip_beat;
          end
          UpsetCur: begin
            while (!u_dut.u_wb.cur_valid_q || u_dut.u_wb.cur_end_q < u_dut.u_wb.fill_q + 2) begin
              @(negedge clk);
            end
            flip_gran = u_dut.u_wb.cur_q ^ gran_t'(8'h10);
            force u_dut.u_wb.cur_q = flip_gran;
          end
          UpsetAcc: begin
            while (u_dut.u_wb.fill_q == 0) @(negedge clk);
            flip_beat = u_dut.u_wb.acc_q ^ 128'(8'h02);
            force u_dut.u_wb.acc_q = flip_beat;
          end
          UpsetWord: begin
            while (!u_dut.u_wb.word_valid_q) @(negedge clk);
            flip_word = u_dut.u_wb.word_q ^ (type(flip_word)'(1) << 91);
            force u_dut.u_wb.word_q = flip_word;
          end
        endcase
        @(posedge clk);
        #1;
        release u_dut.u_wb.out_data_q;
        release u_dut.u_wb.cur_q;
        release u_dut.u_wb.acc_q;
        release u_dut.u_wb.word_q;
      end
    join
    wb_check(index, 1'b0, 1'b0, addr, StageRetry, FaultParity);
    wb_start(index, 1'b0, 1'b0, addr);
    wb_check(index, 1'b0, 1'b0, addr, StageOk, FaultNone);
  endtask

  // Chunk-write events in two cycles in a row while the decoder's go out. The second finds its
  // register full and is counted in the event sent with it. The forced decoder flags hold for a
  // third cycle, because a register keeps a released value until its next clock.
  int unsigned more_corrected_seen = 0;
  int unsigned more_uncorrectable_seen = 0;

  always @(negedge clk) begin
    #1;
    if (rst_n && err.valid) begin
      more_corrected_seen += int'(err.more_corrected);
      more_uncorrectable_seen += int'(err.more_uncorrectable);
    end
  end

  task automatic more_events();
    int unsigned corrected_before;
    int unsigned more_before;
    corrected_before = corrected_events;
    more_before      = more_corrected_seen;
    @(negedge clk);
    force u_dut.u_buf.out_valid_q = 1'b1;
    force u_dut.u_buf.out_corrected_q = 1'b1;
    force u_dut.u_buf.load_corrected = 1'b1;
    repeat (2) @(negedge clk);
    release u_dut.u_buf.out_valid_q;
    release u_dut.u_buf.out_corrected_q;
    release u_dut.u_buf.load_corrected;
    repeat (4) @(negedge clk);
    if (corrected_events - corrected_before != 4 || more_corrected_seen - more_before != 1) begin
      errors++;
      $error("five events in three cycles: %0d sent and %0d counted, expected 4 and 1",
             corrected_events - corrected_before, more_corrected_seen - more_before);
    end
  endtask

  // The forwarded sum is upset in the cycle a chunk reads it. Case 23 has chunks that read the
  // word written just before them. The load ends RETRY and the group is loaded again.
  localparam int unsigned ForwardCase = 23;

  task automatic upset_forward();
    int unsigned    g;
    bit             flipped;
    mnc_load_done_t done;
    g       = field(ForwardCase, FGroup);
    flipped = 1'b0;
    foreach (groups[g][i]) begin
      if (groups[g][i] != ForwardCase) begin
        load_case(groups[g][i], 1'b1, 1'b0);
        continue;
      end
      @(negedge clk);
      fork
        start_load(ForwardCase, 1'b1, 1'b0);
        begin
          while (!(u_dut.u_buf.r_valid_q && u_dut.u_buf.r_from_last_q) && dones.size() == 0)
            @(negedge clk);
          if (dones.size() == 0) begin
            flip_gran = u_dut.u_buf.last_gran_q ^ (gran_t'(1) << 100);
            force u_dut.u_buf.last_gran_q = flip_gran;
            flipped = 1'b1;
            @(posedge clk);
            #1;
            release u_dut.u_buf.last_gran_q;
          end
        end
      join
      while (dones.size() == 0) @(negedge clk);
      done = dones.pop_front();
      if (!flipped) begin
        errors++;
        $error("case %0d: no chunk read the forwarded sum", ForwardCase);
      end else if (done.status != StageRetry || done.kind != FaultEccUncorr) begin
        errors++;
        $error("forwarded sum upset: load_done %s/%s, expected a RETRY", done.status.name(),
               done.kind.name());
      end
      load_case(ForwardCase, 1'b1, 1'b0);
    end
    check_group(group_ids[g], 1'b1, groups[g]);
  endtask

  initial begin
    int unsigned ids[$];
    int unsigned last_index;
    int unsigned corrected_before;
    int unsigned uncorrectable_before;
    bit          rate_target;
    int unsigned rate_judged;
    int unsigned rate_missed;

    // the rate tests judge 16 LLRs a cycle at Zc 16 and above, the plain runs only print it
    rate_target = $test$plusargs("rate_target");
    rate_judged = 0;
    rate_missed = 0;

    load_cmd_valid = 1'b0;
    load_cmd       = '0;
    wb_cmd_valid   = 1'b0;
    wb_cmd         = '0;
    abort_job      = '0;
    ch_rd_en       = 1'b0;
    ch_rd_slot     = 1'b0;
    ch_rd_col      = '0;
    read_vectors();

    for (int unsigned i = 0; i < num_cases; i++) begin
      int unsigned g;
      g = field(i, FGroup);
      // a gap in the group numbers leaves an empty group, so no case is dropped
      while (groups.size() <= g) begin
        int unsigned empty[$];
        groups.push_back(empty);
        group_ids.push_back(groups.size() - 1);
      end
      if (fits(i)) groups[g].push_back(i);
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // every group with random gaps and backpressure, each written back after its check
    wb_on = 1'b1;
    foreach (groups[g]) begin
      if (groups[g].size() != 0) ids.push_back(g);
    end
    run_groups(ids, 0);
    wb_on = 1'b0;

    // a load after the failed and aborted streams
    ids   = '{0, 4};
    run_groups(ids, 1);

    // write response with err, group 4 is in slot 0
    begin
      mnc_addr_t addr;
      wb_err_next = 1'b1;
      wb_start(groups[4][0], 1'b0, 1'b0, addr);
      wb_check(groups[4][0], 1'b0, 1'b0, addr, StageFatal, FaultSlvErr);
    end

    // corrected and uncorrectable words through the decoder port, group 4 is in slot 0
    last_index           = groups[4][0];
    corrected_before     = corrected_events;
    uncorrectable_before = uncorrectable_events;
    flip(1'b0, 0, 5, 17);
    read_one(1'b0, 7, want_column(last_index, 7), 1'b0);
    flip(1'b0, 0, 5, 200);
    read_one(1'b0, 7, want_column(last_index, 7), 1'b1);
    repeat (4) @(negedge clk);
    if (corrected_events != corrected_before + 1 ||
        uncorrectable_events != uncorrectable_before + 1) begin
      errors++;
      $error("memory error events: %0d corrected, %0d uncorrectable, expected one each",
             corrected_events - corrected_before, uncorrectable_events - uncorrectable_before);
    end

    // the double error read by a write-back
    begin
      mnc_addr_t addr;
      uncorrectable_before = uncorrectable_events;
      wb_start(last_index, 1'b0, 1'b0, addr);
      wb_check(last_index, 1'b0, 1'b0, addr, StageFatal, FaultEccUncorr);
      if (uncorrectable_events != uncorrectable_before + 1) begin
        errors++;
        $error("write-back read: %0d uncorrectable events, expected one",
               uncorrectable_events - uncorrectable_before);
      end
    end

    // One decoder read with words of six banks (four at 96 lanes) corrected, more than one event
    // carries, then one with three of them uncorrectable. Every word must be counted.
    begin
      int unsigned words_corrected;
      int unsigned words_uncorrectable;
      int unsigned flipped;
      flipped             = (NumBanks < 6) ? NumBanks : 6;
      words_corrected     = corrected_events + more_corrected_seen;
      words_uncorrectable = uncorrectable_events + more_uncorrectable_seen;
      for (int unsigned bank = 0; bank < flipped; bank++) flip(1'b0, bank, 6, 11 + bank);
      read_one(1'b0, 8, want_column(last_index, 8), 1'b0);
      repeat (4) @(negedge clk);
      if (corrected_events + more_corrected_seen - words_corrected != flipped ||
          uncorrectable_events + more_uncorrectable_seen != words_uncorrectable) begin
        errors++;
        $error("%0d corrected words in one read: %0d corrected and %0d uncorrectable counted",
               flipped, corrected_events + more_corrected_seen - words_corrected,
               uncorrectable_events + more_uncorrectable_seen - words_uncorrectable);
      end
      words_corrected     = corrected_events + more_corrected_seen;
      words_uncorrectable = uncorrectable_events + more_uncorrectable_seen;
      for (int unsigned bank = 1; bank < 4; bank++) flip(1'b0, bank, 6, 100 + bank);
      read_one(1'b0, 8, want_column(last_index, 8), 1'b1);
      repeat (4) @(negedge clk);
      if (corrected_events + more_corrected_seen - words_corrected != flipped - 3 ||
          uncorrectable_events + more_uncorrectable_seen - words_uncorrectable != 3) begin
        errors++;
        $error("%0d corrected and three uncorrectable words in one read: %0d and %0d counted",
               flipped - 3, corrected_events + more_corrected_seen - words_corrected,
               uncorrectable_events + more_uncorrectable_seen - words_uncorrectable);
      end
    end

    // reset in the middle of a load, then a command in the first cycle after it
    begin
      int unsigned index;
      int unsigned sent_before;
      index = groups[4][0];
      @(negedge clk);
      sent_before = beats_sent;
      start_load(index, 1'b0, 1'b0);
      while (beats_sent < sent_before + 20) @(negedge clk);
      rst_n     = 1'b0;
      dma_reset = 1'b1;
      repeat (3) begin
        @(negedge clk);
        #1;
        if (load_cmd_ready || load_done_valid || llr_req_valid || llr_data_ready) begin
          errors++;
          $error("a port is active in reset");
        end
      end
      expect_req.delete();
      expect_harq.delete();
      harq_streams.delete();
      streams.delete();
      dones.delete();
      dma_reset = 1'b0;
      rst_n     = 1'b1;
      start_load(index, 1'b0, 1'b0);
      while (dones.size() == 0) @(negedge clk);
      if (dones.pop_front().status != StageOk) begin
        errors++;
        $error("load after reset failed");
      end
      check_group(group_ids[4], 1'b0, groups[4]);
    end

    // abort in the middle of a write-back, then a write-back of the same block
    begin
      mnc_addr_t   addr;
      int unsigned index;
      int unsigned beats_before;
      index        = groups[4][0];
      beats_before = wb_beats;
      wb_start(index, 1'b0, 1'b1, addr);
      while (wb_beats < beats_before + 40) @(negedge clk);
      abort_job[1] = 1'b1;
      #1;
      while (!idle_job[1]) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      abort_job[1] = 1'b0;
      if (wb_beats != beats_before + (field(
          index, FNcb
        ) + 15) / 16 || wreqs.size() != 0 || wresps.size() != 0) begin
        errors++;
        $error("abort: %0d of %0d beats sent, %0d requests open", wb_beats - beats_before, (field(
               index, FNcb) + 15) / 16, wreqs.size() + wresps.size());
      end
      repeat (5) @(negedge clk);
      if (wb_dones.size() != 0) begin
        errors++;
        $error("wb_done after abort");
      end
      wb_start(index, 1'b0, 1'b0, addr);
      wb_check(index, 1'b0, 1'b0, addr, StageOk, FaultNone);
    end

    // A load of the slot that an aborted write-back gave up, while the write-back still sends its
    // zero beats. The slot is free from the abort on, and its block must load as usual.
    begin
      mnc_addr_t   addr;
      int unsigned index;
      int unsigned beats_before;
      bit          overlap;
      index        = groups[4][0];
      beats_before = wb_beats;
      overlap      = 1'b0;
      wb_start(index, 1'b0, 1'b1, addr);
      while (wb_beats < beats_before + 20) @(negedge clk);
      wb_ready_percent = 5;
      abort_job[1]     = 1'b1;
      @(negedge clk);
      abort_job[1] = 1'b0;
      fork
        load_case(index, 1'b0, 1'b0);
        while (!overlap && u_dut.u_wb.active_q) begin
          @(negedge clk);
          overlap = u_dut.u_wb.active_q && u_dut.state_q != mnc_ratrec_pkg::StIdle;
        end
      join
      wb_ready_percent = 60;
      if (!overlap) begin
        errors++;
        $error("the load did not start while the aborted write-back sent its beats");
      end
      #1;
      while (!idle_job[1]) begin
        @(negedge clk);
        #1;
      end
      repeat (5) @(negedge clk);
      if (wreqs.size() != 0 || wresps.size() != 0 || wb_dones.size() != 0) begin
        errors++;
        $error("aborted write-back: %0d requests open and %0d wb_done", wreqs.size() +
               wresps.size(), wb_dones.size());
      end
      check_group(group_ids[4], 1'b0, groups[4]);
    end

    // reset in the middle of a write-back, then the same block from the first cycle after it
    begin
      mnc_addr_t   addr;
      int unsigned index;
      int unsigned beats_before;
      index        = groups[4][0];
      beats_before = wb_beats;
      wb_start(index, 1'b0, 1'b0, addr);
      while (wb_beats < beats_before + 20) @(negedge clk);
      rst_n = 1'b0;
      repeat (3) begin
        @(negedge clk);
        #1;
        if (wb_cmd_ready || wb_done_valid || wb_req_valid || wb_data_valid || wb_resp_ready) begin
          errors++;
          $error("a write-back port is active in reset");
        end
      end
      wreqs.delete();
      wresps.delete();
      wb_dones.delete();
      rst_n = 1'b1;
      wb_start(index, 1'b0, 1'b0, addr);
      wb_check(index, 1'b0, 1'b0, addr, StageOk, FaultNone);
    end

    // write-back of the lower half while the upper half of the same slot loads, at Zc 104 or, in
    // the 96-lane build, at Zc 40
    begin
      mnc_addr_t   addr;
      int unsigned g;
      g = (groups[9].size() == 2) ? 9 : 28;
      load_case(groups[g][0], 1'b1, 1'b0);
      fork
        load_case(groups[g][1], 1'b1, 1'b0);
        begin
          wb_start(groups[g][0], 1'b1, 1'b0, addr);
          wb_check(groups[g][0], 1'b1, 1'b0, addr, StageOk, FaultNone);
        end
      join
      check_group(group_ids[g], 1'b1, groups[g]);
    end

    // directed register upsets
    upset_load(UpsetBase);
    upset_load(UpsetAdder);
    upset_load(UpsetStage);
    upset_load(UpsetClear);
    upset_load(UpsetActivity);
    upset_load(UpsetSplit);
    upset_load(UpsetSplitCopy);
    upset_forward();
    upset_wb(UpsetOut);
    upset_wb(UpsetCur);
    upset_wb(UpsetAcc);
    upset_wb(UpsetWord);
    more_events();

    // full rate, no gaps and no backpressure
    gap_percent   = 0;
    ready_percent = 100;
    foreach (groups[g]) begin
      int unsigned index;
      bit          single;
      if (groups[g].size() == 0) continue;
      index  = groups[g][0];
      single = groups[g].size() == 1 && field(index, FMode) == ModeNormal;
      if (single) begin
        longint unsigned cycles;
        int unsigned     beats;
        real             rate;
        int unsigned     one    [$];
        string           note;
        one = '{g};
        run_groups(one, 0);
        beats  = (field(index, FE) + 15) / 16 - EarlyBeats;
        cycles = last_beat_cycle - first_beat_cycle + 1;
        rate   = 16.0 * real'(beats) / real'(cycles);
        note   = "";
        if (field(index, FZc) >= 16 && cycles > longint'(beats)) begin
          note = ", below one beat a cycle";
        end
        if (rate_target) begin
          if (field(index, FZc) < 16) begin
            note = ", no target below Zc 16";
          end else begin
            note = (cycles <= longint'(beats)) ? ", target 16.00, met" : ", target 16.00, MISSED";
            rate_judged++;
            if (cycles > longint'(beats)) rate_missed++;
          end
        end
        $display(
          "rate: case %0d Zc %0d Qm %0d E %0d: %0d beats in %0d cycles, %0.2f LLRs a cycle%s",
          index, field(index, FZc), field(index, FQm), field(index, FE), beats, cycles, rate, note);
        $display("load: case %0d, %0d cycles from command to done", index, done_cycle - cmd_cycle);
      end
    end

    if (rate_target && (rate_judged == 0 || rate_missed != 0)) begin
      errors++;
      $error("16 LLRs a cycle missed in %0d of %0d cases at Zc 16 and above", rate_missed,
             rate_judged);
    end

    // write-back rate, no decoder reads and no backpressure, on the last group loaded
    begin
      mnc_addr_t   addr;
      int unsigned index;
      int unsigned beats_before;
      wb_ready_percent = 100;
      foreach (groups[g]) begin
        if (groups[g].size() == 0) continue;
        index = groups[g][0];
        if (groups[g].size() == 1 && field(
            index, FMode
          ) == ModeNormal && field(
            index, FZc
          ) inside {2, 16, 52, 104, 384}) begin
          int unsigned one[$];
          one = '{g};
          run_groups(one, 0);
          beats_before = wb_beats;
          wb_beats     = 0;
          wb_start(index, 1'b0, 1'b0, addr);
          wb_check(index, 1'b0, 1'b0, addr, StageOk, FaultNone);
          $display("writeback: case %0d Zc %0d Ncb %0d: %0d beats in %0d cycles", index, field(
                   index, FZc), field(index, FNcb), wb_beats,
                   wb_last_beat_cycle - wb_first_beat_cycle + 1);
          wb_beats += beats_before;
        end
      end
    end

    if (wb_req_valid || wb_data_valid || wb_done_valid || !idle_job[0] || !idle_job[1]) begin
      errors++;
      $error("write-back still active at the end");
    end
    $display("%0d column reads checked, %0d differ", reads_checked, read_errors);
    $display("%0d write-backs checked, %0d bytes compared", wb_checked, wb_bytes_checked);
    if (errors == 0) begin
      $display("PASS %s", rate_target ? "ratrec_rate" : "ratrec");
    end else begin
      $display("FAIL %s: %0d errors", rate_target ? "ratrec_rate" : "ratrec", errors);
    end
    $finish;
  end

endmodule
