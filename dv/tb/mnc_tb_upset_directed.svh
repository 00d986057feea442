// One log read that meets the write of the same entry in its setup cycle, with flips of the
// forwarded word or of a forward select copy in the first access cycle. A negative bit leaves the
// word alone. The entry is the DESC_LOST entry of a descriptor whose queue RAM word has two
// flipped bits.
task automatic log_forward_read(input int unsigned tag, input int flip_a, input int flip_b,
                                input int select_copy, output logic [31:0] data,
                                output bit error, output logic [31:0] expected,
                                output bit met);
  logic [31:0] count;
  int unsigned index;
  int unsigned word;
  mnc_tb_job   job;
  host.apb_read(RegLogCount, count);
  index = int'(count[19:16]);
  expected = {16'h0, 8'(CbNone), 4'(UnitRegs), 4'(FaultDescLost)};

  // a lost descriptor gives the log write
  host.set_ctrl(1'b0, 1'b1);
  clear_writes();
  host.push_job(invalid_desc(16'(tag)), 0, 1'b0, job);
  host.idle(2);
  watch_writes = 1'b0;
  if (queue_writes.size() == 0) $fatal(1, "no queue RAM write seen for a push");
  word = queue_writes[0];
  ram_flip(RamQueue, word, 3);
  ram_flip(RamQueue, word, 4);
  job.status = StatusDescLost;
  job.check_fields = 1'b0;
  job.tag_free = 1'b1;
  job.no_traffic = 1'b1;
  host.set_ctrl(1'b1, 1'b1);

  // the read starts in the cycle of the log write
  met = 1'b0;
  for (int unsigned wait_cycles = 0; wait_cycles < 64; wait_cycles++) begin
    if (u_dut.u_regs.u_log.u_ram.wr_en_i === 1'b1) begin
      met = 1'b1;
      break;
    end
    @(negedge clk);
  end
  if (!met) begin
    sb.fail("no fault log write within 64 cycles of a lost descriptor");
    data = '0;
    error = 1'b0;
    return;
  end
  if (u_dut.u_regs.u_log.u_ram.wr_addr_i !== 4'(index)) begin
    sb.fail($sformatf("fault log write at index %0d, LOG_COUNT.NEXT was %0d",
                      u_dut.u_regs.u_log.u_ram.wr_addr_i, index));
  end
  fork
    host.access(1'b0, RegLogEntry + 12'(4 * index), 32'h0, 4'h0, data, error);
    begin
      @(negedge clk);
      if (flip_a >= 0) flip_flop_now("u_dut.u_regs.u_log.forward_word_q", flip_a);
      if (flip_b >= 0) flip_flop_now("u_dut.u_regs.u_log.forward_word_q", flip_b);
      if (select_copy >= 0) begin
        flip_flop_now($sformatf("u_dut.u_regs.u_log.u_forward.u_copy%0d.value_q", select_copy),
                      0);
      end
    end
  join
  host.drain(500_000);
  host.apb_write(RegHaltClear, 32'h1);
  host.apb_write(RegIrqStatus, IrqDone | IrqFault);
  host.apb_write(RegEccQueue, 32'h0);
endtask

// flips a flop bit in the current cycle, beside another flip
task automatic flip_flop_now(input string name, input int unsigned bit_index);
  upset_t upset;
  int     place;
  place = find_upset_place(name);
  if (place < 0) $fatal(1, "no flop place %s in the generated list", name);
  upset.place     = place;
  upset.index     = upset_places[place].first;
  upset.copy      = 0;
  upset.word      = 0;
  upset.bit_index = bit_index;
  upset.held      = 1'b1;
  upset.known     = 1'b1;
  upset.cycle     = cycle;
  apply_upset(upset);
  if (!upset.held) sb.fail($sformatf("the injector did not reach %s", upset_text(upset)));
  $display("tb: %s", upset_text(upset));
endtask

// The fault log entry forwarded to a read of the same entry: without an upset, with one flipped
// bit of the forwarded word (corrected and counted in ECC_LOG), with one flipped copy of the
// forward select (TMR_MISMATCH), and with two flipped bits (PSLVERR and RECORD_LOST).
task automatic test_upset_log_forward();
  localparam int unsigned ForwardBits = 39;
  int          flips[$];
  logic [31:0] data;
  logic [31:0] expected;
  logic [31:0] value;
  bit          error;
  bit          met;
  int unsigned logged[$];
  int unsigned count;

  bring_up();
  init_upset_places();
  host.apb_write(RegLogCount, 32'h0);
  $assertoff(0, u_dut);

  // the plain forward
  log_forward_read(0, -1, -1, -1, data, error, expected, met);
  logged.push_back(0);
  if (error || data !== expected) begin
    sb.fail($sformatf("forwarded log read: 0x%08h%s, expected 0x%08h", data,
                      error ? " with PSLVERR" : "", expected));
  end
  host.apb_check(RegEccLog, 32'h0);

  // one flipped bit, data and check bits
  flips = '{0, 1, 7, 15, 16, 31, 32, 35, ForwardBits - 1};
  foreach (flips[i]) begin
    log_forward_read(1 + i % 9, flips[i], -1, -1, data, error, expected, met);
    logged.push_back(1 + i % 9);
    if (error || data !== expected) begin
      sb.fail($sformatf("forwarded word bit %0d flipped: 0x%08h%s, expected 0x%08h", flips[i],
                        data, error ? " with PSLVERR" : "", expected));
    end
    host.apb_read(RegEccLog, value);
    if (value[15:0] != 16'd1 || value[31:16] != 16'd0) begin
      sb.fail($sformatf("forwarded word bit %0d flipped: ECC_LOG 0x%08h, expected one corrected",
                        flips[i], value));
    end
    host.apb_write(RegEccLog, 32'h0);
  end

  // one copy of the forward select
  for (int unsigned copy = 0; copy < 3; copy++) begin
    log_forward_read(copy, -1, -1, int'(copy), data, error, expected, met);
    logged.push_back(copy);
    if (error || data !== expected) begin
      sb.fail($sformatf("forward select copy %0d flipped: 0x%08h%s, expected 0x%08h", copy, data,
                        error ? " with PSLVERR" : "", expected));
    end
    host.apb_read(RegTmrMismatch, value);
    if (value[15:0] == 16'd0) begin
      sb.fail($sformatf("forward select copy %0d flipped: TMR_MISMATCH did not count", copy));
    end
    host.apb_write(RegTmrMismatch, 32'h0);
    host.apb_check(RegEccLog, 32'h0);
  end

  // two flipped bits are uncorrectable
  log_forward_read(4, 3, 20, -1, data, error, expected, met);
  logged.push_back(4);
  if (!error || data !== 32'h0) begin
    sb.fail($sformatf("forwarded word with two flipped bits: 0x%08h%s, expected zero with PSLVERR",
                      data, error ? " with PSLVERR" : ""));
  end
  host.apb_check(RegStatus, StatusRecordLost, StatusRecordLost);
  host.apb_check(RegIrqStatus, IrqRecordLost, IrqRecordLost);
  host.apb_read(RegEccLog, value);
  if (value[31:16] != 16'd1) begin
    sb.fail($sformatf("forwarded word with two flipped bits: ECC_LOG 0x%08h, expected one uncorrectable",
                      value));
  end
  host.apb_write(RegEccLog, 32'h0);
  host.apb_write(RegStatus, StatusRecordLost);
  host.apb_write(RegIrqStatus, IrqRecordLost);

  // every entry read again from the RAM
  host.apb_read(RegLogCount, value);
  count = 32'(value[15:0]);
  if (count != logged.size()) sb.fail($sformatf("LOG_COUNT %0d, expected %0d", count, logged.size()));
  foreach (logged[i]) begin
    host.apb_read(RegLogEntry + 12'(4 * i), data);
    expected = {16'h0, 8'(CbNone), 4'(UnitRegs), 4'(FaultDescLost)};
    if (data !== expected) sb.fail($sformatf("log entry %0d 0x%08h, expected 0x%08h", i, data, expected));
  end
  host.apb_check(RegEccLog, 32'h0);
  $asserton(0, u_dut);
  host.idle(16);
endtask

// Runs one job of the campaign's kind 1 with one upset in the output stage and checks that the
// job ends with the model's output and record and at least one retry. The upset is a flip of
// the buffer input register while it is written into the hard-decision buffer (where = 0), or
// of the output FIFO entry that is presented to the DMA in the emit pass (where = 1), at the
// occurrence-th such cycle of the job.
task automatic output_retry_run(input int unsigned where, input int unsigned occurrence,
                                input int unsigned bit_index, input int unsigned wdog,
                                input logic [15:0] tag, inout upset_counts_t last_counts);
  mnc_desc_t       desc;
  mnc_tb_job       job;
  mnc_record_t     rec;
  upset_outcome_e  outcome;
  bit              got;
  bit              lost;
  bit              flagged;
  bit              reached;
  bit              finished;
  bit              stopped;
  string           detail;
  string           what;
  longint unsigned bound;

  desc = job_at(upset_job(1, tag), 0);
  stage_input(desc, 0);
  u_mem.clear_written();
  bound = 2 * (64'(desc.num_cb) + 1) * 64'(8 + 7 * sb.retry_limit) * 64'(wdog) + 8;
  push_quiet(desc, 0, job);
  reached  = 1'b0;
  finished = 1'b0;
  stopped  = 1'b0;
  what = "";
  fork
    begin
      int unsigned seen;
      seen = 0;
      while (!reached && !finished) begin
        @(negedge clk);
        if (where == 0 && u_dut.u_crc.u_hd_buf.u_ram.wr_en_i === 1'b1) begin
          logic [1023:0] previous_write;
          seen++;
          if (seen < occurrence) continue;
          previous_write = 1024'(u_dut.u_crc.u_hd_buf.u_ram.wr_data_i);
          flip_flop_now("u_dut.u_crc.u_hd_buf.wr_bits_q", bit_index);
          #1;
          if (1024'(u_dut.u_crc.u_hd_buf.u_ram.wr_data_i) === previous_write) begin
            sb.fail($sformatf("a flip of wr_bits_q bit %0d did not change the buffer write",
                              bit_index));
          end
          what = $sformatf("buffer input register bit %0d at write %0d", bit_index, occurrence);
          reached = 1'b1;
        end
        if (where == 1 && u_dut.u_crc.out_data_valid_o === 1'b1) begin
          mnc_dma_wdata_t presented;
          int unsigned    low;
          seen++;
          if (seen < occurrence) continue;
          presented = u_dut.u_crc.out_data_o;

          // an entry holds the beat's data, with or without its last flag below it
          low = $bits(u_dut.u_crc.u_out_fifo.storage_q[0]) - $bits(presented.data);
          for (int unsigned entry = 0; entry < 2 && !reached; entry++) begin
            logic [1023:0] stored;
            stored = entry == 0 ? 1024'(u_dut.u_crc.u_out_fifo.storage_q[0]) :
                1024'(u_dut.u_crc.u_out_fifo.storage_q[1]);
            if (low <= 1 && (stored >> low) === 1024'(presented.data)) begin
              flip_flop_now($sformatf("u_dut.u_crc.u_out_fifo.storage_q[%0d]", entry),
                            low + bit_index);
              #1;
              if (u_dut.u_crc.out_data_o.data === presented.data) begin
                sb.fail($sformatf("a flip of FIFO entry %0d did not change the presented beat",
                                  entry));
              end
              what = $sformatf("output FIFO entry %0d data bit %0d at beat %0d", entry,
                               bit_index, occurrence);
              reached = 1'b1;
            end
          end
          if (!reached) sb.fail("no output FIFO entry holds the presented beat");
          reached = 1'b1;
        end
      end
      stopped = 1'b1;
    end
  join_none

  got  = 1'b0;
  lost = 1'b0;
  while (!got && cycle - job.push_cycle < bound) begin
    host.idle(32);
    take_record(got, lost, rec);
  end
  finished = 1'b1;
  wait (stopped);
  job.seen = 1;
  if (what == "") sb.fail($sformatf("the upset at place %0d found no cycle", where));
  judge_upset(job, got, lost, rec, bound, last_counts, outcome, flagged, detail);
  $display("output_retry: %s: %s%s, %s", what, outcome.name(), flagged ? " and counted" : "",
           detail);
  if (outcome != UpsetCorrect || !got || lost || rec.retries == job.model.record.retries) begin
    sb.fail($sformatf("%s ended %s, %s, expected the model's output with a retry", what,
                      outcome.name(), detail));
  end
  sb.jobs.delete();
  sb.posted.delete();
endtask

// the output stage's two retry paths, each injected at several places of a two-block job
task automatic test_upset_output_retry();
  int unsigned   wdog;
  upset_counts_t last_counts;
  mnc_desc_t     desc;
  mnc_tb_job     job;

  wdog = 8192;
  seu_bring_up(wdog);
  init_upset_places();

  // the job once without an upset
  desc = job_at(upset_job(1, 16'h7e00), 0);
  stage_input(desc, 0);
  host.push_job(desc, 0, 1'b1, job);
  host.drain(2_000_000);
  check_memory();
  read_upset_counts(last_counts);

  $assertoff(0, u_dut);
  output_retry_run(0, 1, 0, wdog, 16'h7e01, last_counts);
  output_retry_run(0, 3, 17, wdog, 16'h7e02, last_counts);
  output_retry_run(0, 24, 5, wdog, 16'h7e03, last_counts);
  output_retry_run(1, 1, 0, wdog, 16'h7e04, last_counts);
  output_retry_run(1, 4, 77, wdog, 16'h7e05, last_counts);
  output_retry_run(1, 7, 127, wdog, 16'h7e06, last_counts);
  $asserton(0, u_dut);
endtask
