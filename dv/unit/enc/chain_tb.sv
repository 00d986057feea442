module tb;
  import mnc_pkg::*;

  localparam mnc_cfg_t Cfg = MncCfgCodec;
  localparam int unsigned ZMax = Cfg.ZMax;
  localparam int unsigned RmFields = 16;
  localparam int unsigned MaxJobs = 32;
  localparam int unsigned MaxBeats = 2048;
  localparam int unsigned ImageWords = 1024;
  localparam int unsigned SetBits = 12;
  localparam longint unsigned WatchdogCycles = 400_000;
  localparam string CaseDir = "dv/tests/cases/enc";
  localparam string ImageFile = "dv/tests/cases/sched/sched_image.hex";

  typedef logic [ZMax-1:0] col_bits_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  // random gaps for the stimulus processes, drawn once a cycle here, because the Verilator
  // build stalled in waiting loops that drew their own values
  logic [4:0] gap = '0;

  always @(posedge clk) begin
    gap <= 5'($urandom_range(0, 31));
  end

  // reset falls after time zero so that it is an edge also from a random start state
  initial #1 rst_n = 1'b0;

  // encoder, rate matcher and the column stream between them
  logic             enc_cmd_valid;
  logic             enc_cmd_ready;
  mnc_blk_cmd_t     enc_cmd;
  logic             enc_done_valid;
  logic             enc_done_ready;
  mnc_load_done_t   enc_done;
  logic             info_valid;
  logic             info_ready;
  mnc_col_t         info_col;
  col_bits_t        info_bits;
  logic             cw_valid;
  logic             cw_ready;
  mnc_col_t         cw_col;
  col_bits_t        cw_bits;
  logic             sched_cmd_valid;
  logic             sched_cmd_ready;
  mnc_sched_cmd_t   sched_cmd;
  logic             edge_valid;
  logic             edge_ready;
  mnc_edge_t        edge_out;
  logic             rm_cmd_valid;
  logic             rm_cmd_ready;
  mnc_blk_cmd_t     rm_cmd;
  logic             rm_done_valid;
  logic             rm_done_ready;
  mnc_unload_done_t rm_done;
  logic             req_valid;
  logic             req_ready;
  mnc_dma_req_t     req;
  logic             data_valid;
  logic             data_ready;
  mnc_dma_wdata_t   data;
  logic             resp_valid;
  logic             resp_ready;
  mnc_dma_wresp_t   resp;
  logic [1:0]       abort_job;
  logic [1:0]       enc_idle_job;
  logic [1:0]       rm_idle_job;
  mnc_err_t         enc_err;
  mnc_err_t         rm_err;

  mnc_enc #(
    .Cfg(Cfg)
  ) u_enc (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .cmd_valid_i      (enc_cmd_valid),
    .cmd_ready_o      (enc_cmd_ready),
    .cmd_i            (enc_cmd),
    .done_valid_o     (enc_done_valid),
    .done_ready_i     (enc_done_ready),
    .done_o           (enc_done),
    .info_valid_i     (info_valid),
    .info_ready_o     (info_ready),
    .info_col_i       (info_col),
    .info_bits_i      (info_bits),
    .cw_valid_o       (cw_valid),
    .cw_ready_i       (cw_ready),
    .cw_col_o         (cw_col),
    .cw_bits_o        (cw_bits),
    .sched_cmd_valid_o(sched_cmd_valid),
    .sched_cmd_ready_i(sched_cmd_ready),
    .sched_cmd_o      (sched_cmd),
    .edge_valid_i     (edge_valid),
    .edge_ready_o     (edge_ready),
    .edge_i           (edge_out),
    .abort_job_i      (abort_job),
    .idle_job_o       (enc_idle_job),
    .err_o            (enc_err)
  );

  mnc_ratmatch #(
    .Cfg(Cfg)
  ) u_rm (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .cmd_valid_i     (rm_cmd_valid),
    .cmd_ready_o     (rm_cmd_ready),
    .cmd_i           (rm_cmd),
    .done_valid_o    (rm_done_valid),
    .done_ready_i    (rm_done_ready),
    .done_o          (rm_done),
    .cw_valid_i      (cw_valid),
    .cw_ready_o      (cw_ready),
    .cw_col_i        (cw_col),
    .cw_bits_i       (cw_bits),
    .out_req_valid_o (req_valid),
    .out_req_ready_i (req_ready),
    .out_req_o       (req),
    .out_data_valid_o(data_valid),
    .out_data_ready_i(data_ready),
    .out_data_o      (data),
    .out_resp_valid_i(resp_valid),
    .out_resp_ready_o(resp_ready),
    .out_resp_i      (resp),
    .abort_job_i     (abort_job),
    .idle_job_o      (rm_idle_job),
    .err_o           (rm_err)
  );

  // cases and schedule image
  logic [31:0]  fields[MaxJobs*RmFields];
  logic [127:0] image[ImageWords];
  int unsigned  num_jobs;
  int unsigned  section_base[2];
  int unsigned  num_layers[2];
  bit           perf;
  bit           out_upsets;

  function automatic int unsigned field(int unsigned index, int unsigned name);
    return fields[index*RmFields+name];
  endfunction

  function automatic int unsigned kb_of(int unsigned index);
    return field(index, 0) == 2 ? InfoColsBg2 : InfoColsBg1;
  endfunction

  function automatic mnc_addr_t base_of(int unsigned index);
    return mnc_addr_t'(40'h20_0000_0000) + mnc_addr_t'(index) * mnc_addr_t'(40'h100_0000);
  endfunction

  initial begin
    for (int i = 0; i < MaxJobs * RmFields; i++) begin
      fields[i] = '0;
    end
    $readmemh({CaseDir, "/rm_cases.hex"}, fields);
    num_jobs = 0;
    while (num_jobs < MaxJobs && fields[num_jobs*RmFields] inside {1, 2}) begin
      num_jobs++;
    end
    if (num_jobs == 0) begin
      $fatal(1, "no cases read from %s", CaseDir);
    end
    $readmemh(ImageFile, image);
    if (image[0][31:0] != 32'h5343_4E4D) begin
      $fatal(1, "schedule image has no magic word");
    end
    num_layers[0]   = image[0][71:64];
    num_layers[1]   = image[0][79:72];
    section_base[0] = 1;
    section_base[1] = 1 + image[0][71:64] + image[0][95:80];
    perf = $test$plusargs("perf");
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == 3) begin
      rst_n <= 1'b1;
    end
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: encode chain test did not finish");
    end
  end

  // schedule model, one pass of the image per command
  int unsigned pass_count = 0;

  // valid falls only in a gap, never by a second assignment in the cycle that raises it again
  task automatic send_edge(mnc_edge_t value);
    while (!perf && gap[2:0] == 0) begin
      edge_valid <= 1'b0;
      @(posedge clk);
    end
    edge_valid <= 1'b1;
    edge_out   <= value;
    do begin
      @(negedge clk);
    end while (!edge_ready);
    @(posedge clk);
  endtask

  initial begin
    sched_cmd_ready = 1'b0;
    edge_valid      = 1'b0;
    edge_out        = 'x;
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    forever begin
      mnc_sched_cmd_t pass_cmd;
      int unsigned    bg;
      int unsigned    ils;
      bit             inject;
      @(posedge clk);
      sched_cmd_ready <= perf || gap[3:2] == 0;
      @(negedge clk);
      if (!(sched_cmd_valid && sched_cmd_ready)) begin
        continue;
      end
      pass_cmd = sched_cmd;
      @(posedge clk);
      sched_cmd_ready <= 1'b0;
      bg       = pass_cmd.bg;
      ils      = zc_lift_set(pass_cmd.zc);
      inject   = 1'b0;
      pass_count++;
      for (int l = 0; l < num_layers[bg]; l++) begin
        logic [127:0] layer_word;
        int unsigned  degree;
        int unsigned  first;
        layer_word = image[section_base[bg]+l];
        degree     = layer_word[15:8];
        first      = layer_word[63:32];
        for (int k = 0; k < degree; k++) begin
          logic [127:0] edge_word;
          mnc_edge_t    value;
          edge_word         = image[section_base[bg]+num_layers[bg]+first+k];
          value             = '0;
          value.col         = edge_word[6:0];
          value.layer       = edge_word[13:8];
          value.shift       = ShiftWidth'(int'(edge_word[32+SetBits*ils+:SetBits]) % pass_cmd.zc);
          value.layer_first = k == 0;
          value.layer_last  = k == degree - 1;
          value.iter_last   = l == num_layers[bg] - 1 && k == degree - 1;
          // an uncorrectable schedule word ends the pass early
          if (inject && l == 6 && k == 1) begin
            value.err = 1'b1;
            send_edge(value);
            break;
          end
          send_edge(value);
        end
        if (inject && l == 6) begin
          break;
        end
      end
      edge_valid <= 1'b0;
      edge_out   <= 'x;
    end
  end

  // information columns of every block of every job
  initial begin
    info_valid = 1'b0;
    info_col   = 'x;
    info_bits  = 'x;
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    @(posedge clk);
    for (int i = 0; i < num_jobs; i++) begin
      for (int k = 0; k < field(i, 8); k++) begin
        col_bits_t cols[InfoColsBg1];
        $readmemh($sformatf("%s/rm_info_%02d_%0d.hex", CaseDir, i, k), cols, 0, kb_of(i) - 1);
        for (int c = 0; c < kb_of(i); c++) begin
          while (!perf && gap[1:0] == 0) begin
            info_valid <= 1'b0;
            @(posedge clk);
          end
          info_valid    <= 1'b1;
          info_col      <= '0;
          info_col.job  <= 1'(i % 2);
          info_col.cb   <= CbWidth'(k);
          info_col.col  <= ColWidth'(c);
          info_col.last <= c == kb_of(i) - 1;
          info_bits     <= cols[c];
          do begin
            @(negedge clk);
          end while (!info_ready);
          @(posedge clk);
        end
      end
    end
    info_valid <= 1'b0;
    info_col   <= 'x;
    info_bits  <= 'x;
  end

  function automatic mnc_blk_cmd_t block_cmd(int unsigned index, int unsigned block);
    mnc_blk_cmd_t value;
    value          = '0;
    value.job      = 1'(index % 2);
    value.cb       = CbWidth'(block);
    value.num_cb   = CbWidth'(field(index, 8));
    value.last_cb  = block == field(index, 8) - 1;
    value.bg       = field(index, 0) == 2;
    value.zc       = ZcWidth'(field(index, 1));
    value.ils      = 3'(field(index, 2));
    value.kprime   = KWidth'(field(index, 3));
    value.filler   = KWidth'(field(index, 4));
    value.ncb      = NcbWidth'(field(index, 5));
    value.k0       = NcbWidth'(field(index, 6));
    value.qm       = 4'(field(index, 7));
    value.e        = EWidth'(field(index, 10 + block));
    value.out_addr = base_of(index);
    return value;
  endfunction

  // encode commands, each waiting for its done record
  longint unsigned enc_start[int unsigned];
  int unsigned     enc_retries = 0;

  initial begin
    enc_cmd_valid = 1'b0;
    enc_cmd       = 'x;
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    @(posedge clk);
    for (int i = 0; i < num_jobs; i++) begin
      for (int k = 0; k < field(i, 8); k++) begin
        enc_cmd_valid <= 1'b1;
        enc_cmd       <= block_cmd(i, k);
        do begin
          @(negedge clk);
        end while (!enc_cmd_ready);
        @(posedge clk);
        enc_start[i*8+k] = cycle;
        enc_cmd_valid <= 1'b0;
        enc_cmd       <= 'x;
        do begin
          @(negedge clk);
        end while (!(enc_done_valid && enc_done_ready));
        @(posedge clk);
        // a block marked by an output parity failure is asked for again, as job control does
        if (out_upsets && enc_done.status == StageRetry && enc_done.kind == FaultParity &&
            enc_done.cb == CbWidth'(k)) begin
          enc_retries++;
          k--;
          continue;
        end
        if (enc_done.status != StageOk || enc_done.cb != CbWidth'(k)) begin
          $error("job %0d block %0d: encoder status %0d kind %0d", i, k, enc_done.status,
                 enc_done.kind);
          errors++;
        end
      end
    end
  end

  // rate-matching commands, sent ahead of the block's columns
  bit all_done = 1'b0;
  int unsigned blocks = 0;

  initial begin
    rm_cmd_valid = 1'b0;
    rm_cmd       = 'x;
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    @(posedge clk);
    for (int i = 0; i < num_jobs; i++) begin
      for (int k = 0; k < field(i, 8); k++) begin
        rm_cmd_valid <= 1'b1;
        rm_cmd       <= block_cmd(i, k);
        do begin
          @(negedge clk);
        end while (!rm_cmd_ready);
        @(posedge clk);
        rm_cmd_valid <= 1'b0;
        rm_cmd       <= 'x;
        do begin
          @(negedge clk);
        end while (!(rm_done_valid && rm_done_ready));
        @(posedge clk);
        if (rm_done.status != StageOk || rm_done.cb != CbWidth'(k)) begin
          $error("job %0d block %0d: rate matcher status %0d kind %0d", i, k, rm_done.status,
                 rm_done.kind);
          errors++;
        end
        if (perf) begin
          $display("encode and rate matching, bg%0d zc %0d E %0d Qm %0d: %0d cycles from the encode command to the done record",
                   field(i, 0), field(i, 1), field(i, 10 + k), field(i, 7), cycle - enc_start[i*8+k]);
        end
        blocks++;
      end
      repeat (4) @(posedge clk);
      check_job(i);
    end
    all_done = 1'b1;
  end

  // output fifo upsets
  bit          fifo_upsets;
  int unsigned fifo_flips = 0;
  int unsigned fifo_events = 0;
  int unsigned fifo_phase_flips[3];
  int unsigned entry_flips = 0;
  int unsigned control_flips = 0;
  int unsigned parity_events = 0;

  always @(posedge clk) begin
    enc_done_ready <= rst_n && (perf || $urandom_range(0, 1) != 0);
    rm_done_ready  <= rst_n && (perf || $urandom_range(0, 1) != 0);
    req_ready      <= rst_n && (perf || $urandom_range(0, 3) != 0);
    data_ready     <= rst_n && (perf || $urandom_range(0, 4) != 0);
    if (rst_n && (fifo_upsets || out_upsets) && enc_err.valid && enc_err.corrected &&
        !enc_err.uncorrectable && enc_err.kind == FaultTmr) begin
      fifo_events++;
    end else if (rst_n && out_upsets && enc_err.valid && enc_err.kind == FaultParity) begin
      parity_events++;
    end else if (rst_n && (enc_err.valid || rm_err.valid)) begin
      $error("memory or voting event without an upset");
      errors++;
    end
  end

  // One flip of the encoder's output fifo count or pointers a block, in turn while the block
  // is read, while it drains and while the stage is idle. The rate matcher must take the
  // restarted delivery as a replacement of the block.
  task flip_fifo(int unsigned place);
    logic [2:0] value;
    case (place / 3)
      0: begin
        value = u_enc.u_out.u_fifo.count_q;
        value[place%3] = ~value[place%3];
        force u_enc.u_out.u_fifo.count_q = value;
        release u_enc.u_out.u_fifo.count_q;
      end
      1: begin
        value = u_enc.u_out.u_fifo.wr_ptr_q;
        value[place%3] = ~value[place%3];
        force u_enc.u_out.u_fifo.wr_ptr_q = value;
        release u_enc.u_out.u_fifo.wr_ptr_q;
      end
      default: begin
        value = u_enc.u_out.u_fifo.rd_ptr_q;
        value[place%3] = ~value[place%3];
        force u_enc.u_out.u_fifo.rd_ptr_q = value;
        release u_enc.u_out.u_fifo.rd_ptr_q;
      end
    endcase
    fifo_flips++;
  endtask

  // With out_upsets, a flip while reading or draining goes into a bit of an entry that holds a
  // beat (header, header parity, data or parity of a segment), which must restart the block
  // or have it encoded and filled again, and a flip while idle goes into one copy of the
  // output stage's voted control registers.
  localparam int unsigned HeaderBits = $bits(mnc_col_t);
  localparam int unsigned OutSegs = (ZMax % 128 == 0) ? ZMax / 128 : 1;
  localparam int unsigned BeatBits = ZMax + HeaderBits + OutSegs + 1;

  typedef logic [BeatBits-1:0] beat_bits_t;

  function automatic int unsigned entry_bit(int unsigned place);
    case (place % 4)
      0: return ZMax + $urandom_range(0, HeaderBits - 1);
      1: return BeatBits - 1;
      2: return $urandom_range(0, ZMax - 1);
      default: return ZMax + HeaderBits + $urandom_range(0, OutSegs - 1);
    endcase
  endfunction

  task flip_entry();
    beat_bits_t  value;
    int unsigned count;
    int unsigned entry;
    int unsigned bit_index;
    count = int'(u_enc.u_out.u_fifo.count_q);
    if (count == 0) begin
      return;
    end
    entry     = (int'(u_enc.u_out.u_fifo.rd_ptr_q.index) + $urandom_range(0, count - 1)) % 4;
    bit_index = entry_bit(entry_flips);
    case (entry)
      0: begin
        value = u_enc.u_out.u_fifo.storage_q[0];
        value[bit_index] = ~value[bit_index];
        force u_enc.u_out.u_fifo.storage_q[0] = value;
        release u_enc.u_out.u_fifo.storage_q[0];
      end
      1: begin
        value = u_enc.u_out.u_fifo.storage_q[1];
        value[bit_index] = ~value[bit_index];
        force u_enc.u_out.u_fifo.storage_q[1] = value;
        release u_enc.u_out.u_fifo.storage_q[1];
      end
      2: begin
        value = u_enc.u_out.u_fifo.storage_q[2];
        value[bit_index] = ~value[bit_index];
        force u_enc.u_out.u_fifo.storage_q[2] = value;
        release u_enc.u_out.u_fifo.storage_q[2];
      end
      default: begin
        value = u_enc.u_out.u_fifo.storage_q[3];
        value[bit_index] = ~value[bit_index];
        force u_enc.u_out.u_fifo.storage_q[3] = value;
        release u_enc.u_out.u_fifo.storage_q[3];
      end
    endcase
    entry_flips++;
  endtask

  task flip_control();
    logic [63:0] value;
    int unsigned bit_index;
    bit_index = control_flips % $bits(u_enc.u_out.control);
    value = 64'(u_enc.u_out.u_control.u_copy1.value_q);
    value[bit_index] = ~value[bit_index];
    force u_enc.u_out.u_control.u_copy1.value_q = value;
    release u_enc.u_out.u_control.u_copy1.value_q;
    control_flips++;
  endtask

  function automatic int unsigned out_state();
    return int'(u_enc.u_out.control.state);
  endfunction

  initial begin
    int unsigned phase;
    fifo_upsets = $test$plusargs("fifo_upsets");
    out_upsets  = $test$plusargs("out_upsets");
    if ($bits(u_enc.u_out.u_fifo.storage_q[0]) != BeatBits || $bits(u_enc.u_out.control) > 64) begin
      $fatal(1, "output stage layout differs from the testbench's");
    end
    wait (rst_n === 1'b0);
    // a flipped entry at the head breaks the fifo's own stability rule on purpose
    if (out_upsets) begin
      $assertoff(0, u_enc.u_out.u_fifo.a_out_stable);
    end
    wait (rst_n === 1'b1);
    while (fifo_upsets || out_upsets) begin
      do begin
        @(negedge clk);
      end while (out_state() != 1);
      phase = fifo_flips % 3;
      case (phase)
        0: begin
          repeat ($urandom_range(2, 30)) @(negedge clk);
        end
        1: begin
          do begin
            @(negedge clk);
          end while (out_state() != 2);
          repeat ($urandom_range(0, 2)) @(negedge clk);
        end
        default: begin
          do begin
            @(negedge clk);
          end while (!(out_state() inside {0, 3}));
          repeat ($urandom_range(0, 3)) @(negedge clk);
        end
      endcase
      if (phase == 0 ? out_state() == 1 : phase == 1 ? out_state() == 2 :
          out_state() inside {0, 3}) begin
        fifo_phase_flips[phase]++;
        if (!out_upsets) begin
          flip_fifo((fifo_flips / 3) % 9);
        end else if (phase == 2) begin
          flip_control();
          fifo_flips++;
        end else begin
          flip_entry();
          fifo_flips++;
        end
      end
      do begin
        @(negedge clk);
      end while (!(out_state() inside {0, 3}));
    end
  end

  // memory behind the write client
  logic [7:0]   memory[mnc_addr_t];
  mnc_dma_req_t pending[$];
  int unsigned  responses_due[$];
  int unsigned  beat_in_req = 0;

  always @(posedge clk) begin
    if (rst_n && req_valid && req_ready) begin
      pending.push_back(req);
    end
    if (rst_n && data_valid && data_ready) begin
      if (pending.size() == 0) begin
        $error("data beat without a request");
        errors++;
      end else begin
        for (int b = 0; b < 16; b++) begin
          longint unsigned offset;
          offset = longint'(beat_in_req) * 16 + b;
          if (offset < pending[0].len) begin
            memory[pending[0].addr+mnc_addr_t'(offset)] = data.data[b*8+:8];
          end
        end
        beat_in_req++;
        if (beat_in_req * 16 >= pending[0].len) begin
          void'(pending.pop_front());
          beat_in_req = 0;
          responses_due.push_back(perf ? 100 : $urandom_range(2, 60));
        end
      end
    end
  end

  initial begin
    resp_valid = 1'b0;
    resp       = '0;
    forever begin
      @(posedge clk);
      if (responses_due.size() != 0) begin
        repeat (responses_due.pop_front()) @(posedge clk);
        resp_valid <= 1'b1;
        resp.err   <= 1'b0;
        do begin
          @(negedge clk);
        end while (!resp_ready);
        @(posedge clk);
        resp_valid <= 1'b0;
      end
    end
  end

  int unsigned checked_bytes = 0;

  task automatic check_job(int unsigned index);
    logic [127:0] beats[MaxBeats];
    int unsigned  bytes;
    int unsigned  bad;
    bytes = (field(index, 14) + 7) / 8;
    $readmemh($sformatf("%s/rm_out_%02d.hex", CaseDir, index), beats, 0, (bytes + 15) / 16 - 1);
    bad = 0;
    for (int unsigned b = 0; b < bytes + 16; b++) begin
      mnc_addr_t addr;
      addr = base_of(index) + mnc_addr_t'(b);
      if (b >= bytes) begin
        if (memory.exists(addr)) begin
          bad++;
        end
      end else if (!memory.exists(addr) || memory[addr] !== beats[b/16][(b%16)*8+:8]) begin
        if (bad < 4) begin
          $error("job %0d (bg%0d zc %0d qm %0d): byte %0d differs", index, field(index, 0),
                 field(index, 1), field(index, 7), b);
        end
        bad++;
      end
    end
    errors += bad;
    checked_bytes += bytes;
  endtask

  initial begin
    abort_job = '0;
    wait (all_done);
    repeat (20) @(posedge clk);
    if (enc_idle_job != 2'b11 || rm_idle_job != 2'b11) begin
      $error("units not idle at the end");
      errors++;
    end
    if (fifo_upsets) begin
      if (fifo_phase_flips[0] == 0 || fifo_phase_flips[1] == 0 || fifo_phase_flips[2] == 0 ||
          fifo_events != fifo_flips) begin
        $error("output fifo: %0d, %0d and %0d flips reading, draining and idle, %0d events",
               fifo_phase_flips[0], fifo_phase_flips[1], fifo_phase_flips[2], fifo_events);
        errors++;
      end
      $display("output fifo: %0d flips, %0d reading, %0d draining", fifo_flips,
               fifo_phase_flips[0], fifo_phase_flips[1]);
    end
    if (out_upsets) begin
      if (entry_flips == 0 || control_flips == 0 || parity_events != entry_flips ||
          fifo_events != control_flips || enc_retries == 0) begin
        $error("output stage: %0d entry flips, %0d parity events, %0d control flips, %0d voting events, %0d retries",
               entry_flips, parity_events, control_flips, fifo_events, enc_retries);
        errors++;
      end
      $display("output stage: %0d entry flips, %0d control flips, %0d blocks encoded again",
               entry_flips, control_flips, enc_retries);
    end
    $display("%0d jobs, %0d blocks, %0d bytes checked, %0d cycles", num_jobs, blocks,
             checked_bytes, cycle);
    if (errors == 0) begin
      $display("PASS enc_chain");
    end else begin
      $fatal(1, "FAIL enc_chain: %0d errors", errors);
    end
    $finish;
  end

endmodule
