module tb;
  import mnc_pkg::*;

  localparam mnc_cfg_t Cfg = MncCfgCodec;
  localparam int unsigned ZMax = Cfg.ZMax;
  localparam int unsigned EncFields = 8;
  localparam int unsigned MaxCases = 32;
  localparam int unsigned MaxCw = NumColsMax - 2;
  localparam int unsigned ImageWords = 1024;
  localparam int unsigned SetBits = 12;
  localparam longint unsigned WatchdogCycles = 100_000;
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

  // unit ports
  logic           cmd_valid;
  logic           cmd_ready;
  mnc_blk_cmd_t   cmd;
  logic           done_valid;
  logic           done_ready;
  mnc_load_done_t done;
  logic           info_valid;
  logic           info_ready;
  mnc_col_t       info_col;
  col_bits_t      info_bits;
  logic           cw_valid;
  logic           cw_ready;
  mnc_col_t       cw_col;
  col_bits_t      cw_bits;
  logic           sched_cmd_valid;
  logic           sched_cmd_ready;
  mnc_sched_cmd_t sched_cmd;
  logic           edge_valid;
  logic           edge_ready;
  mnc_edge_t      edge_out;
  logic [1:0]     abort_job;
  logic [1:0]     idle_job;
  mnc_err_t       err;

  mnc_enc #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .cmd_valid_i      (cmd_valid),
    .cmd_ready_o      (cmd_ready),
    .cmd_i            (cmd),
    .done_valid_o     (done_valid),
    .done_ready_i     (done_ready),
    .done_o           (done),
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
    .idle_job_o       (idle_job),
    .err_o            (err)
  );

  // cases and schedule image
  logic [31:0]  fields[MaxCases*EncFields];
  logic [127:0] image[ImageWords];
  col_bits_t    info_cols[MaxCases][InfoColsBg1];
  col_bits_t    exp_cw[MaxCases][MaxCw];
  int unsigned  num_cases;
  int unsigned  section_base[2];
  int unsigned  num_layers[2];
  int unsigned  sched_err_case;
  int unsigned  resend_case;
  int unsigned  upset_cases;
  bit           upsets;
  bit           fifo_upsets;
  bit           out_upsets;
  bit           reg_upsets;
  bit           perf;
  bit           selfcheck;

  function automatic int unsigned field(int unsigned index, int unsigned name);
    return fields[index*EncFields+name];
  endfunction

  function automatic int unsigned bg_of(int unsigned index);
    return field(index, 0) - 1;
  endfunction

  function automatic int unsigned kb_of(int unsigned index);
    return bg_of(index) ? InfoColsBg2 : InfoColsBg1;
  endfunction

  function automatic int unsigned cols_of(int unsigned index);
    return bg_of(index) ? ColsBg2 : ColsBg1;
  endfunction

  initial begin
    col_bits_t cols[NumColsMax];
    for (int i = 0; i < MaxCases * EncFields; i++) begin
      fields[i] = '0;
    end
    $readmemh({CaseDir, "/enc_cases.hex"}, fields);
    num_cases = 0;
    while (num_cases < MaxCases && fields[num_cases*EncFields] inside {1, 2}) begin
      num_cases++;
    end
    if (num_cases == 0) begin
      $fatal(1, "no cases read from %s", CaseDir);
    end
    for (int i = 0; i < num_cases; i++) begin
      $readmemh($sformatf("%s/enc_info_%02d.hex", CaseDir, i), cols, 0, kb_of(i) - 1);
      for (int c = 0; c < kb_of(i); c++) begin
        info_cols[i][c] = cols[c];
      end
      $readmemh($sformatf("%s/enc_cw_%02d.hex", CaseDir, i), cols, 0, cols_of(i) - 3);
      for (int c = 0; c < cols_of(i) - 2; c++) begin
        exp_cw[i][c] = cols[c];
      end
    end
    $readmemh(ImageFile, image);
    if (image[0][31:0] != 32'h5343_4E4D) begin
      $fatal(1, "schedule image has no magic word");
    end
    num_layers[0]   = image[0][71:64];
    num_layers[1]   = image[0][79:72];
    section_base[0] = 1;
    section_base[1] = 1 + image[0][71:64] + image[0][95:80];
    if (!$value$plusargs("sched_err=%d", sched_err_case)) begin
      sched_err_case = MaxCases;
    end
    if (!$value$plusargs("resend=%d", resend_case)) begin
      resend_case = MaxCases;
    end
    upsets      = $test$plusargs("upsets");
    fifo_upsets = $test$plusargs("fifo_upsets");
    out_upsets  = $test$plusargs("out_upsets");
    reg_upsets  = $test$plusargs("reg_upsets");
    perf      = $test$plusargs("perf");
    selfcheck = $test$plusargs("selfcheck");
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == 3) begin
      rst_n <= 1'b1;
    end
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: encoder test did not finish");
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
      inject   = sched_err_case < num_cases && pass_count == 2 * sched_err_case;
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

  // information columns, blocks back to back
  initial begin
    info_valid = 1'b0;
    info_col   = 'x;
    info_bits  = 'x;
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    @(posedge clk);
    for (int i = 0; i < num_cases; i++) begin
      // blocks of a copy with a planted fault are loaded one at a time, each dropped by an abort
      if (selfcheck) begin
        info_valid <= 1'b0;
        wait (cw_case == i);
        @(posedge clk);
      end
      for (int c = 0; c < kb_of(i); c++) begin
        while (!perf && gap[1:0] == 0) begin
          info_valid <= 1'b0;
          @(posedge clk);
        end
        info_valid    <= 1'b1;
        info_col      <= '0;
        info_col.job  <= 1'(i % 2);
        info_col.cb   <= CbWidth'(i);
        info_col.col  <= ColWidth'(c);
        info_col.last <= c == kb_of(i) - 1;
        info_bits     <= info_cols[i][c];
        do begin
          @(negedge clk);
        end while (!info_ready);
        @(posedge clk);
      end
    end
    info_valid <= 1'b0;
    info_col   <= 'x;
    info_bits  <= 'x;
  end

  // single upsets in the loaded buffers, check bits included, which the buffer code must
  // correct
  localparam int unsigned BufSegs = (ZMax % 128 == 0) ? ZMax / 128 : 1;
  localparam int unsigned BufWordBits = ZMax + BufSegs * secded_check_width(ZMax / BufSegs);

  int unsigned flips = 0;

  always @(posedge clk) begin
    if (upsets && rst_n && $urandom_range(0, 199) == 0) begin
      int unsigned buffer;
      int unsigned word;
      buffer = $urandom_range(0, 1);
      word   = $urandom_range(0, NumColsMax - 1);
      if (u_dut.entry[buffer].state != 0) begin
        if (buffer == 0) begin
          u_dut.g_buf[0].u_ram.flip_bit(word, $urandom_range(0, BufWordBits - 1));
        end else begin
          u_dut.g_buf[1].u_ram.flip_bit(word, $urandom_range(0, BufWordBits - 1));
        end
        flips++;
        // let the read correct it before the next flip can land in the same word
        repeat (400) @(posedge clk);
      end
    end
  end

  // upsets in one copy of the voted buffer table, forced and released so the copy holds the
  // flipped value until its next clock edge
  int unsigned tmr_flips = 0;
  int unsigned tmr_events = 0;

  always @(negedge clk) begin
    if (upsets && rst_n && $urandom_range(0, 299) == 0) begin
      logic [15:0] value;
      int unsigned bit_index;
      bit_index = $urandom_range(0, $bits(u_dut.entry[0]) - 1);
      case ($urandom_range(0, 2))
        0: begin
          value = 16'(u_dut.g_table[0].u_entry.u_copy0.value_q);
          value[bit_index] = ~value[bit_index];
          force u_dut.g_table[0].u_entry.u_copy0.value_q = value;
          release u_dut.g_table[0].u_entry.u_copy0.value_q;
        end
        1: begin
          value = 16'(u_dut.g_table[1].u_entry.u_copy1.value_q);
          value[bit_index] = ~value[bit_index];
          force u_dut.g_table[1].u_entry.u_copy1.value_q = value;
          release u_dut.g_table[1].u_entry.u_copy1.value_q;
        end
        default: begin
          value = 16'(u_dut.g_table[0].u_entry.u_copy2.value_q);
          value[bit_index] = ~value[bit_index];
          force u_dut.g_table[0].u_entry.u_copy2.value_q = value;
          release u_dut.g_table[0].u_entry.u_copy2.value_q;
        end
      endcase
      tmr_flips++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && err.valid && err.kind == FaultTmr) begin
      tmr_events++;
    end
  end

  // commands, in block order, again after a retry
  int unsigned retried = 0;
  bit          resent = 1'b0;

  initial begin
    cmd_valid = 1'b0;
    cmd       = 'x;
    abort_job = '0;
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    @(posedge clk);
    for (int i = 0; i < num_cases; i++) begin
      // a block marked by an output parity failure is encoded again, possibly more than once
      for (int attempt = 0; attempt < (out_upsets ? 6 : 2); attempt++) begin
        repeat (perf ? 0 : gap) @(posedge clk);
        cmd_valid  <= 1'b1;
        cmd        <= '0;
        cmd.job    <= 1'(i % 2);
        cmd.cb     <= CbWidth'(i);
        cmd.bg     <= 1'(bg_of(i));
        cmd.zc     <= ZcWidth'(field(i, 1));
        cmd.ils    <= 3'(field(i, 2));
        cmd.kprime <= KWidth'(field(i, 3));
        cmd.filler <= KWidth'(field(i, 4));
        do begin
          @(negedge clk);
        end while (!cmd_ready);
        @(posedge clk);
        cmd_valid <= 1'b0;
        cmd       <= 'x;
        // the done record decides whether the block is sent again
        do begin
          @(negedge clk);
        end while (!(done_valid && done_ready));
        @(posedge clk);
        // the block is asked for once more after its delivery, as after a lost fill
        if (done.status != StageRetry) begin
          if (i == resend_case && !resent) begin
            resent = 1'b1;
            attempt--;
            continue;
          end
          break;
        end
        retried++;
        // a copy with a planted fault fails every attempt, so the limit of two ends the block
        if (selfcheck && attempt == 1) begin
          abort_job[i%2] <= 1'b1;
          repeat (8) @(posedge clk);
          wait (idle_job[i%2]);
          abort_job[i%2] <= 1'b0;
          break;
        end
      end
    end
  end

  // cycles from command to done record, reported for the throughput figure
  longint unsigned cmd_cycle[MaxCases];

  always @(posedge clk) begin
    if (rst_n && cmd_valid && cmd_ready) begin
      cmd_cycle[cmd.cb] = cycle;
    end
    if (perf && rst_n && done_valid && done_ready) begin
      $display("encode cycles, bg%0d zc %0d: %0d", bg_of(done.cb) + 1, field(done.cb, 1),
               cycle - cmd_cycle[done.cb]);
    end
  end

  // codeword columns and done records
  int unsigned checked_cols = 0;
  int unsigned done_count = 0;
  int unsigned cw_case = 0;
  int unsigned cw_next = 2;
  int unsigned corrected = 0;
  bit          sched_err_seen = 1'b0;
  int unsigned selfcheck_done = 0;
  bit          resend_seen = 1'b0;
  bit          expect_restart = 1'b0;
  int unsigned fifo_restarts = 0;
  bit          marked = 1'b0;
  int unsigned marked_retries = 0;

  always @(posedge clk) begin
    cw_ready   <= perf || $urandom_range(0, 3) != 0;
    done_ready <= perf || $urandom_range(0, 1) != 0;
    if (!rst_n) begin
      cw_ready   <= 1'b0;
      done_ready <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && err.valid) begin
      if (err.uncorrectable && !(out_upsets && err.kind == FaultParity)) begin
        $error("uncorrectable buffer read from single upsets");
        errors++;
      end
      if (err.corrected) begin
        corrected++;
      end
    end
    if (selfcheck && rst_n && cw_valid) begin
      $error("a column of case %0d left although its check cannot pass", cw_case);
      errors++;
    end
    if (rst_n && u_dut.u_out.restart) begin
      expect_restart = 1'b1;
      marked         = 1'b0;
    end
    if (rst_n && cw_valid && cw_ready) begin
      // a column marked for its bits is not compared, and the block must be asked for again
      if (cw_col.err) begin
        marked = 1'b1;
        if (!out_upsets) begin
          $error("case %0d: column %0d marked without an output upset", cw_case, cw_col.col);
          errors++;
        end
      end
      if (expect_restart) begin
        expect_restart = 1'b0;
        if (cw_col.col != ColWidth'(2)) begin
          $error("case %0d: column %0d after a restart, expected column 2", cw_case,
                 cw_col.col);
          errors++;
        end else if (cw_next != 2) begin
          fifo_restarts++;
          cw_next = 2;
        end
      end
      if (cw_col.cb != CbWidth'(cw_case) || cw_col.col != ColWidth'(cw_next) ||
          cw_col.job != 1'(cw_case % 2)) begin
        $error("case %0d: column header cb %0d col %0d, expected col %0d", cw_case, cw_col.cb,
               cw_col.col, cw_next);
        errors++;
      end else if (!cw_col.err && cw_bits !== exp_cw[cw_case][cw_next-2]) begin
        $error("case %0d (bg%0d zc %0d): column %0d differs\n seen     %h\n expected %h",
               cw_case, bg_of(cw_case) + 1, field(cw_case, 1), cw_next, cw_bits,
               exp_cw[cw_case][cw_next-2]);
        errors++;
      end
      if (cw_col.last != (cw_next == cols_of(cw_case) - 1)) begin
        $error("case %0d: last flag wrong on column %0d", cw_case, cw_next);
        errors++;
      end
      checked_cols++;
      cw_next++;
      if (cw_next == cols_of(cw_case)) begin
        cw_next = 2;
      end
    end
    if (rst_n && done_valid && done_ready) begin
      done_count++;
      if (done.cb != CbWidth'(cw_case)) begin
        $error("done for cb %0d, expected %0d", done.cb, cw_case);
        errors++;
      end
      if (selfcheck) begin
        if (done.status != StageRetry || done.kind != FaultSelfCheck) begin
          $error("case %0d: status %0d kind %0d with a planted parity fault", cw_case,
                 done.status, done.kind);
          errors++;
        end
        selfcheck_done++;
        if (selfcheck_done % 2 == 0) begin
          cw_case++;
        end
      end else if (cw_case == sched_err_case && !sched_err_seen) begin
        sched_err_seen = 1'b1;
        if (done.status != StageRetry || done.kind != FaultSchedErr) begin
          $error("case %0d: schedule error gave status %0d kind %0d", cw_case, done.status,
                 done.kind);
          errors++;
        end
        if (cw_next != 2) begin
          $error("case %0d: columns left before the check", cw_case);
          errors++;
        end
      end else if (marked) begin
        marked = 1'b0;
        marked_retries++;
        if (done.status != StageRetry || done.kind != FaultParity) begin
          $error("case %0d: marked delivery gave status %0d kind %0d", cw_case, done.status,
                 done.kind);
          errors++;
        end
        if (cw_next != 2) begin
          $error("case %0d: done before the last column", cw_case);
          errors++;
        end
      end else begin
        if (done.status != StageOk) begin
          $error("case %0d: status %0d kind %0d", cw_case, done.status, done.kind);
          errors++;
        end
        if (cw_next != 2) begin
          $error("case %0d: done before the last column", cw_case);
          errors++;
        end
        if (cw_case == resend_case && !resend_seen) begin
          resend_seen = 1'b1;
        end else begin
          cw_case++;
        end
      end
    end
  end

  // Single flips of the output fifo's count and pointers (places 0 to 2, 3 to 5 and 6 to 8),
  // each place in turn while a block is read, while it drains and while the stage is idle or
  // holds its finish record. A flip within a block must restart its delivery at column 2.
  localparam int unsigned FifoPlaces = 9;
  localparam int unsigned PhaseRead = 0;
  localparam int unsigned PhaseDrain = 1;
  localparam int unsigned PhaseIdle = 2;

  int unsigned fifo_flips = 0;
  int unsigned fifo_errors = 0;
  int unsigned fifo_hits[3][FifoPlaces];
  int unsigned finish_flips = 0;

  function automatic int unsigned out_state();
    return int'(u_dut.u_out.control.state);
  endfunction

  task flip_fifo(int unsigned phase, int unsigned place);
    logic [2:0] value;
    case (place / 3)
      0: begin
        value = u_dut.u_out.u_fifo.count_q;
        value[place%3] = ~value[place%3];
        force u_dut.u_out.u_fifo.count_q = value;
        release u_dut.u_out.u_fifo.count_q;
      end
      1: begin
        value = u_dut.u_out.u_fifo.wr_ptr_q;
        value[place%3] = ~value[place%3];
        force u_dut.u_out.u_fifo.wr_ptr_q = value;
        release u_dut.u_out.u_fifo.wr_ptr_q;
      end
      default: begin
        value = u_dut.u_out.u_fifo.rd_ptr_q;
        value[place%3] = ~value[place%3];
        force u_dut.u_out.u_fifo.rd_ptr_q = value;
        release u_dut.u_out.u_fifo.rd_ptr_q;
      end
    endcase
    fifo_hits[phase][place]++;
    fifo_flips++;
    if (phase != PhaseIdle) begin
      expect_restart = 1'b1;
    end
  endtask

  initial begin
    int unsigned place[3];
    int unsigned skip;
    place = '{0, 0, 0};
    if ($bits(u_dut.u_out.u_fifo.count_q) != 3 || $bits(u_dut.u_out.u_fifo.wr_ptr_q) != 3 ||
        $bits(u_dut.u_out.u_fifo.rd_ptr_q) != 3) begin
      $fatal(1, "output fifo registers are not three bits wide");
    end
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    while (fifo_upsets) begin
      // reading, after a few columns have left
      skip = $urandom_range(0, 12);
      do begin
        @(negedge clk);
      end while (!(out_state() == 1 && cw_next >= 2 + skip));
      flip_fifo(PhaseRead, place[PhaseRead]);
      place[PhaseRead] = (place[PhaseRead] + 1) % FifoPlaces;

      // draining, a drain that ends before the flip is tried again in the next one
      do begin
        @(negedge clk);
      end while (out_state() != 2);
      repeat ($urandom_range(0, 2)) @(negedge clk);
      if (out_state() == 2) begin
        flip_fifo(PhaseDrain, place[PhaseDrain]);
        place[PhaseDrain] = (place[PhaseDrain] + 1) % FifoPlaces;
      end

      // idle or waiting on the finish record, the fifo then empty
      do begin
        @(negedge clk);
      end while (!(out_state() inside {0, 3}));
      repeat ($urandom_range(0, 3)) @(negedge clk);
      if (out_state() inside {0, 3}) begin
        if (out_state() == 3) begin
          finish_flips++;
        end
        flip_fifo(PhaseIdle, place[PhaseIdle]);
        place[PhaseIdle] = (place[PhaseIdle] + 1) % FifoPlaces;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_dut.u_out.u_fifo.error_o) begin
      fifo_errors++;
    end
  end

  // Single flips in the output stage. Every bit of the voted control registers is flipped in
  // one copy, in turn while a block is read, while it drains and while the stage is idle or
  // holds its finish record. Fifo entry bits (header, header parity, data of each segment and
  // segment parity) are flipped in entries that hold a beat and in free ones. A held header
  // flip must restart the block at column 2 with a corrected parity event, a held data flip
  // must mark its column with an uncorrectable parity event, so the block is asked for again,
  // and a free flip must change nothing. A held flip waits until the previous one has shown.
  localparam int unsigned HeaderBits = $bits(mnc_col_t);
  localparam int unsigned OutSegs = BufSegs;
  localparam int unsigned SegBits = ZMax / OutSegs;
  localparam int unsigned BeatBits = ZMax + HeaderBits + OutSegs + 1;
  localparam int unsigned StorePlaces = HeaderBits + 1 + 2 * OutSegs;
  localparam int unsigned MaxControlBits = 64;

  typedef logic [BeatBits-1:0] beat_bits_t;

  int unsigned control_bits;
  int unsigned control_flips = 0;
  int unsigned control_hits[3][MaxControlBits];
  int unsigned store_flips[2];
  int unsigned store_hits[2][StorePlaces];
  int unsigned entry_held_hits[4];
  int unsigned held_drain_flips = 0;
  int unsigned held_header_flips = 0;
  int unsigned held_bits_flips = 0;
  int unsigned header_errors = 0;
  int unsigned bits_errors = 0;
  int unsigned control_mismatches = 0;
  bit          held_pending = 1'b0;

  task flip_control(int unsigned phase, int unsigned place);
    logic [MaxControlBits-1:0] value;
    case (control_flips % 3)
      0: begin
        value = MaxControlBits'(u_dut.u_out.u_control.u_copy0.value_q);
        value[place] = ~value[place];
        force u_dut.u_out.u_control.u_copy0.value_q = value;
        release u_dut.u_out.u_control.u_copy0.value_q;
      end
      1: begin
        value = MaxControlBits'(u_dut.u_out.u_control.u_copy1.value_q);
        value[place] = ~value[place];
        force u_dut.u_out.u_control.u_copy1.value_q = value;
        release u_dut.u_out.u_control.u_copy1.value_q;
      end
      default: begin
        value = MaxControlBits'(u_dut.u_out.u_control.u_copy2.value_q);
        value[place] = ~value[place];
        force u_dut.u_out.u_control.u_copy2.value_q = value;
        release u_dut.u_out.u_control.u_copy2.value_q;
      end
    endcase
    control_hits[phase][place]++;
    control_flips++;
  endtask

  // bit of a beat for a storage place, a data place drawing its bit inside the segment
  function automatic int unsigned store_bit(int unsigned place);
    if (place < HeaderBits) begin
      return ZMax + place;
    end else if (place == HeaderBits) begin
      return BeatBits - 1;
    end else if (place < HeaderBits + 1 + OutSegs) begin
      return (place - HeaderBits - 1) * SegBits + $urandom_range(0, SegBits - 1);
    end
    return ZMax + HeaderBits + (place - HeaderBits - 1 - OutSegs);
  endfunction

  task flip_entry(int unsigned entry, int unsigned bit_index);
    beat_bits_t value;
    case (entry)
      0: begin
        value = u_dut.u_out.u_fifo.storage_q[0];
        value[bit_index] = ~value[bit_index];
        force u_dut.u_out.u_fifo.storage_q[0] = value;
        release u_dut.u_out.u_fifo.storage_q[0];
      end
      1: begin
        value = u_dut.u_out.u_fifo.storage_q[1];
        value[bit_index] = ~value[bit_index];
        force u_dut.u_out.u_fifo.storage_q[1] = value;
        release u_dut.u_out.u_fifo.storage_q[1];
      end
      2: begin
        value = u_dut.u_out.u_fifo.storage_q[2];
        value[bit_index] = ~value[bit_index];
        force u_dut.u_out.u_fifo.storage_q[2] = value;
        release u_dut.u_out.u_fifo.storage_q[2];
      end
      default: begin
        value = u_dut.u_out.u_fifo.storage_q[3];
        value[bit_index] = ~value[bit_index];
        force u_dut.u_out.u_fifo.storage_q[3] = value;
        release u_dut.u_out.u_fifo.storage_q[3];
      end
    endcase
  endtask

  // one entry flip, into a held entry when asked and one is held, else into a free one
  int unsigned store_place[2] = '{0, 0};

  task flip_store(bit want_held);
    int unsigned count;
    int unsigned first;
    int unsigned entry;
    int unsigned held;
    count = int'(u_dut.u_out.u_fifo.count_q);
    first = int'(u_dut.u_out.u_fifo.rd_ptr_q.index);
    held  = want_held && count > 0 && !held_pending;
    if (!held && count >= 4) begin
      return;
    end
    if (held) begin
      entry = (first + $urandom_range(0, count - 1)) % 4;
      entry_held_hits[entry]++;
      held_pending = 1'b1;
      if (store_place[1] <= HeaderBits) begin
        held_header_flips++;
      end else begin
        held_bits_flips++;
      end
      if (out_state() == 2) begin
        held_drain_flips++;
      end
    end else begin
      entry = (first + count + $urandom_range(0, 3 - count)) % 4;
    end
    flip_entry(entry, store_bit(store_place[held]));
    store_hits[held][store_place[held]]++;
    store_flips[held]++;
    store_place[held] = (store_place[held] + 1) % StorePlaces;
  endtask

  initial begin
    int unsigned place[3];
    int unsigned skip;
    bit          drain_held;
    place      = '{0, 0, 0};
    drain_held = 1'b1;
    store_flips = '{0, 0};
    control_bits = $bits(u_dut.u_out.control);
    if ($bits(u_dut.g_buf[0].u_ram.rd_data_o) != BufWordBits) begin
      $fatal(1, "codeword buffer words are %0d bits, expected %0d",
             $bits(u_dut.g_buf[0].u_ram.rd_data_o), BufWordBits);
    end
    if ($bits(u_dut.u_out.u_fifo.storage_q[0]) != BeatBits || control_bits > MaxControlBits) begin
      $fatal(1, "output stage layout: %0d beat bits, expected %0d, %0d control bits",
             $bits(u_dut.u_out.u_fifo.storage_q[0]), BeatBits, control_bits);
    end
    wait (rst_n === 1'b0);
    // a flipped entry at the head breaks the fifo's own stability rule on purpose
    if (out_upsets) begin
      $assertoff(0, u_dut.u_out.u_fifo.a_out_stable);
    end
    wait (rst_n === 1'b1);
    while (out_upsets) begin
      // reading, control bits on consecutive cycles, then a free and a held entry
      skip = $urandom_range(0, 12);
      do begin
        @(negedge clk);
      end while (!(out_state() == 1 && cw_next >= 2 + skip));
      for (int i = 0; i < 6 && out_state() == 1; i++) begin
        flip_control(PhaseRead, place[PhaseRead]);
        place[PhaseRead] = (place[PhaseRead] + 1) % control_bits;
        @(negedge clk);
      end
      if (out_state() == 1) begin
        flip_store(1'b0);
        repeat ($urandom_range(1, 3)) @(negedge clk);
      end
      if (out_state() == 1) begin
        flip_store(1'b1);
      end

      // draining, held and free entries in turn
      do begin
        @(negedge clk);
      end while (out_state() != 2);
      for (int i = 0; i < 3 && out_state() == 2; i++) begin
        flip_control(PhaseDrain, place[PhaseDrain]);
        place[PhaseDrain] = (place[PhaseDrain] + 1) % control_bits;
        @(negedge clk);
      end
      if (out_state() == 2) begin
        flip_store(drain_held);
        drain_held = !drain_held;
      end

      // idle or waiting on the finish record, every entry free
      do begin
        @(negedge clk);
      end while (!(out_state() inside {0, 3}));
      repeat ($urandom_range(0, 3)) @(negedge clk);
      for (int i = 0; i < 4 && out_state() inside {0, 3}; i++) begin
        flip_control(PhaseIdle, place[PhaseIdle]);
        place[PhaseIdle] = (place[PhaseIdle] + 1) % control_bits;
        @(negedge clk);
      end
      if (out_state() inside {0, 3}) begin
        flip_store(1'b1);
      end
    end
  end

  // Single flips of the voted control registers, each bit in turn in one copy while a block
  // is read, while it drains, while the output stage is idle and while a done record waits.
  // Every flip must be masked and give exactly one corrected voting event.
  localparam int unsigned PhaseDone = 3;
  localparam int unsigned MaxRegBits = 128;

  int unsigned reg_bits;
  int unsigned reg_flips = 0;
  int unsigned reg_mismatches = 0;
  int unsigned reg_hits[4][MaxRegBits];

  function automatic int unsigned reg_phase();
    if (done_valid) begin
      return PhaseDone;
    end
    case (out_state())
      1: return PhaseRead;
      2: return PhaseDrain;
      default: return PhaseIdle;
    endcase
  endfunction

  task flip_reg(int unsigned phase, int unsigned place);
    logic [MaxRegBits-1:0] value;
    case (reg_flips % 3)
      0: begin
        value = MaxRegBits'(u_dut.u_control.u_copy0.value_q);
        value[place] = ~value[place];
        force u_dut.u_control.u_copy0.value_q = value;
        release u_dut.u_control.u_copy0.value_q;
      end
      1: begin
        value = MaxRegBits'(u_dut.u_control.u_copy1.value_q);
        value[place] = ~value[place];
        force u_dut.u_control.u_copy1.value_q = value;
        release u_dut.u_control.u_copy1.value_q;
      end
      default: begin
        value = MaxRegBits'(u_dut.u_control.u_copy2.value_q);
        value[place] = ~value[place];
        force u_dut.u_control.u_copy2.value_q = value;
        release u_dut.u_control.u_copy2.value_q;
      end
    endcase
    reg_hits[phase][place]++;
    reg_flips++;
  endtask

  initial begin
    int unsigned place[4];
    int unsigned phase;
    place    = '{0, 0, 0, 0};
    reg_bits = $bits(u_dut.control);
    if (reg_bits > MaxRegBits) begin
      $fatal(1, "%0d control register bits, at most %0d flipped", reg_bits, MaxRegBits);
    end
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    while (reg_upsets && cw_case < num_cases) begin
      // a done record waits only a cycle or two, so it takes a flip on every cycle
      @(negedge clk);
      phase = reg_phase();
      if (phase == PhaseDone || $urandom_range(0, 2) == 0) begin
        flip_reg(phase, place[phase]);
        place[phase] = (place[phase] + 1) % reg_bits;
      end
    end
  end

  logic reg_mismatch_q = 1'b0;

  always @(posedge clk) begin
    if (reg_upsets && rst_n) begin
      if (u_dut.control_mismatch) begin
        reg_mismatches++;
      end
      if (reg_mismatch_q && !(err.valid && err.corrected && err.kind == FaultTmr)) begin
        $error("control register mismatch without a corrected voting event");
        errors++;
      end
      if (err.valid && !(err.corrected && err.kind == FaultTmr)) begin
        $error("event of kind %0d in a control register upset run", err.kind);
        errors++;
      end
    end
    reg_mismatch_q <= rst_n && u_dut.control_mismatch;
  end

  // each output stage event must leave err_o at the next edge with its own flags
  logic [2:0] out_events_q = '0;

  always @(posedge clk) begin
    if (rst_n && out_events_q[0] && !(err.valid && err.corrected && err.kind == FaultParity)) begin
      $error("withheld beat without a corrected parity event");
      errors++;
    end
    if (rst_n && out_events_q[1] && !(err.valid && err.uncorrectable && err.kind == FaultParity)) begin
      $error("marked beat without an uncorrectable parity event");
      errors++;
    end
    if (rst_n && out_events_q[2] && !(err.valid && err.corrected)) begin
      $error("control mismatch without a corrected event");
      errors++;
    end
    out_events_q <= '0;
    if (rst_n) begin
      out_events_q <= {u_dut.u_out.control_mismatch_o, u_dut.u_out.bits_error_o,
                       u_dut.u_out.header_error_o};
    end
    if (rst_n && u_dut.u_out.header_error_o) begin
      header_errors++;
      held_pending = 1'b0;
    end
    if (rst_n && u_dut.u_out.bits_error_o) begin
      bits_errors++;
      held_pending = 1'b0;
    end
    if (rst_n && u_dut.u_out.control_mismatch_o) begin
      control_mismatches++;
    end
    if (out_upsets && rst_n && err.valid && !(err.kind inside {FaultTmr, FaultParity})) begin
      $error("event of kind %0d in an output stage upset run", err.kind);
      errors++;
    end
  end

  initial begin
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    wait (cw_case == num_cases);
    repeat (20) @(posedge clk);
    if (idle_job != 2'b11) begin
      $error("unit not idle at the end");
      errors++;
    end
    if (selfcheck && selfcheck_done != 2 * num_cases) begin
      $error("planted parity fault: %0d failed checks, expected %0d", selfcheck_done,
             2 * num_cases);
      errors++;
    end
    if (resend_case < num_cases && !resend_seen) begin
      $error("case %0d was not delivered a second time", resend_case);
      errors++;
    end
    if (sched_err_case < num_cases && retried != 1) begin
      $error("expected one retry, saw %0d", retried);
      errors++;
    end
    if (upsets && (flips == 0 || corrected == 0 || tmr_flips == 0 || tmr_events == 0)) begin
      $error("upset run: %0d flips, %0d corrected reads, %0d table flips, %0d voting events",
             flips, corrected, tmr_flips, tmr_events);
      errors++;
    end
    if (fifo_upsets) begin
      for (int phase = 0; phase < 3; phase++) begin
        for (int i = 0; i < FifoPlaces; i++) begin
          if (fifo_hits[phase][i] == 0) begin
            $error("output fifo place %0d was never flipped in phase %0d", i, phase);
            errors++;
          end
        end
      end
      if (fifo_errors != fifo_flips || fifo_restarts == 0 || finish_flips == 0 ||
          finish_flips == fifo_hits[PhaseIdle].sum()) begin
        $error("output fifo: %0d flips, %0d errors, %0d restarts, %0d flips at the finish record",
               fifo_flips, fifo_errors, fifo_restarts, finish_flips);
        errors++;
      end
      if (!upsets && tmr_events != fifo_flips) begin
        $error("output fifo: %0d flips gave %0d corrected events", fifo_flips, tmr_events);
        errors++;
      end
      $display("output fifo: %0d flips (%0d at the finish record), %0d restarts seen",
               fifo_flips, finish_flips, fifo_restarts);
    end
    if (out_upsets) begin
      for (int phase = 0; phase < 3; phase++) begin
        for (int i = 0; i < control_bits; i++) begin
          if (control_hits[phase][i] == 0) begin
            $error("control bit %0d was never flipped in phase %0d", i, phase);
            errors++;
          end
        end
      end
      for (int held = 0; held < 2; held++) begin
        for (int i = 0; i < StorePlaces; i++) begin
          if (store_hits[held][i] == 0) begin
            $error("entry place %0d was never flipped %s", i, held ? "held" : "free");
            errors++;
          end
        end
      end
      for (int i = 0; i < 4; i++) begin
        if (entry_held_hits[i] == 0) begin
          $error("entry %0d was never flipped while it held a beat", i);
          errors++;
        end
      end
      if (header_errors != held_header_flips || bits_errors != held_bits_flips ||
          held_drain_flips == 0 || fifo_restarts == 0 || marked_retries == 0 ||
          marked_retries > bits_errors || retried != marked_retries) begin
        $error("output entries: %0d held header flips gave %0d withheld beats and %0d restarts, %0d held data flips gave %0d marked beats and %0d retries of %0d, %0d held draining",
               held_header_flips, header_errors, fifo_restarts, held_bits_flips, bits_errors,
               marked_retries, retried, held_drain_flips);
        errors++;
      end
      if (control_mismatches != control_flips) begin
        $error("output control: %0d flips gave %0d mismatches", control_flips,
               control_mismatches);
        errors++;
      end
      $display("output stage: %0d control flips, %0d held and %0d free entry flips (%0d held draining), %0d restarts, %0d retries",
               control_flips, store_flips[1], store_flips[0], held_drain_flips, fifo_restarts,
               marked_retries);
    end
    if (reg_upsets) begin
      for (int phase = 0; phase < 4; phase++) begin
        for (int i = 0; i < reg_bits; i++) begin
          if (reg_hits[phase][i] == 0) begin
            $error("control register bit %0d was never flipped in phase %0d", i, phase);
            errors++;
          end
        end
      end
      if (reg_mismatches != reg_flips || tmr_events != reg_flips) begin
        $error("control registers: %0d flips gave %0d mismatches and %0d voting events",
               reg_flips, reg_mismatches, tmr_events);
        errors++;
      end
      $display("control registers: %0d flips over %0d bits", reg_flips, reg_bits);
    end
    $display("%0d cases, %0d columns checked, %0d retries, %0d flips, %0d corrected, %0d table flips, %0d cycles",
             num_cases, checked_cols, retried, flips, corrected, tmr_flips, cycle);
    if (errors == 0) begin
      $display("PASS enc");
    end else begin
      $fatal(1, "FAIL enc: %0d errors", errors);
    end
    $finish;
  end

endmodule
