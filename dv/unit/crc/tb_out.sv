module tb;
  import mnc_pkg::*;

`ifdef MNC_TB_ZMAX96
  localparam mnc_cfg_t Cfg = MncCfgZMax96;
`else
  localparam mnc_cfg_t Cfg = MncCfgDefault;
`endif
  localparam int unsigned ZMax = Cfg.ZMax;
  localparam int unsigned WordBytes = AxiDataWidth / 8;
  localparam logic [23:0] PolyCrc24A = 24'h864cfb;
  localparam logic [23:0] PolyCrc24B = 24'h800063;

  // output FIFO of two entries, a pointer has a wrap bit and an index bit
  localparam int unsigned FifoCountWidth = 2;
  localparam int unsigned FifoPtrWidth = 2;

  // block states of the unit
  localparam logic [2:0] StIdle = 3'd0;
  localparam logic [2:0] StCheck = 3'd1;
  localparam logic [2:0] StEmit = 3'd4;

  typedef enum int {
    FifoCount,
    FifoWrite,
    FifoRead
  } fifo_reg_e;

  typedef enum int {
    PhaseIdle,
    PhaseCheck,
    PhaseEmit,
    PhaseEmitEmpty,
    NumPhases
  } phase_e;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // reset falls before the first clock edge, as an asynchronous reset does in hardware
  initial #1 rst_n = 1'b0;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 2000000) begin
      $fatal(1, "watchdog: output stage test did not finish");
    end
  end

  // unit
  logic             unload_cmd_valid = 1'b0;
  logic             unload_cmd_ready;
  mnc_blk_cmd_t     unload_cmd = '0;
  logic             verdict_valid;
  logic             verdict_ready = 1'b0;
  mnc_verdict_t     verdict;
  logic             commit_valid = 1'b0;
  logic             commit_ready;
  mnc_commit_t      commit = '0;
  logic             done_valid;
  logic             done_ready = 1'b0;
  mnc_unload_done_t done;
  logic             hd_valid = 1'b0;
  logic             hd_ready;
  mnc_hd_ctl_t      hd_ctl = '0;
  logic [ZMax-1:0]  hd_bits = '0;
  logic             req_valid;
  logic             req_ready = 1'b0;
  mnc_dma_req_t     req;
  logic             data_valid;
  logic             data_ready = 1'b0;
  mnc_dma_wdata_t   data;
  logic             resp_valid = 1'b0;
  logic             resp_ready;
  mnc_dma_wresp_t   resp = '0;
  logic [1:0]       idle_job;
  mnc_err_t         err;

  mnc_crc #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .unload_cmd_valid_i (unload_cmd_valid),
    .unload_cmd_ready_o (unload_cmd_ready),
    .unload_cmd_i       (unload_cmd),
    .verdict_valid_o    (verdict_valid),
    .verdict_ready_i    (verdict_ready),
    .verdict_o          (verdict),
    .commit_valid_i     (commit_valid),
    .commit_ready_o     (commit_ready),
    .commit_i           (commit),
    .unload_done_valid_o(done_valid),
    .unload_done_ready_i(done_ready),
    .unload_done_o      (done),
    .hd_valid_i         (hd_valid),
    .hd_ready_o         (hd_ready),
    .hd_ctl_i           (hd_ctl),
    .hd_bits_i          (hd_bits),
    .out_req_valid_o    (req_valid),
    .out_req_ready_i    (req_ready),
    .out_req_o          (req),
    .out_data_valid_o   (data_valid),
    .out_data_ready_i   (data_ready),
    .out_data_o         (data),
    .out_resp_valid_i   (resp_valid),
    .out_resp_ready_o   (resp_ready),
    .out_resp_i         (resp),
    .abort_job_i        (2'b00),
    .idle_job_o         (idle_job),
    .err_o              (err)
  );

  // memory and write client
  typedef struct {
    longint      addr;
    int unsigned len;
    int unsigned beats;
    int unsigned taken;
    bit          job;
  } request_t;

  logic [7:0]  mem[longint];
  request_t    requests[$];
  bit          responses[$];
  int unsigned beats_seen;
  int unsigned data_ready_pct;

  always @(negedge clk) begin
    req_ready  = $urandom_range(99) < 50;
    data_ready = requests.size() != 0 && $urandom_range(99) < data_ready_pct;
    if (!resp_valid && responses.size() != 0 && $urandom_range(99) < 30) begin
      resp_valid = 1'b1;
      resp.job   = responses[0];
      resp.err   = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (data_valid && data_ready) begin
        request_t head;
        head = requests[0];
        for (int unsigned b = 0; b < WordBytes; b++) begin
          if (head.taken * WordBytes + b < head.len) begin
            mem[head.addr+head.taken*WordBytes+b] = data.data[8*b+:8];
          end
        end
        if (data.last !== (head.taken == head.beats - 1)) begin
          $error("beat %0d of %0d: last %b", head.taken, head.beats, data.last);
          errors++;
        end
        beats_seen++;
        head.taken++;
        requests[0] = head;
        if (head.taken == head.beats) begin
          responses.push_back(head.job);
          void'(requests.pop_front());
        end
      end
      if (req_valid && req_ready) begin
        request_t fresh;
        fresh.addr  = longint'(req.addr);
        fresh.len   = req.len;
        fresh.beats = (req.len + WordBytes - 1) / WordBytes;
        fresh.taken = 0;
        fresh.job   = req.job;
        if (req.len == 0) begin
          $error("request of no bytes");
          errors++;
        end
        requests.push_back(fresh);
      end
      if (resp_valid && resp_ready) begin
        void'(responses.pop_front());
        resp_valid <= 1'b0;
      end
      if (err.valid) begin
        $error("error event kind %s, corrected %b, uncorrectable %b", err.kind.name(),
               err.corrected, err.uncorrectable);
        errors++;
      end
    end
  end

  // model
  typedef bit bits_t[$];

  function automatic logic [23:0] crc_of(bits_t bits, logic [23:0] poly);
    logic [23:0] state;
    logic        feedback;
    state = '0;
    foreach (bits[i]) begin
      feedback = state[23] ^ bits[i];
      state    = state << 1;
      if (feedback) state = state ^ poly;
    end
    return state;
  endfunction

  function automatic void append_crc(ref bits_t bits, input logic [23:0] poly);
    logic [23:0] crc;
    crc = crc_of(bits, poly);
    for (int i = 23; i >= 0; i--) bits.push_back(crc[i]);
  endfunction

  // A job of num_cb blocks of kprime bits each. The transport block carries its CRC24A, and
  // every block of a segmented job its CRC24B, so every check must pass.
  bits_t tb_bits;
  bits_t block_bits[4];

  function automatic void make_job(int unsigned num_cb, int unsigned kprime);
    int unsigned payload;
    payload = (num_cb > 1) ? kprime - 24 : kprime;
    tb_bits.delete();
    for (int unsigned k = 0; k < num_cb * payload - 24; k++) tb_bits.push_back(1'($urandom));
    append_crc(tb_bits, PolyCrc24A);
    for (int unsigned c = 0; c < num_cb; c++) begin
      block_bits[c].delete();
      for (int unsigned k = 0; k < payload; k++) block_bits[c].push_back(tb_bits[c*payload+k]);
      if (num_cb > 1) append_crc(block_bits[c], PolyCrc24B);
    end
  endfunction

  // read-out of one block into a buffer, lanes past the block and past Zc random
  task automatic write_block(bit buf_sel, int unsigned zc, bits_t bits);
    int unsigned cols;
    cols = (bits.size() + zc - 1) / zc;
    for (int unsigned c = 0; c < cols; c++) begin
      @(negedge clk);
      for (int unsigned w = 0; w < ZMax; w += 32) hd_bits[w+:32] = $urandom;
      for (int unsigned j = 0; j < zc; j++) begin
        if (c * zc + j < bits.size()) hd_bits[j] = bits[c*zc+j];
      end
      hd_valid       = 1'b1;
      hd_ctl.buf_sel = buf_sel;
      hd_ctl.col     = ColWidth'(c);
      hd_ctl.last    = c == cols - 1;
    end
    @(negedge clk);
    hd_valid = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  // flips of the output FIFO's count and pointers
  logic [63:0] flip_value;
  bit          armed;
  bit          flipped;
  phase_e      arm_phase;
  fifo_reg_e   arm_target;
  int unsigned arm_bit;

  task automatic flip_fifo(fifo_reg_e target, int unsigned bit_index);
    case (target)
      FifoCount: begin
        flip_value = 64'(u_dut.u_out_fifo.count_q);
        flip_value[bit_index] = ~flip_value[bit_index];
        force u_dut.u_out_fifo.count_q = flip_value[FifoCountWidth-1:0];
        release u_dut.u_out_fifo.count_q;
      end
      FifoWrite: begin
        flip_value = 64'(u_dut.u_out_fifo.wr_ptr_q);
        flip_value[bit_index] = ~flip_value[bit_index];
        force u_dut.u_out_fifo.wr_ptr_q = flip_value[FifoPtrWidth-1:0];
        release u_dut.u_out_fifo.wr_ptr_q;
      end
      default: begin
        flip_value = 64'(u_dut.u_out_fifo.rd_ptr_q);
        flip_value[bit_index] = ~flip_value[bit_index];
        force u_dut.u_out_fifo.rd_ptr_q = flip_value[FifoPtrWidth-1:0];
        release u_dut.u_out_fifo.rd_ptr_q;
      end
    endcase
    #1;
    if (u_dut.u_out_fifo.error_o !== 1'b1) begin
      $error("%s bit %0d: no FIFO error in the cycle of the flip", target.name(), bit_index);
      errors++;
    end
  endtask

  function automatic int unsigned fifo_bits(fifo_reg_e target);
    return (target == FifoCount) ? FifoCountWidth : FifoPtrWidth;
  endfunction

  function automatic bit phase_reached(phase_e phase);
    case (phase)
      PhaseCheck: return u_dut.block_q.state == StCheck;
      PhaseEmit: return u_dut.block_q.state == StEmit && u_dut.u_out_fifo.count_q != '0;
      PhaseEmitEmpty:
      return u_dut.block_q.state == StEmit && u_dut.u_out_fifo.count_q == '0
          && u_dut.extract_busy && u_dut.words_sent_q < u_dut.block_q.words;
      default: return u_dut.block_q.state == StIdle;
    endcase
  endfunction

  // column appends of the check pass, whose receiver is always ready
  int unsigned     appends;
  longint unsigned append_first;
  longint unsigned append_last;
  int unsigned     paced_passes;

  always @(posedge clk) begin
    if (rst_n && u_dut.block_q.state == StCheck && u_dut.u_extract.consume) begin
      if (appends == 0) append_first = cycle;
      append_last = cycle;
      appends++;
    end
  end

  always @(negedge clk) begin
    if (armed && arm_phase != PhaseIdle && phase_reached(arm_phase)) begin
      armed = 1'b0;
      flip_fifo(arm_target, arm_bit);
      flipped = 1'b1;
    end
  end

  // one block through check, commit and emission, with the number of repeated emit passes
  task automatic run_block(string label, int unsigned cb, int unsigned num_cb, int unsigned zc,
                           int unsigned kprime, bit buf_sel, longint out_addr, bit flip_here,
                           output int unsigned repeats);
    mnc_unload_done_t record;
    int unsigned      cols;
    repeats = 0;
    cols    = (kprime + zc - 1) / zc;
    write_block(buf_sel, zc, block_bits[cb]);
    appends = 0;

    if (flip_here) begin
      if (arm_phase == PhaseIdle) begin
        @(negedge clk);
        if (!phase_reached(PhaseIdle)) begin
          $error("%s: unit not idle before the command", label);
          errors++;
        end
        flip_fifo(arm_target, arm_bit);
        flipped = 1'b1;
        repeat (2) @(negedge clk);
      end else begin
        armed = 1'b1;
      end
    end

    @(negedge clk);
    unload_cmd_valid   = 1'b1;
    unload_cmd         = '0;
    unload_cmd.job     = 1'b0;
    unload_cmd.cb      = CbWidth'(cb);
    unload_cmd.num_cb  = CbWidth'(num_cb);
    unload_cmd.last_cb = cb == num_cb - 1;
    unload_cmd.hd_buf  = buf_sel;
    unload_cmd.zc      = ZcWidth'(zc);
    unload_cmd.kprime  = KWidth'(kprime);
    unload_cmd.out_addr = mnc_addr_t'(out_addr);
    do @(posedge clk); while (!unload_cmd_ready);
    @(negedge clk);
    unload_cmd_valid = 1'b0;

    do begin
      @(negedge clk);
      verdict_ready = $urandom_range(1);
      @(posedge clk);
    end while (!(verdict_valid && verdict_ready));
    if (verdict.status != StageOk || !verdict.cb_crc_ok || verdict.cb != CbWidth'(cb)) begin
      $error("%s block %0d: verdict %s kind %s crc %b", label, cb, verdict.status.name(),
             verdict.kind.name(), verdict.cb_crc_ok);
      errors++;
    end
    @(negedge clk);
    verdict_ready = 1'b0;

    // Below Zc = 128 the check pass appends one column a cycle.
    if (appends != cols || (zc < 128 && append_last - append_first + 1 != cols)) begin
      $error("%s block %0d: check pass appended %0d of %0d columns in %0d cycles", label, cb,
             appends, cols, appends == 0 ? 0 : append_last - append_first + 1);
      errors++;
    end
    if (zc < 128) paced_passes++;

    commit_valid   = 1'b1;
    commit.job     = 1'b0;
    commit.cb      = CbWidth'(cb);
    commit.discard = 1'b0;
    do @(posedge clk); while (!commit_ready);
    @(negedge clk);
    commit_valid = 1'b0;

    forever begin
      do begin
        @(negedge clk);
        done_ready = $urandom_range(1);
        @(posedge clk);
      end while (!(done_valid && done_ready));
      record = done;
      @(negedge clk);
      done_ready = 1'b0;
      if (record.status != StageRetry) break;
      repeats++;
      if (record.kind != FaultSelfCheck || record.job_last || record.tb_crc_ok) begin
        $error("%s block %0d: repeated pass with kind %s, job_last %b, tb_crc_ok %b", label, cb,
               record.kind.name(), record.job_last, record.tb_crc_ok);
        errors++;
      end
    end
    if (record.status != StageOk || record.cb != CbWidth'(cb)
        || record.job_last != (cb == num_cb - 1) || record.tb_crc_ok != (cb == num_cb - 1)) begin
      $error("%s block %0d: done %s kind %s job_last %b tb_crc_ok %b", label, cb,
             record.status.name(), record.kind.name(), record.job_last, record.tb_crc_ok);
      errors++;
    end
  endtask

  // One job, with the flip armed for one of its blocks. The memory must hold the transport
  // block and nothing else.
  task automatic run_job(string label, int unsigned num_cb, int unsigned zc, int unsigned kprime,
                         int flip_cb, output int unsigned repeats);
    longint      base;
    int unsigned bytes;
    int unsigned block_repeats;
    logic [7:0]  expect_byte;
    make_job(num_cb, kprime);
    mem.delete();
    base    = longint'($urandom_range(1023)) * WordBytes + 64'h1_0000;
    repeats = 0;
    flipped = 1'b0;
    for (int unsigned cb = 0; cb < num_cb; cb++) begin
      run_block(label, cb, num_cb, zc, kprime, 1'(cb), base, int'(cb) == flip_cb, block_repeats);
      repeats += block_repeats;
    end
    bytes = (tb_bits.size() + 7) / 8;
    for (int unsigned i = 0; i < bytes; i++) begin
      expect_byte = '0;
      for (int unsigned b = 0; b < 8 && 8 * i + b < tb_bits.size(); b++) begin
        expect_byte[b] = tb_bits[8*i+b];
      end
      if (!mem.exists(base + i) || mem[base+i] !== expect_byte) begin
        $error("%s: byte %0d is %h, expected %h", label, i, mem.exists(base + i) ? mem[base+i] :
               8'hxx, expect_byte);
        errors++;
        break;
      end
    end
    if (mem.num() != bytes) begin
      $error("%s: %0d bytes written, expected %0d", label, mem.num(), bytes);
      errors++;
    end
    if (requests.size() != 0 || responses.size() != 0 || resp_valid) begin
      $error("%s: %0d requests and %0d responses left", label, requests.size(), responses.size());
      errors++;
    end
    if (flip_cb >= 0 && !flipped) begin
      $error("%s: the flip found no cycle of its phase", label);
      errors++;
    end
    armed = 1'b0;
  endtask

`ifdef MNC_TB_ZMAX96
  int unsigned zcs[] = '{24, 64, 96};
`else
  int unsigned zcs[] = '{24, 64, 104, 208, 384};
`endif

  initial begin
    int unsigned repeats;
    int unsigned runs;
    int unsigned num_cb;
    int unsigned zc;
    int unsigned kprime;
    int          flip_cb;
    string       label;
    data_ready_pct = 60;
    armed          = 1'b0;
    beats_seen     = 0;
    paced_passes   = 0;
    runs           = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    if ($bits(u_dut.u_out_fifo.count_q) != FifoCountWidth
        || $bits(u_dut.u_out_fifo.wr_ptr_q) != FifoPtrWidth
        || $bits(u_dut.u_out_fifo.rd_ptr_q) != FifoPtrWidth) begin
      $fatal(1, "output FIFO widths differ from the testbench's");
    end

    // clean jobs
    for (int unsigned n = 0; n < 6; n++) begin
      num_cb = 1 + n % 3;
      zc     = zcs[$urandom_range(zcs.size() - 1)];
      kprime = $urandom_range(22 * zc, 2 * zc + 48);
      run_job($sformatf("clean job %0d, C %0d Zc %0d K' %0d", n, num_cb, zc, kprime), num_cb, zc,
              kprime, -1, repeats);
      if (repeats != 0) begin
        $error("clean job %0d: %0d repeated emit passes", n, repeats);
        errors++;
      end
    end

    // Every bit of the count and pointers, flipped while the unit is idle, in the check pass
    // with the FIFO empty, and in the emit pass with words in the FIFO and without. Only the
    // emit pass must be repeated, once.
    for (int t = 0; t < 3; t++) begin
      arm_target = fifo_reg_e'(t);
      for (int unsigned b = 0; b < fifo_bits(arm_target); b++) begin
        arm_bit = b;
        for (int p = 0; p < NumPhases; p++) begin
          arm_phase = phase_e'(p);
          num_cb    = 1 + (runs % 3);
          flip_cb   = $urandom_range(num_cb - 1);
          zc        = (arm_phase == PhaseEmitEmpty) ? 24 : zcs[$urandom_range(zcs.size() - 1)];
          kprime    = $urandom_range(22 * zc, 2 * zc + 48);
          data_ready_pct = (arm_phase == PhaseEmit) ? 30 : 60;
          label = $sformatf("%s bit %0d %s, C %0d block %0d Zc %0d K' %0d", arm_target.name(), b,
                            arm_phase.name(), num_cb, flip_cb, zc, kprime);
          run_job(label, num_cb, zc, kprime, flip_cb, repeats);
          if (repeats != ((arm_phase inside {PhaseEmit, PhaseEmitEmpty}) ? 1 : 0)) begin
            $error("%s: %0d repeated emit passes", label, repeats);
            errors++;
          end
          $display("%s: %0d repeated emit passes", label, repeats);
          runs++;
        end
      end
    end

    // a clean job after the flips
    data_ready_pct = 60;
    run_job("clean job after the flips", 3, ZMax, 22 * ZMax, -1, repeats);
    if (repeats != 0) begin
      $error("clean job after the flips: %0d repeated emit passes", repeats);
      errors++;
    end

    $display("output FIFO: %0d flips, %0d beats", runs, beats_seen);
    $display("check passes below Zc = 128: %0d", paced_passes);
    if (paced_passes == 0) begin
      $error("no check pass below Zc = 128");
      errors++;
    end
    if (errors == 0) $display("PASS crc");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
