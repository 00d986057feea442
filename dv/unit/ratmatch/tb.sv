module tb;
  import mnc_pkg::*;

  localparam mnc_cfg_t Cfg = MncCfgCodec;
  localparam int unsigned ZMax = Cfg.ZMax;
  localparam int unsigned RmFields = 16;
  localparam int unsigned MaxJobs = 32;
  localparam int unsigned MaxBlocks = 4;
  localparam int unsigned MaxCw = NumColsMax - 2;
  localparam int unsigned MaxBeats = 2048;
  localparam longint unsigned WatchdogCycles = 400_000;
  localparam string CaseDir = "dv/tests/cases/enc";
  localparam logic [7:0] Untouched = 8'hA5;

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
  logic             cmd_valid;
  logic             cmd_ready;
  mnc_blk_cmd_t     cmd;
  logic             done_valid;
  logic             done_ready;
  mnc_unload_done_t done;
  logic             cw_valid;
  logic             cw_ready;
  mnc_col_t         cw_col;
  col_bits_t        cw_bits;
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
  logic [1:0]       idle_job;
  mnc_err_t         err;

  mnc_ratmatch #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .cmd_valid_i     (cmd_valid),
    .cmd_ready_o     (cmd_ready),
    .cmd_i           (cmd),
    .done_valid_o    (done_valid),
    .done_ready_i    (done_ready),
    .done_o          (done),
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
    .idle_job_o      (idle_job),
    .err_o           (err)
  );

  // cases
  logic [31:0]  fields[MaxJobs*RmFields];
  int unsigned  num_jobs;
  int unsigned  slverr_job;
  int unsigned  abort_fill_job;
  int unsigned  abort_run_job;
  bit           upsets;
  bit           upset_state;
  bit           upset_fifo;
  bit           perf;

  function automatic int unsigned field(int unsigned index, int unsigned name);
    return fields[index*RmFields+name];
  endfunction

  function automatic int unsigned cols_of(int unsigned index);
    return field(index, 0) == 2 ? ColsBg2 : ColsBg1;
  endfunction

  // odd jobs start 256 bytes below a 1 MiB boundary, so their later blocks carry into the
  // upper half of the request address
  function automatic mnc_addr_t base_of(int unsigned index);
    return mnc_addr_t'(40'h10_0000_0000) + mnc_addr_t'(index) * mnc_addr_t'(40'h100_0000) +
           ((index % 2 == 1) ? mnc_addr_t'(40'hf_ff00) : '0);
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
    if (!$value$plusargs("slverr=%d", slverr_job)) begin
      slverr_job = MaxJobs;
    end
    if (!$value$plusargs("abort_fill=%d", abort_fill_job)) begin
      abort_fill_job = MaxJobs;
    end
    if (!$value$plusargs("abort_run=%d", abort_run_job)) begin
      abort_run_job = MaxJobs;
    end
    upsets = $test$plusargs("upsets");
    upset_state = $test$plusargs("upset_state");
    upset_fifo  = $test$plusargs("upset_fifo");
    // the copies' own invariants break under a forced flip, the unit's checks stay on
    if (upset_state) begin
      $assertoff(0, u_dut.g_fill[0].u_fill, u_dut.g_fill[1].u_fill);
      $assertoff(0, u_dut.g_div[0].u_div, u_dut.g_div[1].u_div);
      $assertoff(0, u_dut.u_stream.g_copy[0].u_read, u_dut.u_stream.g_copy[1].u_read);
      $assertoff(0, u_dut.u_stream.g_copy[0].u_pack, u_dut.u_stream.g_copy[1].u_pack);
    end
    // a flagged block leaves its readers stalled on a group until the repeat starts them again
    if (upset_fifo) begin
      $assertoff(0, u_dut.u_stream.g_copy[0].u_read, u_dut.u_stream.g_copy[1].u_read);
    end
    perf   = $test$plusargs("perf");
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == 3) begin
      rst_n <= 1'b1;
    end
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: rate matcher test did not finish");
    end
  end

  // memory behind the write client
  logic [7:0]  memory[mnc_addr_t];
  mnc_dma_req_t pending[$];
  int unsigned responses_due[$];
  int unsigned beat_in_req = 0;
  int unsigned requests = 0;
  int unsigned slverr_sent = 0;
  longint unsigned last_beat_cycle = 0;
  longint unsigned last_col_cycle = 0;

  always @(posedge clk) begin
    req_ready  <= rst_n && (perf || $urandom_range(0, 3) != 0);
    data_ready <= rst_n && (perf || $urandom_range(0, 4) != 0);
    if (rst_n && req_valid && req_ready) begin
      pending.push_back(req);
      requests++;
    end
    if (rst_n && data_valid && data_ready) begin
      mnc_dma_req_t head;
      if (pending.size() == 0) begin
        $error("data beat without a request");
        errors++;
      end else begin
        head = pending[0];
        for (int b = 0; b < 16; b++) begin
          longint unsigned offset;
          offset = longint'(beat_in_req) * 16 + b;
          if (offset < head.len) begin
            memory[head.addr+mnc_addr_t'(offset)] = data.data[b*8+:8];
          end
        end
        beat_in_req++;
        if (data.last != (beat_in_req * 16 >= head.len)) begin
          $error("last flag wrong on beat %0d of a %0d byte request", beat_in_req, head.len);
          errors++;
        end
        if (beat_in_req * 16 >= head.len) begin
          void'(pending.pop_front());
          beat_in_req = 0;
          // the write response follows the last beat after the memory latency
          responses_due.push_back(perf ? 100 : $urandom_range(2, 60));
          last_beat_cycle = cycle;
        end
      end
    end
  end

  int unsigned current_job = 0;

  initial begin
    resp_valid = 1'b0;
    resp       = '0;
    forever begin
      @(posedge clk);
      if (responses_due.size() != 0) begin
        int unsigned delay;
        delay = responses_due.pop_front();
        repeat (delay) @(posedge clk);
        resp_valid <= 1'b1;
        resp.job   <= 1'(current_job % 2);
        resp.err   <= current_job == slverr_job && slverr_sent == 0;
        if (current_job == slverr_job && slverr_sent == 0) begin
          slverr_sent++;
        end
        do begin
          @(negedge clk);
        end while (!resp_ready);
        @(posedge clk);
        resp_valid <= 1'b0;
      end
    end
  end

  // single upsets in the packed buffer, which its code must correct
  int unsigned flips = 0;
  int unsigned corrected = 0;
  bit          flipped_in_division = 1'b0;
  bit          fresh_fill = 1'b0;

  always @(posedge clk) begin
    // a flip lands between fill and read-out, in the division by Qm, in a word the block uses
    if (rst_n && cw_valid && cw_ready && cw_col.last) begin
      fresh_fill = 1'b1;
    end
    // a repeated block keeps its earlier flip, so it gets no second one
    if (upsets && rst_n && u_dut.div_busy && u_dut.div_den <= 8 && !flipped_in_division &&
        fresh_fill) begin
      int unsigned word;
      fresh_fill = 1'b0;
      word = $urandom_range(0, (u_dut.length_q - 1) / 256);
      if ($urandom_range(0, 1) == 0) begin
        u_dut.g_bank[0].u_ram.flip_bit(word, $urandom_range(0, 127));
      end else begin
        u_dut.g_bank[1].u_ram.flip_bit(word, $urandom_range(0, 127));
      end
      flips++;
    end
    flipped_in_division = u_dut.div_busy;
    if (rst_n && err.valid) begin
      if (err.uncorrectable && err.kind != FaultSelfCheck) begin
        $error("uncorrectable buffer read from single upsets");
        errors++;
      end
      if (err.corrected) begin
        corrected++;
      end
    end
  end


  // single upsets in the unit's own state, one a block, the class changing from block to block;
  // a flip is forced at the falling edge so that the next rising edge works from it
  localparam int unsigned UpsetClasses = 19;
  localparam int unsigned UpsetVoted = 10;
  localparam int unsigned UpsetIdleReader = 11;
  localparam string UpsetNames[UpsetClasses] = '{"stream position", "stream share",
      "stream queue", "queue fill level", "funnel chunk", "packer accumulator", "packer count",
      "write beat", "divider", "fill accumulator", "voted state", "idle reader", "stream turn",
      "read words", "beat buffer count", "fill word count", "divider step count", "fill done flag",
      "fill last flag"};

  logic [1023:0] flip_value;

`define FLIP(path, index) \
  begin \
    flip_value = 1024'(path); \
    flip_value[index] = ~flip_value[index]; \
    force path = flip_value; \
    release path; \
  end

  int unsigned upset_class = 0;
  bit          upset_armed = 1'b0;
  int unsigned upset_delay = 0;
  int          block_upset = -1;
  int unsigned injected[UpsetClasses];
  int unsigned flagged[UpsetClasses];
  int unsigned fatal[UpsetClasses];
  int unsigned missed[UpsetClasses];
  int unsigned self_check_events = 0;
  int unsigned idle_events = 0;
  int unsigned vote_events = 0;

  initial begin
    for (int c = 0; c < UpsetClasses; c++) begin
      injected[c] = 0;
      flagged[c]  = 0;
      fatal[c]    = 0;
      missed[c]   = 0;
    end
  end

  function automatic bit upset_ready(int unsigned kind);
    case (kind)
      0, 1: return u_dut.state_q == 4'd6 && u_dut.run_started_q &&
          u_dut.u_stream.g_copy[0].u_read.state_q == 2'd2 && u_dut.u_stream.g_copy[0].u_read.to_read_sel_q > 8;
      2, 3: return u_dut.state_q == 4'd6 && u_dut.run_started_q &&
          u_dut.u_stream.g_copy[0].u_read.state_q == 2'd2 && u_dut.u_stream.g_copy[0].u_read.fill_q[0] > 2;
      4: return u_dut.state_q == 4'd6 && u_dut.u_stream.g_copy[0].u_read.r3_q.valid &&
          u_dut.u_stream.g_copy[0].u_read.r3_q.count > 2;
      5, 6: return u_dut.state_q == 4'd6 && u_dut.u_stream.g_copy[0].u_pack.state_q == 2'd1 &&
          u_dut.u_stream.g_copy[0].u_pack.count_q > 8;
      7: return u_dut.state_q inside {4'd6, 4'd7} && u_dut.u_stream.g_copy[0].u_pack.u_fifo.count_q != 0;
      8: return u_dut.state_q inside {4'd3, 4'd4} && u_dut.div_busy;
      9: return u_dut.state_q == 4'd1 && u_dut.g_fill[0].u_fill.count_q > 8;
      10: return u_dut.state_q == 4'd6;
      11: return u_dut.state_q == 4'd1;
      12: return u_dut.state_q == 4'd6 && u_dut.run_started_q &&
          u_dut.u_stream.g_copy[0].u_read.state_q == 2'd2 && u_dut.u_stream.g_copy[0].u_read.to_read_sel_q > 8;
      13: return u_dut.state_q == 4'd6 && u_dut.u_stream.g_copy[0].u_read.r2_q.valid &&
          u_dut.u_stream.g_copy[0].u_read.r2_q.count > 2;
      14: return u_dut.state_q inside {4'd6, 4'd7} && u_dut.u_stream.g_copy[0].u_pack.u_fifo.count_q != 0;
      15, 17, 18: return u_dut.state_q == 4'd1 && u_dut.g_fill[0].u_fill.count_q > 8;
      default: return u_dut.state_q inside {4'd3, 4'd4} && u_dut.g_div[0].u_div.busy_q &&
          u_dut.g_div[0].u_div.count_q > 2;
    endcase
  endfunction

  task automatic inject(int unsigned kind);
    int unsigned copy;
    int unsigned bit_index;
    copy = $urandom_range(0, 1);
    case (kind)
      0: begin
        bit_index = $urandom_range(0, 4);
        if (copy == 0) `FLIP(u_dut.u_stream.g_copy[0].u_read.pos_sel_q, bit_index)
        else `FLIP(u_dut.u_stream.g_copy[1].u_read.pos_sel_q, bit_index)
      end
      1: begin
        bit_index = $urandom_range(0, 3);
        if (copy == 0) `FLIP(u_dut.u_stream.g_copy[0].u_read.to_read_sel_q, bit_index)
        else `FLIP(u_dut.u_stream.g_copy[1].u_read.to_read_sel_q, bit_index)
      end
      2: begin
        bit_index = $urandom_range(0, u_dut.u_stream.g_copy[0].u_read.fill_q[0] - 1);
        if (copy == 0) `FLIP(u_dut.u_stream.g_copy[0].u_read.queue_q, bit_index)
        else `FLIP(u_dut.u_stream.g_copy[1].u_read.queue_q, bit_index)
      end
      3: begin
        bit_index = $urandom_range(0, 1);
        if (copy == 0) `FLIP(u_dut.u_stream.g_copy[0].u_read.fill_q, bit_index)
        else `FLIP(u_dut.u_stream.g_copy[1].u_read.fill_q, bit_index)
      end
      4: begin
        bit_index = $urandom_range(0, u_dut.u_stream.g_copy[0].u_read.r3_q.count - 1);
        if (copy == 0) `FLIP(u_dut.u_stream.g_copy[0].u_read.chunk_q, bit_index)
        else `FLIP(u_dut.u_stream.g_copy[1].u_read.chunk_q, bit_index)
      end
      5: begin
        bit_index = $urandom_range(0, u_dut.u_stream.g_copy[0].u_pack.count_q - 1);
        if (copy == 0) `FLIP(u_dut.u_stream.g_copy[0].u_pack.acc_q, bit_index)
        else `FLIP(u_dut.u_stream.g_copy[1].u_pack.acc_q, bit_index)
      end
      6: begin
        bit_index = $urandom_range(0, 2);
        if (copy == 0) `FLIP(u_dut.u_stream.g_copy[0].u_pack.count_q, bit_index)
        else `FLIP(u_dut.u_stream.g_copy[1].u_pack.count_q, bit_index)
      end
      7: begin
        // the beat at the head of the driving packer's buffer, the one leaving next
        bit_index = $urandom_range(1, 128);
        if (u_dut.u_stream.g_copy[0].u_pack.u_fifo.rd_ptr_q.index == 0) begin
          `FLIP(u_dut.u_stream.g_copy[0].u_pack.u_fifo.storage_q[0], bit_index)
        end else begin
          `FLIP(u_dut.u_stream.g_copy[0].u_pack.u_fifo.storage_q[1], bit_index)
        end
      end
      8: begin
        bit_index = $urandom_range(0, 3);
        if (copy == 0) `FLIP(u_dut.g_div[0].u_div.rem_q, bit_index)
        else `FLIP(u_dut.g_div[1].u_div.rem_q, bit_index)
      end
      9: begin
        bit_index = $urandom_range(0, u_dut.g_fill[0].u_fill.count_q - 1);
        if (copy == 0) `FLIP(u_dut.g_fill[0].u_fill.acc_q, bit_index)
        else `FLIP(u_dut.g_fill[1].u_fill.acc_q, bit_index)
      end
      10: begin
        // one bit in one copy of every voted register, each outvoted on its own
        bit_index = $urandom_range(0, $bits(u_dut.ctrl) - 1);
        if (copy == 0) `FLIP(u_dut.u_ctrl.u_copy1.value_q, bit_index)
        else `FLIP(u_dut.u_ctrl.u_copy2.value_q, bit_index)
        bit_index = $urandom_range(0, $bits(u_dut.start_state) - 1);
        if (copy == 0) `FLIP(u_dut.u_start.u_copy1.value_q, bit_index)
        else `FLIP(u_dut.u_start.u_copy2.value_q, bit_index)
        bit_index = $urandom_range(0, $bits(u_dut.saved[0]) - 1);
        if (copy == 0) `FLIP(u_dut.g_saved[0].u_saved.u_copy1.value_q, bit_index)
        else `FLIP(u_dut.g_saved[0].u_saved.u_copy2.value_q, bit_index)
        bit_index = $urandom_range(0, $bits(u_dut.saved[1]) - 1);
        if (copy == 0) `FLIP(u_dut.g_saved[1].u_saved.u_copy1.value_q, bit_index)
        else `FLIP(u_dut.g_saved[1].u_saved.u_copy2.value_q, bit_index)
        bit_index = $urandom_range(0, $bits(u_dut.geometry) - 1);
        if (copy == 0) `FLIP(u_dut.u_geometry.u_copy1.value_q, bit_index)
        else `FLIP(u_dut.u_geometry.u_copy2.value_q, bit_index)
        bit_index = $urandom_range(0, $bits(u_dut.req_q) - 1);
        if (copy == 0) `FLIP(u_dut.u_req.u_copy1.value_q, bit_index)
        else `FLIP(u_dut.u_req.u_copy2.value_q, bit_index)
        bit_index = $urandom_range(0, $bits(u_dut.end_q) - 1);
        if (copy == 0) `FLIP(u_dut.u_end.u_copy1.value_q, bit_index)
        else `FLIP(u_dut.u_end.u_copy2.value_q, bit_index)
        bit_index = $urandom_range(0, $bits(u_dut.inputs) - 1);
        if (copy == 0) `FLIP(u_dut.u_inputs.u_copy1.value_q, bit_index)
        else `FLIP(u_dut.u_inputs.u_copy2.value_q, bit_index)
        bit_index = $urandom_range(0, $bits(u_dut.block) - 1);
        if (copy == 0) `FLIP(u_dut.u_block.u_copy1.value_q, bit_index)
        else `FLIP(u_dut.u_block.u_copy2.value_q, bit_index)
      end
      12: begin
        if (copy == 0) `FLIP(u_dut.u_stream.g_copy[0].u_read.turn_q, 0)
        else `FLIP(u_dut.u_stream.g_copy[1].u_read.turn_q, 0)
      end
      13: begin
        // a bit of the two read words that the chunk in flight takes
        bit_index = u_dut.u_stream.g_copy[0].u_read.r2_q.offset +
            $urandom_range(0, u_dut.u_stream.g_copy[0].u_read.r2_q.count - 1);
        if (copy == 0) `FLIP(u_dut.u_stream.g_copy[0].u_read.words_q, bit_index)
        else `FLIP(u_dut.u_stream.g_copy[1].u_read.words_q, bit_index)
      end
      14: begin
        if (copy == 0) `FLIP(u_dut.u_stream.g_copy[0].u_pack.u_fifo.count_q, 0)
        else `FLIP(u_dut.u_stream.g_copy[1].u_pack.u_fifo.count_q, 0)
      end
      15: begin
        if (copy == 0) `FLIP(u_dut.g_fill[0].u_fill.word_q, 0)
        else `FLIP(u_dut.g_fill[1].u_fill.word_q, 0)
      end
      16: begin
        if (copy == 0) `FLIP(u_dut.g_div[0].u_div.count_q, 0)
        else `FLIP(u_dut.g_div[1].u_div.count_q, 0)
      end
      // The driving copy claims its fill done, or the checking copy ends early, while columns
      // are still to come. Each is injected once a run, so the copy is fixed.
      17: `FLIP(u_dut.g_fill[0].u_fill.filled_q, 0)
      18: `FLIP(u_dut.g_fill[1].u_fill.cols_done_q, 0)
      default: begin
        // the checking reader starts running on its own while the block is filled
        if (copy == 0) begin
          force u_dut.u_stream.g_copy[1].u_read.state_q = type(u_dut.u_stream.g_copy[1].u_read.state_q)'(2);
        end else begin
          force u_dut.u_stream.g_copy[1].u_read.state_q = type(u_dut.u_stream.g_copy[1].u_read.state_q)'(1);
        end
        release u_dut.u_stream.g_copy[1].u_read.state_q;
      end
    endcase
  endtask

  always @(negedge clk) begin
    if (upset_state && rst_n && upset_armed && upset_ready(upset_class)) begin
      if (upset_delay != 0) begin
        upset_delay--;
      end else begin
        inject(upset_class);
        injected[upset_class]++;
        block_upset = int'(upset_class);
        upset_armed = 1'b0;
        upset_class = (upset_class + 1) % UpsetClasses;
      end
    end
  end

  always @(posedge clk) begin
    if (upset_state && rst_n && err.valid) begin
      if (err.kind == FaultSelfCheck) begin
        self_check_events++;
        if (block_upset == UpsetIdleReader) begin
          idle_events++;
        end
      end
      if (err.kind == FaultTmr) begin
        vote_events++;
      end
    end
  end

  // a fresh block gets an upset, a block written again after a flag gets none
  task automatic arm_upset();
    if (upset_state) begin
      if (upset_armed) begin
        missed[upset_class]++;
      end
      upset_armed = 1'b1;
      upset_delay = $urandom_range(0, 24);
      block_upset = -1;
    end
  endtask

  // Count and pointer flips in one packer's beat fifo. A fresh block gets one flip while the
  // unit is idle before its command and one in its run, with a beat in the fifo, with the fifo
  // empty, or with the fifo empty as a beat arrives. The first and the last must flag the block
  // and the second changes nothing. The cases step through phase, copy and bit, and the job
  // list runs three times.
  localparam int unsigned FifoFlipBits = 6;
  localparam int unsigned FifoPhases = 3;
  localparam int unsigned FifoRunCases = FifoPhases * 2 * FifoFlipBits;
  localparam int unsigned FifoIdleCases = 2 * FifoFlipBits;
  localparam int unsigned FifoPasses = 3;
  localparam string FifoPhaseNames[FifoPhases] = '{"beat held", "fifo empty", "beat arriving"};
  localparam bit FifoPhaseFlags[FifoPhases] = '{1'b1, 1'b0, 1'b1};

  int unsigned fifo_idle_case = 0;
  int unsigned fifo_run_case = 0;
  bit          fifo_armed = 1'b0;
  int unsigned fifo_delay = 0;
  int          fifo_block_case = -1;
  int unsigned fifo_injected[FifoPhases] = '{0, 0, 0};
  int unsigned fifo_flagged[FifoPhases] = '{0, 0, 0};
  int unsigned fifo_masked[FifoPhases] = '{0, 0, 0};
  int unsigned fifo_unplaced = 0;
  int unsigned err_events = 0;

  always @(posedge clk) begin
    if (rst_n && err.valid) begin
      err_events++;
    end
  end

  function automatic string fifo_flip_name(int unsigned copy, int unsigned bit_index);
    string names[3] = '{"count_q", "wr_ptr_q", "rd_ptr_q"};
    return $sformatf("copy %0d %s bit %0d", copy, names[bit_index/2], bit_index % 2);
  endfunction

  task automatic fifo_flip(int unsigned copy, int unsigned bit_index);
    case (bit_index / 2)
      0: begin
        if (copy == 0) `FLIP(u_dut.u_stream.g_copy[0].u_pack.u_fifo.count_q, bit_index % 2)
        else `FLIP(u_dut.u_stream.g_copy[1].u_pack.u_fifo.count_q, bit_index % 2)
      end
      1: begin
        if (copy == 0) `FLIP(u_dut.u_stream.g_copy[0].u_pack.u_fifo.wr_ptr_q, bit_index % 2)
        else `FLIP(u_dut.u_stream.g_copy[1].u_pack.u_fifo.wr_ptr_q, bit_index % 2)
      end
      default: begin
        if (copy == 0) `FLIP(u_dut.u_stream.g_copy[0].u_pack.u_fifo.rd_ptr_q, bit_index % 2)
        else `FLIP(u_dut.u_stream.g_copy[1].u_pack.u_fifo.rd_ptr_q, bit_index % 2)
      end
    endcase
  endtask

  function automatic bit fifo_error(int unsigned copy);
    return copy == 0 ? u_dut.u_stream.g_copy[0].u_pack.u_fifo.error_o :
        u_dut.u_stream.g_copy[1].u_pack.u_fifo.error_o;
  endfunction

  function automatic bit fifo_placed(int unsigned phase);
    if (!(u_dut.state_q == 4'd6 && u_dut.run_started_q && !u_dut.upset_q)) begin
      return 1'b0;
    end
    if (phase == 0) begin
      return u_dut.u_stream.g_copy[0].u_pack.u_fifo.count_q != 0;
    end
    return u_dut.u_stream.g_copy[0].u_pack.state_q == 2'd1 &&
        u_dut.u_stream.g_copy[0].u_pack.u_fifo.count_q == 0 &&
        u_dut.u_stream.g_copy[0].u_pack.emit == (phase == 2);
  endfunction

  function automatic int unsigned fifo_case_phase(int unsigned run_case);
    return run_case % FifoPhases;
  endfunction

  function automatic int unsigned fifo_case_copy(int unsigned run_case);
    return (run_case / FifoPhases) % 2;
  endfunction

  function automatic int unsigned fifo_case_bit(int unsigned run_case);
    return (run_case / (2 * FifoPhases)) % FifoFlipBits;
  endfunction

  // an idle flip must change nothing, so no event and no disagreement follows
  task automatic fifo_idle_upset();
    int unsigned copy;
    int unsigned bit_index;
    int unsigned events;
    @(negedge clk);
    if (u_dut.state_q != 4'd0 || u_dut.u_stream.g_copy[0].u_pack.u_fifo.count_q != 0 ||
        u_dut.u_stream.g_copy[1].u_pack.u_fifo.count_q != 0) begin
      $error("the unit is not idle with empty beat fifos before a block");
      errors++;
    end
    copy      = fifo_idle_case % 2;
    bit_index = (fifo_idle_case / 2) % FifoFlipBits;
    events    = err_events;
    fifo_flip(copy, bit_index);
    fifo_idle_case++;
    #1;
    if (!fifo_error(copy)) begin
      $error("an idle flip of %s gave no fifo error", fifo_flip_name(copy, bit_index));
      errors++;
    end
    repeat (6) begin
      @(negedge clk);
      if (u_dut.stream_differ || u_dut.out_data_valid_o || u_dut.state_q != 4'd0) begin
        $error("an idle flip of %s changed the unit", fifo_flip_name(copy, bit_index));
        errors++;
        break;
      end
    end
    if (err_events != events) begin
      $error("an idle flip of %s gave an error event", fifo_flip_name(copy, bit_index));
      errors++;
    end
    @(posedge clk);
  endtask

  always @(negedge clk) begin
    if (upset_fifo && rst_n && fifo_armed && fifo_placed(fifo_case_phase(fifo_run_case))) begin
      if (fifo_delay != 0) begin
        fifo_delay--;
      end else begin
        fifo_flip(fifo_case_copy(fifo_run_case), fifo_case_bit(fifo_run_case));
        fifo_injected[fifo_case_phase(fifo_run_case)]++;
        fifo_block_case = int'(fifo_run_case);
        fifo_run_case++;
        fifo_armed = 1'b0;
        #1;
        if (!fifo_error(fifo_case_copy(fifo_block_case))) begin
          $error("a flip of %s gave no fifo error",
                 fifo_flip_name(fifo_case_copy(fifo_block_case), fifo_case_bit(fifo_block_case)));
          errors++;
        end
      end
    end
  end

  task automatic arm_fifo_upset();
    if (upset_fifo) begin
      fifo_idle_upset();
      fifo_armed      = 1'b1;
      fifo_delay      = $urandom_range(0, 3);
      fifo_block_case = -1;
    end
  endtask

  // the block's done, with the run flip counted as flagged or masked
  function automatic bit fifo_upset_flagged(int unsigned index, int unsigned block);
    int unsigned phase;
    string       what;
    bit          flagged;
    if (fifo_armed) begin
      fifo_unplaced++;
      fifo_armed = 1'b0;
    end
    if (!upset_fifo || fifo_block_case < 0) begin
      return 1'b0;
    end
    phase   = fifo_case_phase(fifo_block_case);
    what    = fifo_flip_name(fifo_case_copy(fifo_block_case), fifo_case_bit(fifo_block_case));
    flagged = done.status == StageRetry && done.kind == FaultSelfCheck;
    fifo_block_case = -1;
    if (flagged) begin
      fifo_flagged[phase]++;
    end else if (done.status == StageOk) begin
      fifo_masked[phase]++;
    end
    if (flagged != FifoPhaseFlags[phase] && (flagged || done.status == StageOk)) begin
      $error("job %0d block %0d: a flip of %s, %s, was %s", index, block, what,
             FifoPhaseNames[phase], flagged ? "flagged" : "not flagged");
      errors++;
    end
    return flagged;
  endfunction

  always @(posedge clk) begin
    done_ready <= rst_n && (perf || $urandom_range(0, 1) != 0);
    if (rst_n && cw_valid && cw_ready && cw_col.last) begin
      last_col_cycle = cycle;
    end
    if (perf && rst_n && done_valid && done_ready) begin
      $display("rate matching cycles, job %0d block %0d: %0d to the last beat, %0d to done",
               current_job, done.cb, last_beat_cycle - last_col_cycle, cycle - last_col_cycle);
    end
  end

  // one block: command, then its columns unless the block is held for a repeat
  task automatic send_cmd(int unsigned index, int unsigned block);
    cmd_valid      <= 1'b1;
    cmd            <= '0;
    cmd.job        <= 1'(index % 2);
    cmd.cb         <= CbWidth'(block);
    cmd.num_cb     <= CbWidth'(field(index, 8));
    cmd.last_cb    <= block == field(index, 8) - 1;
    cmd.bg         <= field(index, 0) == 2;
    cmd.zc         <= ZcWidth'(field(index, 1));
    cmd.ils        <= 3'(field(index, 2));
    cmd.kprime     <= KWidth'(field(index, 3));
    cmd.filler     <= KWidth'(field(index, 4));
    cmd.ncb        <= NcbWidth'(field(index, 5));
    cmd.k0         <= NcbWidth'(field(index, 6));
    cmd.qm         <= 4'(field(index, 7));
    cmd.e          <= EWidth'(field(index, 10 + block));
    cmd.out_addr   <= base_of(index);
    do begin
      @(negedge clk);
    end while (!cmd_ready);
    @(posedge clk);
    cmd_valid <= 1'b0;
    cmd       <= 'x;
  endtask

  task automatic send_cols(int unsigned index, int unsigned block, bit restart, bit cut = 1'b0);
    col_bits_t cols[MaxCw];
    $readmemh($sformatf("%s/rm_cw_%02d_%0d.hex", CaseDir, index, block), cols, 0,
              cols_of(index) - 3);
    for (int c = 2; c < cols_of(index); c++) begin
      while (!perf && gap[1:0] == 0) begin
        cw_valid <= 1'b0;
        @(posedge clk);
      end
      cw_valid    <= 1'b1;
      cw_col      <= '0;
      cw_col.job  <= 1'(index % 2);
      cw_col.cb   <= CbWidth'(block);
      cw_col.col  <= ColWidth'(c);
      cw_col.last <= c == cols_of(index) - 1;
      cw_bits     <= cols[c-2];
      // a first delivery cut short and marked, as after an uncorrectable encoder read
      if (restart && c == 5) begin
        cw_col.err  <= 1'b1;
        cw_bits     <= ~cols[c-2];
      end
      do begin
        @(negedge clk);
      end while (!cw_ready);
      @(posedge clk);
      // a delivery cut short and started again from column 2
      if (cut && c == 6) begin
        break;
      end
    end
    cw_valid <= 1'b0;
    cw_col   <= 'x;
    cw_bits  <= 'x;
  endtask

  // block 1 of a job aborted while it is filled or written, after which the job runs again
  int unsigned aborts = 0;

  task automatic abort_block(int unsigned index, int unsigned block, bit in_run);
    fork
      send_cols(index, block, 1'b0);
      begin
        if (in_run) begin
          do begin
            @(negedge clk);
          end while (!(u_dut.state_q == 4'd6 && u_dut.run_started_q));
          repeat ($urandom_range(0, 8)) @(negedge clk);
        end else begin
          do begin
            @(negedge clk);
          end while (!(u_dut.state_q == 4'd1 && u_dut.g_fill[0].u_fill.word_q > 2));
        end
        @(posedge clk);
        abort_job[index%2] <= 1'b1;
        $display("job %0d block %0d aborted in state %0d at cycle %0d", index, block,
                 u_dut.state_q, cycle);
      end
    join
    repeat (4) @(posedge clk);
    while (!idle_job[index%2]) begin
      @(posedge clk);
    end
    abort_job[index%2] <= 1'b0;
    repeat (2) @(posedge clk);
    aborts++;
  endtask

  int unsigned retries = 0;
  int unsigned blocks = 0;
  bit          all_sent = 1'b0;

  initial begin
    cmd_valid = 1'b0;
    cmd       = 'x;
    cw_valid  = 1'b0;
    cw_col    = 'x;
    cw_bits   = 'x;
    abort_job = '0;
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    @(posedge clk);
    for (int pass = 0; pass < (upset_fifo ? FifoPasses : 1); pass++) begin
      memory.delete();
      for (int i = 0; i < num_jobs; i++) begin
        current_job = i;
        for (int k = 0; k < field(i, 8); k++) begin
          arm_upset();
          arm_fifo_upset();
          send_cmd(i, k);
          if (k == 1 && ((i == abort_fill_job && aborts == 0) ||
              (i == abort_run_job && aborts == (abort_fill_job < num_jobs ? 1 : 0)))) begin
            abort_block(i, k, i == abort_run_job);
            k = -1;
            continue;
          end
          if (i == 3 && k == 0) begin
            send_cols(i, k, 1'b1);
            @(posedge clk);
          end
          if (i == 6 && k == 1) begin
            send_cols(i, k, 1'b0, 1'b1);
            @(posedge clk);
          end
          send_cols(i, k, 1'b0);
          forever begin
            do begin
              @(negedge clk);
            end while (!(done_valid && done_ready));
            @(posedge clk);
            if (done.cb != CbWidth'(k) || done.job != 1'(i % 2)) begin
              $error("job %0d: done for cb %0d, expected %0d", i, done.cb, k);
              errors++;
            end
            if (fifo_upset_flagged(i, k)) begin
              retries++;
              send_cmd(i, k);
              continue;
            end
            if (done.status == StageRetry && i == slverr_job && done.kind == FaultSlvErr) begin
              retries++;
              send_cmd(i, k);
              continue;
            end
            if (upset_state && done.status != StageOk) begin
              $display("job %0d block %0d: status %0d kind %0d after an upset of class %0d", i, k,
                       done.status, done.kind, block_upset);
            end
            // a flagged block is written again from the held block, and a lost fill is filled
            // again from a second delivery, as job control and the encoder do it
            if (upset_state && done.kind == FaultSelfCheck && block_upset >= 0) begin
              upset_armed = 1'b0;
              if (done.status == StageRetry) begin
                flagged[block_upset]++;
                retries++;
                send_cmd(i, k);
                continue;
              end
              if (done.status == StageFatal) begin
                fatal[block_upset]++;
                retries++;
                send_cmd(i, k);
                send_cols(i, k, 1'b0);
                continue;
              end
            end
            if (done.status != StageOk) begin
              $error("job %0d block %0d: status %0d kind %0d", i, k, done.status, done.kind);
              errors++;
            end
            break;
          end
          if (upset_armed) begin
            missed[upset_class]++;
            upset_armed = 1'b0;
          end
          blocks++;
        end
        repeat (4) @(posedge clk);
        check_job(i);
      end
    end
    all_sent = 1'b1;
  end

  // every byte of the stream as expected, and nothing written past it
  int unsigned checked_bytes = 0;

  task automatic check_job(int unsigned index);
    logic [127:0] beats[MaxBeats];
    int unsigned  bits;
    int unsigned  bytes;
    int unsigned  bad;
    bits  = field(index, 14);
    bytes = (bits + 7) / 8;
    $readmemh($sformatf("%s/rm_out_%02d.hex", CaseDir, index), beats, 0, (bytes + 15) / 16 - 1);
    bad = 0;
    for (int unsigned b = 0; b < bytes + 16; b++) begin
      mnc_addr_t  addr;
      logic [7:0] seen;
      logic [7:0] expected;
      addr     = base_of(index) + mnc_addr_t'(b);
      seen     = memory.exists(addr) ? memory[addr] : Untouched;
      expected = (b < bytes) ? beats[b/16][(b%16)*8+:8] : Untouched;
      if (b >= bytes && memory.exists(addr)) begin
        expected = 8'hxx;
        if (bad < 4) begin
          $error("job %0d: byte %0d written past the stream of %0d bytes", index, b, bytes);
        end
        bad++;
      end else if (seen !== expected) begin
        if (bad < 4) begin
          $error("job %0d (bg%0d zc %0d qm %0d): byte %0d is %h, expected %h", index,
                 field(index, 0), field(index, 1), field(index, 7), b, seen, expected);
        end
        bad++;
      end
    end
    errors += bad;
    checked_bytes += bytes;
  endtask

  initial begin
    wait (all_sent);
    repeat (20) @(posedge clk);
    if (idle_job != 2'b11) begin
      $error("unit not idle at the end");
      errors++;
    end
    if (upset_state) begin
      for (int c = 0; c < UpsetClasses; c++) begin
        $display("upset class %-20s %0d injected, %0d rewritten, %0d filled again, %0d not placed",
                 UpsetNames[c], injected[c], flagged[c], fatal[c], missed[c]);
        if (injected[c] == 0) begin
          $error("upset class %s was never injected", UpsetNames[c]);
          errors++;
        end
        // the voted state corrects its upsets, the idle reader is cleared by the next start,
        // and every other class must be caught at least once
        if (c inside {UpsetVoted, UpsetIdleReader} && (flagged[c] != 0 || fatal[c] != 0)) begin
          $error("an upset of class %s flagged its block", UpsetNames[c]);
          errors++;
        end
        if (!(c inside {UpsetVoted, UpsetIdleReader}) && flagged[c] + fatal[c] == 0) begin
          $error("no upset of class %s was flagged", UpsetNames[c]);
          errors++;
        end
        if (c inside {9, 15, 17, 18} && flagged[c] != 0) begin
          $error("an upset of the fill was flagged for a rewrite, which repeats its bad fill");
          errors++;
        end
      end
      if (self_check_events == 0 || vote_events == 0 || idle_events == 0) begin
        $error("upset run: %0d self-check events (%0d of the idle reader), %0d voting events",
               self_check_events, idle_events, vote_events);
        errors++;
      end
    end
    if (upset_fifo) begin
      for (int p = 0; p < FifoPhases; p++) begin
        $display("fifo flips in the run, %-13s %0d injected, %0d rewritten, %0d masked",
                 FifoPhaseNames[p], fifo_injected[p], fifo_flagged[p], fifo_masked[p]);
      end
      $display("fifo flips while idle: %0d, blocks without a run flip: %0d", fifo_idle_case,
               fifo_unplaced);
      if (fifo_run_case < FifoRunCases || fifo_idle_case < FifoIdleCases) begin
        $error("fifo flips: %0d of %0d run cases and %0d of %0d idle cases made", fifo_run_case,
               FifoRunCases, fifo_idle_case, FifoIdleCases);
        errors++;
      end
    end
    if (aborts != 32'(abort_fill_job < num_jobs) + 32'(abort_run_job < num_jobs)) begin
      $error("%0d aborts made", aborts);
      errors++;
    end
    if (slverr_job < num_jobs && retries != 1 && !upset_state) begin
      $error("expected one repeated block after the write error, saw %0d", retries);
      errors++;
    end
    if (upsets && (flips == 0 || corrected == 0)) begin
      $error("upset run: %0d flips, %0d corrected reads", flips, corrected);
      errors++;
    end
    $display("%0d jobs, %0d blocks, %0d bytes checked, %0d requests, %0d repeats, %0d flips, %0d corrected, %0d cycles",
             num_jobs, blocks, checked_bytes, requests, retries, flips, corrected, cycle);
    if (errors == 0) begin
      $display("PASS ratmatch");
    end else begin
      $fatal(1, "FAIL ratmatch: %0d errors", errors);
    end
    $finish;
  end

endmodule
