module tb;
  import mnc_pkg::*;

  localparam mnc_cfg_t Cfg = MncCfgCodec;
  localparam int unsigned ZMax = Cfg.ZMax;
  localparam int unsigned Fields = 12;
  localparam int unsigned MaxCases = 32;
  localparam int unsigned MaxBytes = 4096;
  localparam int unsigned MaxCols = 96;
  localparam int unsigned NoBlock = 8'hff;
  localparam longint unsigned WatchdogCycles = 400_000;
  localparam string CaseDir = "dv/tests/cases/crcattach";
  localparam logic [39:0] InBase = 40'h10_0000_0000;

  typedef logic [ZMax-1:0] col_bits_t;

  // case fields
  localparam int unsigned FBg = 0;
  localparam int unsigned FZc = 1;
  localparam int unsigned FKprime = 2;
  localparam int unsigned FFiller = 3;
  localparam int unsigned FNumCb = 4;
  localparam int unsigned FCrc16 = 5;
  localparam int unsigned FOffset = 6;
  localparam int unsigned FBytes = 7;
  localparam int unsigned FErrBlock = 8;
  localparam int unsigned FErrBeat = 9;
  localparam int unsigned FAbortBlock = 10;
  localparam int unsigned FAbortCol = 11;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  // random gaps for the stimulus processes, drawn once a cycle here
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
  logic           rd_req_valid;
  logic           rd_req_ready;
  mnc_dma_req_t   rd_req;
  logic           rd_data_valid;
  logic           rd_data_ready;
  mnc_dma_rdata_t rd_data;
  logic           info_valid;
  logic           info_ready;
  mnc_col_t       info_col;
  col_bits_t      info_bits;
  logic [1:0]     abort_job;
  logic [1:0]     idle_job;
  mnc_err_t       err;

  mnc_crc_attach #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .cmd_valid_i    (cmd_valid),
    .cmd_ready_o    (cmd_ready),
    .cmd_i          (cmd),
    .done_valid_o   (done_valid),
    .done_ready_i   (done_ready),
    .done_o         (done),
    .rd_req_valid_o (rd_req_valid),
    .rd_req_ready_i (rd_req_ready),
    .rd_req_o       (rd_req),
    .rd_data_valid_i(rd_data_valid),
    .rd_data_ready_o(rd_data_ready),
    .rd_data_i      (rd_data),
    .info_valid_o   (info_valid),
    .info_ready_i   (info_ready),
    .info_col_o     (info_col),
    .info_bits_o    (info_bits),
    .abort_job_i    (abort_job),
    .idle_job_o     (idle_job),
    .err_o          (err)
  );

  // cases
  logic [31:0] fields[MaxCases*Fields];
  logic [7:0]  tb_bytes[MaxCases][MaxBytes];
  col_bits_t   exp_cols[MaxCases][MaxCols];
  int unsigned num_cases;
  bit          upsets;
  bit          perf;
  int unsigned latency;

  function automatic int unsigned field(int unsigned index, int unsigned name);
    return fields[index*Fields+name];
  endfunction

  function automatic int unsigned kb_of(int unsigned index);
    return field(index, FBg) == 2 ? InfoColsBg2 : InfoColsBg1;
  endfunction

  function automatic logic [39:0] in_addr(int unsigned index);
    return InBase + 40'(index) * 40'h1_0000 + 40'(field(index, FOffset));
  endfunction

  // request the stage must make for block r: first byte and byte length
  function automatic void block_read(int unsigned index, int unsigned r, output int unsigned first,
                                     output int unsigned len);
    int unsigned c;
    int unsigned n;
    int unsigned a;
    int unsigned s;
    int unsigned mem_end;
    c       = field(index, FNumCb);
    n       = field(index, FKprime) - (c > 1 ? 24 : 0);
    a       = c * n - (field(index, FCrc16) != 0 ? 16 : 24);
    s       = r * n;
    mem_end = s + n < a ? s + n : a;
    first   = s / 8;
    len     = mem_end > s ? (mem_end + 7) / 8 - s / 8 : 0;
  endfunction

  initial begin
    logic [7:0] bytes[MaxBytes];
    col_bits_t  cols[MaxCols];
    for (int i = 0; i < MaxCases * Fields; i++) begin
      fields[i] = '0;
    end
    $readmemh({CaseDir, "/cases.hex"}, fields);
    num_cases = 0;
    while (num_cases < MaxCases && fields[num_cases*Fields] inside {1, 2}) begin
      num_cases++;
    end
    if (num_cases == 0) begin
      $fatal(1, "no cases read from %s", CaseDir);
    end
    for (int i = 0; i < num_cases; i++) begin
      $readmemh($sformatf("%s/tb_%02d.hex", CaseDir, i), bytes, 0, field(i, FBytes) - 1);
      for (int b = 0; b < field(i, FBytes); b++) begin
        tb_bytes[i][b] = bytes[b];
      end
      $readmemh($sformatf("%s/cols_%02d.hex", CaseDir, i), cols, 0,
                field(i, FNumCb) * kb_of(i) - 1);
      for (int c = 0; c < field(i, FNumCb) * kb_of(i); c++) begin
        exp_cols[i][c] = cols[c];
      end
    end
    upsets = $test$plusargs("upsets");
    perf   = $test$plusargs("perf");
    if (!$value$plusargs("latency=%d", latency)) begin
      latency = 0;
    end
    // a flipped column bit breaks these two invariants on purpose, and the block parity must
    // catch it instead
    if (upsets) begin
      $assertoff(0, u_dut.a_info_stable);
      $assertoff(0, u_dut.a_column_lanes);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == 3) begin
      rst_n <= 1'b1;
    end
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: crc attach test did not finish");
    end
  end

  // progress shared by the processes
  int unsigned cur_case = 0;
  int unsigned cur_block = 0;
  int unsigned attempt = 0;
  int unsigned result = 0;
  bit          abort_now = 1'b0;
  bit          all_done = 1'b0;
  int unsigned retries = 0;
  int unsigned blocks_ok = 0;
  int unsigned fatal_seen = 0;
  int unsigned aborts_seen = 0;
  longint unsigned cmd_cycle = 0;

  localparam int unsigned ResultOk = 1;
  localparam int unsigned ResultRetry = 2;
  localparam int unsigned ResultFatal = 3;

  // commands in block order, again after a retry
  initial begin
    cmd_valid = 1'b0;
    cmd       = 'x;
    abort_job = '0;
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    @(posedge clk);
    for (int i = 0; i < num_cases; i++) begin
      bit stop;
      stop = 1'b0;
      for (int r = 0; r < field(i, FNumCb) && !stop; r++) begin
        attempt = 0;
        do begin
          mnc_blk_cmd_t value;
          cur_case  = i;
          cur_block = r;
          result    = 0;
          while (!perf && gap[2:0] == 0) begin
            cmd_valid <= 1'b0;
            @(posedge clk);
          end
          value          = '0;
          value.job      = 1'(i % 2);
          value.cb       = CbWidth'(r);
          value.last_cb  = r == field(i, FNumCb) - 1;
          value.num_cb   = CbWidth'(field(i, FNumCb));
          value.bg       = field(i, FBg) == 2;
          value.zc       = ZcWidth'(field(i, FZc));
          value.ils      = zc_lift_set(ZcWidth'(field(i, FZc)));
          value.kprime   = KWidth'(field(i, FKprime));
          value.filler   = KWidth'(field(i, FFiller));
          value.crc16    = field(i, FCrc16) != 0;
          value.llr_addr = in_addr(i);
          value.out_addr = 40'h20_0000_0000;
          cmd_valid <= 1'b1;
          cmd       <= value;
          do begin
            @(negedge clk);
          end while (!cmd_ready);
          cmd_cycle = cycle;
          if (field(i, FAbortBlock) == r && field(i, FAbortCol) == 0) begin
            abort_now = 1'b1;
          end
          @(posedge clk);
          cmd_valid <= 1'b0;
          cmd       <= 'x;
          wait (result != 0 || abort_now);
          if (abort_now) begin
            // hold the abort until nothing of the job is left, then go on with the next case
            abort_job[i%2] <= 1'b1;
            repeat (2) @(posedge clk);
            wait (idle_job[i%2] === 1'b1);
            @(posedge clk);
            abort_job <= '0;
            repeat (2) @(posedge clk);
            abort_now = 1'b0;
            aborts_seen++;
            stop = 1'b1;
          end else if (result == ResultFatal) begin
            stop = 1'b1;
          end
          attempt++;
        end while (!stop && result == ResultRetry);
      end
    end
    all_done = 1'b1;
  end

  // dma read client: requests checked and queued, streams served in order
  typedef struct {
    int unsigned case_index;
    int unsigned block;
    int unsigned attempt;
    int unsigned first;
    int unsigned len;
    longint unsigned due;
  } stream_t;

  stream_t     streams[$];
  int unsigned requests = 0;

  always @(posedge clk) begin
    rd_req_ready <= rst_n && (perf || gap[1:0] != 0);
  end

  always @(posedge clk) begin
    if (rst_n && rd_req_valid && rd_req_ready) begin
      stream_t     stream;
      int unsigned first;
      int unsigned len;
      block_read(cur_case, cur_block, first, len);
      if (rd_req.addr != in_addr(cur_case) + 40'(first) || rd_req.len != LenWidth'(len) ||
          rd_req.job != 1'(cur_case % 2)) begin
        $error("case %0d block %0d: request addr %h len %0d job %0d, expected %h len %0d",
               cur_case, cur_block, rd_req.addr, rd_req.len, rd_req.job,
               in_addr(cur_case) + 40'(first), len);
        errors++;
      end
      stream.case_index = cur_case;
      stream.block      = cur_block;
      stream.attempt    = attempt;
      stream.first      = first;
      stream.len        = rd_req.len;
      stream.due        = cycle + latency;
      streams.push_back(stream);
      requests++;
    end
  end

  int unsigned beat = 0;
  bit          bus_err_sent = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_data_valid <= 1'b0;
      rd_data       <= '0;
      beat = 0;
    end else begin
      if (rd_data_valid && rd_data_ready) begin
        if (rd_data.last) begin
          void'(streams.pop_front());
          beat = 0;
        end else begin
          beat++;
        end
      end
      rd_data_valid <= 1'b0;
      if (streams.size() != 0 && cycle >= streams[0].due && (perf || gap[4:3] != 0)) begin
        stream_t     stream;
        int unsigned beats;
        stream = streams[0];
        beats  = (stream.len + 15) / 16;
        rd_data_valid <= 1'b1;
        rd_data.err   <= 1'b0;
        rd_data.last  <= beat == beats - 1;
        for (int unsigned lane = 0; lane < 16; lane++) begin
          int unsigned index;
          index = stream.first + 16 * beat + lane;
          rd_data.data[8*lane+:8] <= 16 * beat + lane < stream.len ?
                                     tb_bytes[stream.case_index][index] : 8'h00;
        end
        if (stream.block == field(stream.case_index, FErrBlock) && stream.attempt == 0 &&
            beat == field(stream.case_index, FErrBeat)) begin
          rd_data.err  <= 1'b1;
          rd_data.last <= 1'b1;
          bus_err_sent = 1'b1;
        end
      end
    end
  end

  // information columns, one delivery per block attempt
  col_bits_t   delivery[MaxCols];
  int unsigned next_col = 0;
  bit          delivery_err = 1'b0;
  int unsigned deliveries_dropped = 0;
  int unsigned checked_cols = 0;
  bit          clean_delivery = 1'b0;

  always @(posedge clk) begin
    info_ready <= rst_n && (perf || $urandom_range(0, 3) != 0);
    done_ready <= rst_n && (perf || $urandom_range(0, 1) != 0);
  end

  always @(posedge clk) begin
    if (rst_n && info_valid && info_ready) begin
      if (info_col.job != 1'(cur_case % 2) || info_col.cb != CbWidth'(cur_block) ||
          info_col.col != ColWidth'(next_col)) begin
        $error("case %0d block %0d: column header job %0d cb %0d col %0d, expected col %0d",
               cur_case, cur_block, info_col.job, info_col.cb, info_col.col, next_col);
        errors++;
      end
      if (info_col.last != (next_col == kb_of(cur_case) - 1)) begin
        $error("case %0d block %0d: last flag wrong on column %0d", cur_case, cur_block, next_col);
        errors++;
      end
      delivery[next_col] = info_bits;
      delivery_err       = delivery_err || info_col.err;
      next_col++;
      if (field(cur_case, FAbortBlock) == cur_block && next_col == field(cur_case, FAbortCol)) begin
        abort_now = 1'b1;
      end
      if (info_col.last) begin
        // a delivery with err on any column is dropped by the encoder
        if (delivery_err) begin
          deliveries_dropped++;
          clean_delivery = 1'b0;
        end else begin
          clean_delivery = 1'b1;
          for (int c = 0; c < kb_of(cur_case); c++) begin
            if (delivery[c] !== exp_cols[cur_case][cur_block*kb_of(cur_case)+c]) begin
              $error("case %0d block %0d: column %0d differs\n seen     %h\n expected %h",
                     cur_case, cur_block, c, delivery[c],
                     exp_cols[cur_case][cur_block*kb_of(cur_case)+c]);
              errors++;
              clean_delivery = 1'b0;
            end
            checked_cols++;
          end
        end
        next_col     = 0;
        delivery_err = 1'b0;
      end
    end
    if (abort_now && next_col != 0 && !info_valid) begin
      next_col     = 0;
      delivery_err = 1'b0;
    end
  end

  // done records
  always @(posedge clk) begin
    if (rst_n && done_valid && done_ready) begin
      if (done.job != 1'(cur_case % 2) || done.cb != CbWidth'(cur_block)) begin
        $error("done for job %0d cb %0d, expected case %0d block %0d", done.job, done.cb, cur_case,
               cur_block);
        errors++;
      end
      if (abort_now) begin
        $error("case %0d block %0d: done record after the abort", cur_case, cur_block);
        errors++;
      end
      if (field(cur_case, FErrBlock) == cur_block && attempt == 0) begin
        if (done.status != StageFatal || done.kind != FaultSlvErr) begin
          $error("case %0d block %0d: bus error gave status %0d kind %0d", cur_case, cur_block,
                 done.status, done.kind);
          errors++;
        end
        fatal_seen++;
        result = ResultFatal;
      end else if (done.status == StageOk) begin
        if (!clean_delivery) begin
          $error("case %0d block %0d: StageOk without a clean delivery", cur_case, cur_block);
          errors++;
        end
        if (perf) begin
          $display("block cycles, case %0d block %0d zc %0d: %0d", cur_case, cur_block,
                   field(cur_case, FZc), cycle - cmd_cycle);
        end
        blocks_ok++;
        result = ResultOk;
      end else if (done.status == StageRetry && upsets) begin
        if (clean_delivery) begin
          $error("case %0d block %0d: retry after a delivery without err", cur_case, cur_block);
          errors++;
        end
        retries++;
        result = ResultRetry;
      end else begin
        $error("case %0d block %0d: status %0d kind %0d", cur_case, cur_block, done.status,
               done.kind);
        errors++;
        result = ResultRetry;
      end
      clean_delivery = 1'b0;
    end
  end

  // error events
  int unsigned corrected = 0;
  int unsigned tmr_events = 0;

  always @(posedge clk) begin
    if (rst_n && err.valid) begin
      if (!upsets) begin
        $error("error event without an upset: kind %0d", err.kind);
        errors++;
      end
      if (err.corrected) begin
        corrected++;
      end
      if (err.kind == FaultTmr) begin
        tmr_events++;
      end
    end
  end

  // single upsets, at most one per block attempt: a voted copy, the beat buffer or a data
  // register, each forced and released so that it holds the flipped value until its next clock
  // edge
  int unsigned flips[13];
  int unsigned flip_attempt = 0;
  int unsigned flip_block = 0;
  int unsigned flip_case = 0;
  bit          aim_pad;
  bit          aim_beat;

  // a pad bit of the first word and a beat ahead of the buffer live for a cycle or two only,
  // so they are aimed at directly
  always @(negedge clk) begin
    aim_pad = u_dut.src_q.w_valid && u_dut.src_q.w_first && u_dut.blk_q.pad != 0 &&
              $urandom_range(0, 3) == 0;
    aim_beat = !aim_pad && u_dut.u_read.beat_flags_q.valid && $urandom_range(0, 63) == 0;
    if (upsets && rst_n && !all_done && !abort_now && u_dut.blk_q.state.name() == "StRun" &&
        !(flip_case == cur_case && flip_block == cur_block && flip_attempt == attempt) &&
        (aim_pad || aim_beat || $urandom_range(0, 40) == 0)) begin
      int unsigned kind;
      kind         = aim_pad ? 10 : aim_beat ? 12 : $urandom_range(0, 10);
      if (!aim_pad && !aim_beat && kind == 10) begin
        kind = 11;
      end
      // a double flip needs a beat that is written and not yet read, or it falls to the buffer
      if (kind == 11 && u_dut.u_read.rd_q.beats_in <= u_dut.u_read.rd_q.fetch + 1) begin
        kind = 2;
      end
      flip_case    = cur_case;
      flip_block   = cur_block;
      flip_attempt = attempt;
      case (kind)
        0: begin
          logic [1023:0] value;
          int unsigned   index;
          index = $urandom_range(0, $bits(u_dut.blk_q) - 1);
          value = 1024'(u_dut.u_block_tmr.u_copy1.value_q);
          value[index] = ~value[index];
          force u_dut.u_block_tmr.u_copy1.value_q = $bits(u_dut.blk_q)'(value);
          release u_dut.u_block_tmr.u_copy1.value_q;
        end
        1: begin
          logic [1023:0] value;
          int unsigned   index;
          if ($urandom_range(0, 1) == 0) begin
            index = $urandom_range(0, $bits(u_dut.src_q) - 1);
            value = 1024'(u_dut.u_source_tmr.u_copy2.value_q);
            value[index] = ~value[index];
            force u_dut.u_source_tmr.u_copy2.value_q = $bits(u_dut.src_q)'(value);
            release u_dut.u_source_tmr.u_copy2.value_q;
          end else begin
            index = $urandom_range(0, $bits(u_dut.u_read.rd_q) - 1);
            value = 1024'(u_dut.u_read.u_read_tmr.u_copy0.value_q);
            value[index] = ~value[index];
            force u_dut.u_read.u_read_tmr.u_copy0.value_q = $bits(u_dut.u_read.rd_q)'(value);
            release u_dut.u_read.u_read_tmr.u_copy0.value_q;
          end
        end
        2: begin
          u_dut.u_buf.flip_bit($urandom_range(0, 67), $urandom_range(0, 136));
        end
        3: begin
          logic [127:0] value;
          value = u_dut.w_q;
          value[$urandom_range(0, 127)] ^= 1'b1;
          force u_dut.w_q = value;
          release u_dut.w_q;
        end
        4: begin
          logic [511:0] value;
          value = u_dut.u_pack.acc_q;
          value[$urandom_range(0, 511)] ^= 1'b1;
          force u_dut.u_pack.acc_q = value;
          release u_dut.u_pack.acc_q;
        end
        5: begin
          logic [23:0] value;
          value = u_dut.g_crc[1].u_crc.tb_q;
          value[$urandom_range(0, 23)] ^= 1'b1;
          force u_dut.g_crc[1].u_crc.tb_q = value;
          release u_dut.g_crc[1].u_crc.tb_q;
        end
        6: begin
          logic [23:0] value;
          value = u_dut.g_crc[0].u_crc.cb_q;
          value[$urandom_range(0, 23)] ^= 1'b1;
          force u_dut.g_crc[0].u_crc.cb_q = value;
          release u_dut.g_crc[0].u_crc.cb_q;
        end
        7: begin
          logic [136:0] value;
          value = u_dut.u_read.lo_q;
          value[$urandom_range(0, 136)] ^= 1'b1;
          force u_dut.u_read.lo_q = value;
          release u_dut.u_read.lo_q;
        end
        8: begin
          logic [ZMax-1:0] value;
          value = u_dut.u_pack.bits_q;
          value[$urandom_range(0, ZMax - 1)] ^= 1'b1;
          force u_dut.u_pack.bits_q = value;
          release u_dut.u_pack.bits_q;
        end
        11: begin
          // two bits of one beat that is written and not yet read, beyond what SECDED corrects
          int unsigned word;
          int unsigned first;
          word  = u_dut.u_read.rd_q.beats_in - 1;
          first = $urandom_range(0, 135);
          u_dut.u_buf.flip_bit(word, first);
          u_dut.u_buf.flip_bit(word, first + 1);
        end
        10: begin
          logic [127:0] value;
          value = u_dut.w_q;
          value[$urandom_range(0, u_dut.blk_q.pad - 1)] ^= 1'b1;
          force u_dut.w_q = value;
          release u_dut.w_q;
        end
        12: begin
          logic [127:0] value;
          if ($urandom_range(0, 1) == 0) begin
            value = u_dut.u_read.g_beat[0].u_data.value_q;
            value[$urandom_range(0, 127)] ^= 1'b1;
            force u_dut.u_read.g_beat[0].u_data.value_q = value;
            release u_dut.u_read.g_beat[0].u_data.value_q;
          end else begin
            value = u_dut.u_read.g_beat[1].u_data.value_q;
            value[$urandom_range(0, 127)] ^= 1'b1;
            force u_dut.u_read.g_beat[1].u_data.value_q = value;
            release u_dut.u_read.g_beat[1].u_data.value_q;
          end
        end
        default: begin
          logic [1023:0] value;
          int unsigned   index;
          index = $urandom_range(0, $bits(u_dut.u_pack.ctl_q) - 1);
          value = 1024'(u_dut.u_pack.u_control_tmr.u_copy0.value_q);
          value[index] = ~value[index];
          force u_dut.u_pack.u_control_tmr.u_copy0.value_q = $bits(u_dut.u_pack.ctl_q)'(value);
          release u_dut.u_pack.u_control_tmr.u_copy0.value_q;
        end
      endcase
      flips[kind]++;
    end
  end

  int unsigned expected_aborts = 0;

  initial begin
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    for (int i = 0; i < num_cases; i++) begin
      if (field(i, FAbortBlock) != NoBlock) begin
        expected_aborts++;
      end
    end
    wait (all_done);
    repeat (50) @(posedge clk);
    if (idle_job != 2'b11) begin
      $error("unit not idle at the end");
      errors++;
    end
    if (streams.size() != 0) begin
      $error("%0d read streams not drained", streams.size());
      errors++;
    end
    if (fatal_seen != 1 || !bus_err_sent) begin
      $error("expected one fatal block from the bus error, saw %0d", fatal_seen);
      errors++;
    end
    if (aborts_seen != expected_aborts) begin
      $error("expected %0d aborts, saw %0d", expected_aborts, aborts_seen);
      errors++;
    end
    if (upsets && (flips.sum() == 0 || retries == 0 || tmr_events == 0)) begin
      $error("upset run: %0d flips, %0d retries, %0d voting events", flips.sum(), retries,
             tmr_events);
      errors++;
    end
    $display("%0d cases, %0d blocks ok, %0d columns checked, %0d requests, %0d retries",
             num_cases, blocks_ok, checked_cols, requests, retries);
    $display("%0d dropped deliveries", deliveries_dropped);
    $display("flips: block %0d source %0d buffer %0d word %0d accumulator %0d tb crc %0d",
             flips[0], flips[1], flips[2], flips[3], flips[4], flips[5]);
    $display("flips: cb crc %0d low beat %0d column %0d packer control %0d pad %0d", flips[6],
             flips[7], flips[8], flips[9], flips[10]);
    $display("double flips in the buffer %0d, staged beat %0d", flips[11], flips[12]);
    $display("%0d corrected, %0d voting events, %0d cycles", corrected, tmr_events, cycle);
    if (errors == 0) begin
      $display("PASS crcattach");
    end else begin
      $fatal(1, "FAIL crcattach: %0d errors", errors);
    end
    $finish;
  end

endmodule
