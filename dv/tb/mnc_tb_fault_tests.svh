// Every flop variable of the generated list takes a flip while the block is held in reset and
// must keep the flipped value after the release. A name that loses it is not the flop's own
// variable, so the campaign could not reach that flop. The second flip in the same time step
// puts the value back before any clock edge or assertion samples it.
task automatic test_upset_reach();
  flop_range_t ranges[$];
  mnc_desc_t   desc;
  mnc_tb_job   job;
  int unsigned lost;
  int unsigned unknown;
  int unsigned checked;
  bit          held;
  bit          known;
  bring_up();
  desc = job_at(upset_job(1, 16'h7c00), 0);
  stage_input(desc, 0);
  host.push_job(desc, 0, 1'b1, job);
  host.drain(500_000);
  check_memory();

  rst_n = 1'b0;
  repeat (4) @(negedge clk);
  add_flop_places(ranges);
  lost    = 0;
  unknown = 0;
  checked = 0;
  foreach (ranges[i]) begin
    bit restored;
    flop_flip(ranges[i].index, ranges[i].low, held, known);
    flop_flip(ranges[i].index, ranges[i].low, restored, known);
    checked++;
    if (!known) unknown++;
    if (!held || !restored) begin
      lost++;
      sb.fail($sformatf("%s bit %0d did not keep the flipped value", ranges[i].path,
                        ranges[i].low));
    end
  end
  $display("upset_reach: %0d runs of flop bits in %0d variables flipped, %0d lost the flip, %0d held an unknown bit",
           checked, FlopVariables, lost, unknown);
  if (checked != ranges.size() || ranges.size() == 0) sb.fail("no flop variable was flipped");
  apply_reset();
  sb.jobs.delete();
  sb.posted.delete();
endtask

// whether the fault log holds an entry of the tag with this kind and unit, for any block
task automatic log_holds(input logic [15:0] tag, input mnc_fault_e kind, input mnc_unit_e unit,
                         output bit found);
  logic [31:0] count;
  logic [31:0] entry;
  found = 1'b0;
  host.apb_read(RegLogCount, count);
  for (int unsigned i = 0; i < count[15:0] && i < Cfg.FaultLogDepth; i++) begin
    host.apb_read(RegLogEntry + 12'(4 * i), entry);
    $display("%s: log %0d kind %0d unit %0d cb %0d tag %h", run_name, i, entry[3:0], entry[7:4],
             entry[15:8], entry[31:16]);
    if (entry[31:16] == tag && entry[3:0] == kind && entry[7:4] == unit) found = 1'b1;
  end
endtask

// A double-bit error in a schedule word that the decoder stream has read twice, so it reads it
// again in a later iteration. The block must be aborted, the image reloaded and the block decoded
// again to the model's output.
task automatic test_upset_sched_double();
  mnc_desc_t       desc;
  mnc_tb_job       job;
  mnc_model_job    trial;
  int unsigned     word;
  int unsigned     width;
  int unsigned     words;
  int unsigned     reads[int unsigned];
  int unsigned     reload_writes;
  int unsigned     bad_reads;
  bit              rewritten;
  int              mean;
  logic [MaxTmrWidth-1:0] saved;
  bit              found;
  bit              logged;
  bring_up();
  host.apb_write(RegLogCount, 32'h0);
  ram_size(RamSched, words, width);

  // the noisiest channel of a few that the model still decodes, in three or more iterations, so
  // that the word is read once more after the flip
  found = 1'b0;
  for (int unsigned rate = 2; rate <= 4 && !found; rate++) begin
    desc = job_at(make_desc(ModelBg2, 96, 10 * 96, 1, rate * 10 * 96, 2, 0, 0, 8, 16'h7d01), 0);
    for (mean = 2; mean <= 10 && !found; mean++) begin
      stage_zero_codeword(in_addr_of(desc), total_e(desc), mean, 11);
      trial = new(Cfg.ZMax);
      trial.run(desc, sb.ctrl, sb.sched, sb.exp_mem);
      $display("upset_sched_double: E %0d, channel mean %0d, the model ends %s after %0d iterations",
               total_e(desc), mean, trial.record.status.name(), trial.record.total_iter);
      found = trial.record.status == StatusOk && trial.record.total_iter >= 3;
    end
  end
  if (!found) $fatal(1, "no channel gave a block that converges in three or more iterations");
  host.push_job(desc, 0, 1'b1, job);
  job.retries_free = 1'b1;
  job.check_fields = 1'b0;

  // the first word read twice within 2,000 cycles belongs to the stream, the scrubber takes
  // over 8,000 cycles to come round
  found = 1'b0;
  word = 0;
  while (!found) begin
    @(negedge clk);
    if (cycle - job.push_cycle > 400_000) $fatal(1, "no schedule word was read twice");
    if (u_dut.u_sched.u_ram.en_i === 1'b1 && u_dut.u_sched.u_ram.we_i === 1'b0) begin
      word = int'(u_dut.u_sched.u_ram.addr_i);
      if (reads.exists(word) && cycle - reads[word] < 2000) found = 1'b1;
      reads[word] = int'(cycle);
    end
  end
  @(negedge clk);
  saved = ram_word(RamSched, word);
  ram_flip(RamSched, word, 5);
  ram_flip(RamSched, word, width - 7);
  $display("upset_sched_double: bits 5 and %0d of schedule word %0d flipped at cycle %0d, %0d cycles after the push",
           width - 7, word, cycle, cycle - job.push_cycle);

  // the reload writes the whole image again, and every read of the word before its rewrite
  // finds the double-bit error
  reload_writes = 0;
  bad_reads = 0;
  rewritten = 1'b0;
  fork
    begin : count_writes
      forever begin
        @(negedge clk);
        if (u_dut.u_sched.u_ram.en_i === 1'b1 && u_dut.u_sched.u_ram.we_i === 1'b1) begin
          reload_writes++;
          if (int'(u_dut.u_sched.u_ram.addr_i) == word) rewritten = 1'b1;
        end
        if (u_dut.u_sched.u_ram.en_i === 1'b1 && u_dut.u_sched.u_ram.we_i === 1'b0 &&
            int'(u_dut.u_sched.u_ram.addr_i) == word && !rewritten) begin
          bad_reads++;
        end
      end
    end
  join_none
  host.drain(1_000_000);
  disable count_writes;

  $display("upset_sched_double: %s, %0d schedule RAM writes after the flip, %0d reads of the word before its rewrite",
           record_text(job.record), reload_writes, bad_reads);
  if (job.record.status != StatusOk) sb.fail("the job did not end OK");
  if (job.record.retries != 1) sb.fail($sformatf("retries %0d, expected 1", job.record.retries));
  if (record_differences(job, job.record) != "")
    sb.fail($sformatf("the record differs from the model in:%s", record_differences(job, job.record)));
  if (job.record.uncorrectable != bad_reads)
    sb.fail($sformatf("UNCORRECTABLE %0d, expected one per read of the word, %0d",
                      job.record.uncorrectable, bad_reads));
  if (job.record.corrected != 0) sb.fail($sformatf("CORRECTED %0d, expected 0", job.record.corrected));

  // the uncorrectable read and the aborted decode each leave a log entry of the job
  log_holds(desc.tag, FaultSchedErr, UnitSched, logged);
  if (!logged) sb.fail("no SCHED log entry of kind SCHED_ERR for the job");
  log_holds(desc.tag, FaultSchedErr, UnitDec, logged);
  if (!logged) sb.fail("no DEC log entry of kind SCHED_ERR for the aborted decode");
  if (reload_writes < 16) sb.fail("the schedule image was not reloaded");
  if (ram_word(RamSched, word) !== saved)
    sb.fail($sformatf("schedule word %0d still differs from the image after the job", word));
  finish_test();
endtask

// a single SLVERR on a write-back burst of a combining job is sent again, and the region ends
// equal to the model's saturating sum
task automatic test_harq_slverr();
  mnc_desc_t       desc;
  mnc_tb_job       job;
  longint unsigned stride;
  longint unsigned region;
  longint unsigned target;
  int unsigned     wrong;
  int unsigned     compared;
  int unsigned     bursts;
  bring_up();
  u_mem.set_write_response_delay(100);
  desc = job_at(harq_desc(2, 2, 16'h7e00), 0);
  desc.harq_combine = 1'b1;
  desc.harq_store = 1'b1;
  stride = harq_stride(int'(desc.ncb));
  region = harq_addr_of(desc);
  stage_harq(desc);
  stage_input(desc, 0);
  target = region + stride + 512;
  u_mem.inject_error(target, target + 15, 1, 1'b0, 1'b1, AxiRespSlvErr);

  // AW bursts that cover the failing beat, the first one and its resend
  bursts = 0;
  fork
    begin : count_bursts
      forever begin
        @(posedge clk);
        if (rst_n && axi_req.aw_valid === 1'b1 && axi_resp.aw_ready === 1'b1 &&
            64'(axi_req.aw.addr) <= target &&
            target < 64'(axi_req.aw.addr) + 16 * (64'(axi_req.aw.len) + 1)) begin
          bursts++;
        end
      end
    end
  join_none

  // the DMA retries the burst itself, so job control sees no error and RETRIES stays as the model's
  host.push_job(desc, 0, 1'b1, job);
  host.drain(1_000_000);
  disable count_bursts;
  if (u_mem.errors_pending() != 0) sb.fail("the injected SLVERR was never taken");
  if (bursts != 2) sb.fail($sformatf("%0d AW bursts covered the failing beat, expected 2", bursts));

  wrong = 0;
  compared = 0;
  foreach (job.model.harq_out[addr]) begin
    compared++;
    if (u_mem.read_byte(addr) != job.model.harq_out[addr] || !u_mem.written.exists(addr)) wrong++;
  end
  $display("harq_slverr: %s, %0d of %0d HARQ bytes differ from the model, %0d bursts to the failing beat",
           record_text(job.record), wrong, compared, bursts);
  if (compared == 0) sb.fail("the model wrote no HARQ region");
  if (wrong != 0) sb.fail($sformatf("%0d HARQ bytes differ from the model's sum", wrong));
  if (job.record.harq_incomplete != CbNone)
    sb.fail($sformatf("HARQ_INCOMPLETE %0d after a single SLVERR", job.record.harq_incomplete));
  finish_test();
endtask

// One bit of one copy of every triplicated register of the flop list is flipped while a job
// runs. The vote must mask it and the job must match the model. Whether a count shows it is
// printed only, because an event that names a job not in flight reaches no record.
task automatic test_upset_tmr_all();
  flop_range_t   ranges[$];
  int unsigned   registers[string];
  mnc_desc_t     desc;
  mnc_tb_job     job;
  upset_t        upset;
  upset_counts_t counts;
  upset_counts_t last_counts;
  int unsigned   uncounted;
  bit            flagged;
  bring_up();
  init_upset_places();
  add_flop_places(ranges);
  read_upset_counts(last_counts);
  uncounted = 0;

  // the decoder asserts that its voted copies agree, which an upset of one copy breaks on purpose
  $assertoff(0, u_dut.u_dec.u_ctl.u_block.a_no_tmr_mismatch);
  foreach (ranges[i]) begin
    string path;
    string name;
    int    copy;
    path = ranges[i].path;
    if (path.len() < 16 || path.substr(path.len() - 8, path.len() - 1) != ".value_q" ||
        path.substr(path.len() - 15, path.len() - 10) != "u_copy") begin
      continue;
    end
    name = path.substr(0, path.len() - 17);
    copy = path.getc(path.len() - 9) - "0";
    if (!registers.exists(name)) registers[name] = registers.size() % 3;
    if (copy != int'(registers[name])) continue;

    desc = job_at(upset_job(0, 16'(16'h7f00 + registers.size())), registers.size() % 4);
    stage_input(desc, 0);
    host.push_job(desc, 0, 1'b1, job);
    job.corrected_free = 1'b1;
    upset.place = find_upset_place(path);
    upset.index = ranges[i].index;
    upset.copy = copy;
    upset.word = 0;
    upset.bit_index = ranges[i].low + $urandom_range(ranges[i].count - 1, 0);
    host.idle($urandom_range(900, 100));
    inject_now(upset);
    if (!upset.held) sb.fail($sformatf("the injector did not reach %s", upset_text(upset)));
    host.drain(500_000);

    read_upset_counts(counts);
    flagged = counts.log_count != last_counts.log_count || counts.tmr_mismatch != 0 ||
        counts.ecc_corrected != 0 || job.record.corrected != 0;
    last_counts = counts;
    $display("upset_tmr_all: %s, %s%s", upset_text(upset), record_text(job.record),
             flagged ? "" : ", not counted");
    if (!flagged) uncounted++;
  end
  $display("upset_tmr_all: %0d triplicated registers, %0d upsets left no count", registers.size(),
           uncounted);
  if (registers.size() == 0) sb.fail("no triplicated register in the flop list");
  finish_test();
endtask

// cycles in which a record is written into the ring
bit              watch_posts;
longint unsigned post_cycles[$];

initial watch_posts = 1'b0;

always @(negedge clk) begin
  if (watch_posts && rst_n && u_dut.u_regs.u_ring.u_ram.wr_en_i === 1'b1) post_cycles.push_back(cycle);
end

// HARQ regions of random LLRs, which leave a combined block as far from a codeword as its channel
function automatic void stage_harq_random(input mnc_desc_t desc);
  for (int unsigned r = 0; r < int'(desc.num_cb); r++) begin
    longint unsigned region;
    region = harq_addr_of(desc) + 64'(r) * harq_stride(int'(desc.ncb));
    for (int unsigned k = 0; k < int'(desc.ncb); k++) begin
      poke(region + 64'(k), clip_llr($urandom_range(80, 0) - 40));
    end
  end
endfunction

// Steady-state rate of one-block jobs at BG1 Zc 384, taken from the posting of the second record
// to that of the tenth, so the pipeline fill is left out. The same runs with HARQ combine and
// with HARQ store, which add HARQ reads and writes to every block. The LLRs are random, so no
// block converges and each runs all 46 layers of its 8 iterations.
task automatic test_throughput_steady();
  localparam int unsigned Jobs = 10;
  localparam int unsigned First = 1;
  localparam int unsigned Blocks = 8;
  string       modes[3] = '{"plain", "HARQ combine", "HARQ store"};
  int unsigned only_mode;
  mnc_desc_t   desc;
  mnc_tb_job   jobs[Jobs];
  bit          met;
  only_mode = 3;
  met = 1'b1;
  void'($value$plusargs("throughput_mode=%d", only_mode));
  bring_up(1'b1);
  u_mem.set_fixed_latency(100);
  u_mem.set_backpressure(100, 100);
  for (int unsigned mode = 0; mode < 3; mode++) begin
    longint unsigned span;
    real             rate;
    bit              measured;
    if (only_mode < 3 && mode != only_mode) continue;
    host.set_ctrl(1'b0, 1'b1);
    for (int unsigned j = 0; j < Jobs; j++) begin
      desc = make_desc(ModelBg1, 384, 22 * 384, 1, 66 * 384, 2, 0, 0, 8,
                       16'(16'h1500 + 16 * mode + j));
      desc.early_term = 1'b0;
      desc = job_at(desc, j);
      desc.harq_combine = mode == 1;
      desc.harq_store = mode == 2;
      stage_input(desc, 1);
      if (desc.harq_combine) stage_harq_random(desc);
      host.push_job(desc, 0, 1'b1, jobs[j]);
    end
    post_cycles.delete();
    watch_posts = 1'b1;
    host.set_ctrl(1'b1, 1'b1);
    host.drain(8_000_000);
    watch_posts = 1'b0;
    measured = post_cycles.size() == Jobs;
    if (!measured) begin
      $display("throughput steady state, %s: %0d ring writes for %0d records", modes[mode],
               post_cycles.size(), Jobs);
    end
    foreach (jobs[j]) begin
      if (measured && (jobs[j].seen == 0 || !ran_unconverged(jobs[j], 8))) measured = 1'b0;
    end
    span = measured ? post_cycles[First+Blocks] - post_cycles[First] : 0;
    rate = measured ? real'(Blocks * (22 * 384 - 24)) * real'(ClockHz) / real'(span) / 1.0e6 : 0.0;
    if (measured) begin
      $display("throughput steady state, %s: %0d blocks, %0.1f cycles per block, %0.1f Mb/s at 64 MHz",
               modes[mode], Blocks, real'(span) / real'(Blocks), rate);
    end

    // only the plain jobs have a target, and a run without a figure fails in every mode
    if (mode == 0) begin
      met &= judge_figure("throughput steady state, plain", measured, rate, TargetMbps, 1'b0,
                          "Mb/s");
    end else if (!measured) begin
      met = 1'b0;
    end
  end
  if (!met) sb.fail("steady-state throughput missed its target or was not measured");
  finish_test();
endtask

// schedule stream, load commands, error events and channel-buffer reads seen at the unit ports
bit              charge_watch;
bit              charge_stream_open;
int unsigned     charge_stream_job;
int unsigned     charge_stream_zc;
int unsigned     charge_commands;
int unsigned     charge_words[$];
bit              charge_word_read[int unsigned];
bit              charge_word_in_stream[int unsigned];
int unsigned     charge_b_job;
int              charge_slot;
int unsigned     charge_column;
int unsigned     charge_column_reads;
int unsigned     charge_load_slots[$];
int unsigned     charge_unit_events[string];

initial begin
  charge_watch = 1'b0;
  charge_stream_open = 1'b0;
  charge_slot = -1;
end

always @(negedge clk) begin
  if (charge_watch && rst_n) begin
    if (u_dut.u_sched.stop_i === 1'b1) charge_stream_open = 1'b0;
    if (u_dut.u_sched.u_ram.en_i === 1'b1 && u_dut.u_sched.u_ram.we_i === 1'b0) begin
      foreach (charge_words[i]) begin
        if (int'(u_dut.u_sched.u_ram.addr_i) == charge_words[i] &&
            !charge_word_read.exists(charge_words[i])) begin
          charge_word_read[charge_words[i]] = 1'b1;
          charge_word_in_stream[charge_words[i]] = charge_stream_open &&
              charge_stream_job == charge_b_job;
        end
      end
    end
    if (u_dut.u_sched.cmd_valid_i === 1'b1 && u_dut.u_sched.cmd_ready_o === 1'b1) begin
      charge_stream_open = 1'b1;
      charge_stream_job = int'(u_dut.u_sched.cmd_i.job);
      charge_stream_zc = int'(u_dut.u_sched.cmd_i.zc);
      charge_commands++;
    end
    if (u_dut.u_sched.err_o.valid === 1'b1)
      charge_unit_events["sched"] += int'(u_dut.u_sched.err_o.corrected) +
          int'(u_dut.u_sched.err_o.more_corrected);
    if (u_dut.u_ratrec.err_o.valid === 1'b1)
      charge_unit_events["ratrec"] += int'(u_dut.u_ratrec.err_o.corrected) +
          int'(u_dut.u_ratrec.err_o.more_corrected);
    if (u_dut.u_ratrec.load_cmd_valid_i === 1'b1 && u_dut.u_ratrec.load_cmd_ready_o === 1'b1)
      charge_load_slots.push_back(int'(u_dut.u_ratrec.load_cmd_i.slot));
    if (charge_slot >= 0 && u_dut.u_ratrec.ch_rd_en_i === 1'b1 &&
        int'(u_dut.u_ratrec.ch_rd_slot_i) == charge_slot &&
        int'(u_dut.u_ratrec.ch_rd_col_i) == charge_column) begin
      charge_column_reads++;
    end
  end
end

// Memory errors are charged to the job that read the word while the job ahead of it is still in
// flight. Job A (BG1 Zc 24, C = 2) and job B (BG2 Zc 16) are pushed together, and late write
// responses keep A unposted until B has decoded. In round 0 three words of the BG2 layer table
// take a single-bit error as B's stream opens, and one copy of three triplicated schedule
// registers is flipped in one cycle of that stream. In round 1 B is a BG2 Zc 192 job, and column 5
// of its channel-buffer slot takes one flipped bit in each of banks 0 to 3, so that every decoder
// read of it finds four corrected words of the block in one cycle. B's CORRECTED must count every
// error once and A's must stay 0. +charge_round=N runs one round.
task automatic test_error_charge();
  localparam int unsigned TableReads = 11;
  localparam int unsigned Banks = 4;
  string           tmr_paths[3] = '{"u_dut.u_sched.u_ctl.u_copy0.value_q",
                                    "u_dut.u_sched.u_read_ctl.u_copy1.value_q",
                                    "u_dut.u_sched.u_held.u_copy2.value_q"};
  flop_range_t     ranges[$];
  mnc_desc_t       desc;
  mnc_tb_job       warm;
  mnc_tb_job       job_a;
  mnc_tb_job       job_b;
  int unsigned     first_round;
  int unsigned     last_round;
  int unsigned     table_words[$];
  int unsigned     a_job;
  int unsigned     expected;
  longint unsigned start;
  first_round = 0;
  last_round = 1;
  if ($value$plusargs("charge_round=%d", first_round)) last_round = first_round;
  bring_up();
  init_upset_places();
  add_flop_places(ranges);
  charge_watch = 1'b1;

  // the first reads of a BG2 stream are its layer table
  desc = job_at(small_bg2(16'hc5ff), 0);
  stage_input(desc, 0);
  charge_commands = 0;
  host.push_job(desc, 0, 1'b1, warm);
  start = cycle;
  while (charge_commands == 0) begin
    @(negedge clk);
    if (cycle - start > 400_000) $fatal(1, "the BG2 job opened no schedule stream");
  end
  while (table_words.size() < TableReads && cycle - start < 400_000) begin
    @(negedge clk);
    if (u_dut.u_sched.u_ram.en_i === 1'b1 && u_dut.u_sched.u_ram.we_i === 1'b0)
      table_words.push_back(int'(u_dut.u_sched.u_ram.addr_i));
  end
  // a second job, so that A takes job 0 and B job 1, as contexts are given in turn
  desc = job_at(small_bg2(16'hc5fe), 1);
  stage_input(desc, 0);
  host.push_job(desc, 0, 1'b1, warm);
  host.drain(400_000);
  $display("error_charge: first %0d schedule reads of a BG2 stream: %p", table_words.size(), table_words);

  // late write responses hold A's record back
  u_mem.set_write_response_delay(3000);
  for (int unsigned round = first_round; round <= last_round; round++) begin
    charge_load_slots.delete();
    charge_unit_events["sched"] = 0;
    charge_unit_events["ratrec"] = 0;
    desc = job_at(upset_job(1, 16'(16'hc500 + 16 * round)), 2 * round + 2);
    stage_input(desc, 0);
    host.push_job(desc, 0, 1'b1, job_a);
    desc = job_at(upset_job(round == 0 ? 0 : 3, 16'(16'hc501 + 16 * round)), 2 * round + 3);
    stage_input(desc, 0);
    host.push_job(desc, 0, 1'b1, job_b);
    job_b.corrected_free = 1'b1;
    post_cycles.delete();
    watch_posts = 1'b1;
    start = cycle;

    if (round == 0) begin
      // B's stream is the first one at Zc 16, and A's the one before it
      a_job = 0;
      charge_commands = 0;
      charge_stream_zc = 0;
      while (!(charge_stream_open && charge_stream_zc == 16)) begin
        if (charge_stream_open) a_job = charge_stream_job;
        @(negedge clk);
        if (cycle - start > 400_000) $fatal(1, "job B opened no schedule stream");
      end
      charge_b_job = charge_stream_job;
      if (post_cycles.size() != 0) sb.fail("job A was posted before job B's stream opened");
      if (charge_b_job == a_job || charge_b_job == 0)
        sb.fail($sformatf("job B read as job %0d and A as job %0d, B must not be job 0", charge_b_job, a_job));
      charge_words.delete();
      charge_word_read.delete();
      charge_word_in_stream.delete();
      foreach (table_words[i]) begin
        if (i >= 3 && i % 2 == 1 && charge_words.size() < 3) begin
          charge_words.push_back(table_words[i]);
          ram_flip(RamSched, table_words[i], 3);
        end
      end
      $display("error_charge: B is job %0d and A job %0d, one bit flipped in schedule words %p at cycle %0d",
               charge_b_job, a_job, charge_words, cycle);

      // the coverage build has no flop list, and there the register upsets are left out
      repeat (40) @(negedge clk);
      if (FlopVariables != 0 && (!charge_stream_open || charge_stream_job != charge_b_job))
        sb.fail("job B's stream closed before the register upsets");
      foreach (tmr_paths[i]) begin
        upset_t upset;
        int     index;
        int     place;
        if (FlopVariables == 0) break;
        index = -1;
        foreach (ranges[r]) if (ranges[r].path == tmr_paths[i]) index = r;
        if (index < 0) $fatal(1, "%s is not in the flop list", tmr_paths[i]);
        place = find_upset_place(tmr_paths[i]);
        if (place < 0) $fatal(1, "%s is not an upset place", tmr_paths[i]);
        upset.place = place;
        upset.index = ranges[index].index;
        upset.copy = i;
        upset.word = 0;
        upset.bit_index = ranges[index].low;
        upset.cycle = cycle;
        apply_upset(upset);
        if (!upset.held) sb.fail($sformatf("the injector did not reach %s", upset_text(upset)));
      end
      if (FlopVariables != 0)
        $display("error_charge: one copy of %0d schedule registers flipped in cycle %0d",
                 $size(tmr_paths), cycle);
      else $display("error_charge: no flop list in this build, the register upsets are left out");
      host.drain(1_000_000);
      foreach (charge_words[i]) begin
        if (!charge_word_read.exists(charge_words[i]) || !charge_word_in_stream[charge_words[i]])
          sb.fail($sformatf("schedule word %0d was not first read in job B's stream", charge_words[i]));
      end
      expected = charge_words.size() + (FlopVariables != 0 ? $size(tmr_paths) : 0);
    end else begin
      // B's block is the third load, and the next load_done is its own
      while (charge_load_slots.size() < 3) begin
        @(negedge clk);
        if (cycle - start > 400_000) $fatal(1, "job B was never loaded");
      end
      while (!(u_dut.u_ratrec.load_done_valid_o === 1'b1 && u_dut.u_ratrec.load_done_ready_i === 1'b1)) begin
        @(negedge clk);
        if (cycle - start > 400_000) $fatal(1, "job B's load did not finish");
      end
      @(negedge clk);
      charge_slot = int'(charge_load_slots[2]);
      $display("error_charge: job B loaded into slot %0d at cycle %0d", charge_slot, cycle);
      charge_column = 5;
      charge_column_reads = 0;
      for (int unsigned bank = 0; bank < Banks; bank++)
        ram_flip(RamChannel + charge_slot * ChannelBanks + bank, charge_column - 2, 7);
      $display("error_charge: one bit flipped in column %0d of banks 0 to %0d of slot %0d at cycle %0d",
               charge_column, Banks - 1, charge_slot, cycle);
      host.drain(1_000_000);
      charge_slot = -1;
      if (charge_column_reads == 0) sb.fail("the decoder never read the flipped column");
      expected = Banks * charge_column_reads;
    end

    watch_posts = 1'b0;
    $display("error_charge round %0d: A %s", round, record_text(job_a.record));
    $display("error_charge round %0d: B %s, %0d corrected errors placed, the schedule unit reported %0d and rate recovery %0d",
             round, record_text(job_b.record), expected, charge_unit_events["sched"],
             charge_unit_events["ratrec"]);
    if (job_a.seen == 0 || job_b.seen == 0) sb.fail("a record is missing");
    else begin
      if (post_cycles.size() != 2 || job_a.record_cycle > job_b.record_cycle)
        sb.fail("the records were not posted in push order");
      if (job_b.record.corrected != expected)
        sb.fail($sformatf("round %0d: B has CORRECTED %0d, expected %0d", round,
                          job_b.record.corrected, expected));
      if (job_b.record.uncorrectable != 0)
        sb.fail($sformatf("round %0d: B has UNCORRECTABLE %0d", round, job_b.record.uncorrectable));
    end
  end
  charge_watch = 1'b0;
  finish_test();
endtask

// A reset while a block decodes, with LLR reads of the next block and output writes in flight, and in
// the codec build while an encode job writes its stream. The schedule load starts in the first
// cycle after the release and a new job follows at once, which must end as the model predicts.
task automatic test_reset_decode();
  mnc_desc_t       desc;
  mnc_tb_job       job;
  longint unsigned start;
  bring_up();
  u_mem.set_latency(100, 128);
  u_mem.set_backpressure(50, 50);
  u_mem.set_write_response_delay(300);
  charge_watch = 1'b1;
  charge_stream_open = 1'b0;
`ifdef MNC_TB_CODEC
  push_encode(load_codec_case("bg1_z384_c8"), 4, 16'hd010, 0, job);
`endif
  for (int unsigned j = 0; j < 4; j++) begin
    desc = job_at(make_desc(ModelBg1, 64, 22 * 64, 2, 6000, 2, 0, 0, 8, 16'(16'hd000 + j)), j);
    stage_input(desc, 1);
    host.push_job(desc, 0, 1'b1, job);
  end

  // a decode stream open with reads and writes outstanding on AXI
  start = cycle;
  forever begin
    @(negedge clk);
    if (cycle - start > 400_000) begin
      $fatal(1, "no decode met reads and writes in flight, stream %0d, %0d reads, %0d writes",
             charge_stream_open, u_mem.rd_q.size(), u_mem.aw_q.size() + u_mem.b_q.size());
    end
`ifdef MNC_TB_CODEC
    if (u_dut.g_codec.u_enc.idle_job_o === 2'b11) continue;
`endif
    if (charge_stream_open && u_mem.rd_q.size() != 0 &&
        (u_mem.aw_q.size() != 0 || u_mem.b_q.size() != 0 || u_mem.w_data_q.size() != 0)) break;
  end
  $display("reset_decode: reset at cycle %0d, %0d cycles after the pushes, %0d reads and %0d writes outstanding",
           cycle, cycle - start, u_mem.rd_q.size(), u_mem.aw_q.size() + u_mem.b_q.size());
  charge_watch = 1'b0;
  rst_n = 1'b0;
  apb_if.req = '0;
  host.idle(5);
  foreach (sb.jobs[i]) sb.release_data(sb.jobs[i]);
  sb.reset();
  host.ring_tail = 0;
  u_mem.set_latency(1, 128);
  u_mem.set_backpressure(70, 80);
  u_mem.set_write_response_delay(0);

  // rst_n rises, the block leaves reset on the second rising edge, and the first access starts
  // in the cycle after that edge
  @(negedge clk);
  rst_n = 1'b1;
  repeat (2) @(negedge clk);
  load_schedule();
  host.program_config();
  host.set_ctrl(1'b1, 1'b1);
  desc = job_at(small_bg2(16'hd100), 6);
  stage_input(desc, 0);
  host.push_job(desc, 0, 1'b1, job);
`ifdef MNC_TB_CODEC
  push_encode(load_codec_case("bg2_z56_c2"), 7, 16'hd110, 0, job);
`endif
  host.drain(1_000_000);
  finish_test();
endtask

// The wait for idle after an abort, on both sides of its bound L. A job faults on two read
// SLVERRs of its input while the output stage's idle report is held low. In round 0 it stays low,
// and the record must come 7 + L to 8 + L cycles after abort_job rises, with a FAULT/WATCHDOG log
// entry. In round 1 it is released after 200 cycles, and the record must follow the release
// within the bound and without that entry. The report is released at a falling edge, because a
// release at the rising edge races the flops that sample it. Cycles are sampled as the signals
// change, so the lower bound allows one cycle.
task automatic test_abort_idle_bound();
  localparam int unsigned Limit = 1000;
  localparam int unsigned Hold = 200;
  mnc_desc_t       desc;
  mnc_tb_job       job;
  bit              logged;
  // static, because a Verilator build stops at its start on a null pointer where a wait
  // reads an automatic variable that a fork shares
  static longint unsigned abort_cycle;
  longint unsigned release_cycle;
  longint unsigned post_cycle;
  bring_up();
  host.apb_write(RegWdogLimit, 32'(Limit));
  sb.wdog_limit = Limit;
  for (int unsigned round = 0; round < 2; round++) begin
    host.apb_write(RegLogCount, 32'h0);
    desc = job_at(small_bg2(16'(16'hb710 + round)), round);
    stage_input(desc, 0);
    u_mem.inject_error(in_addr_of(desc), in_addr_of(desc) + 15, 2, 1'b1, 1'b0, AxiRespSlvErr);
    abort_cycle   = 0;
    release_cycle = 0;
    post_cycle    = 0;
    fork
      begin
        wait (u_dut.abort_job !== '0 && !$isunknown(u_dut.abort_job));
        abort_cycle = cycle;
        force u_dut.idle_crc = '0;
        if (round == 0) wait (u_dut.record_valid === 1'b1);
        else repeat (Hold) @(negedge clk);
        release_cycle = cycle;
        release u_dut.idle_crc;
      end
      begin
        wait (abort_cycle != 0);
        wait (u_dut.record_valid === 1'b1);
        post_cycle = cycle;
      end
    join_none

    host.push_job(desc, 0, 1'b1, job);
    job.status       = StatusFault;
    job.check_fields = 1'b0;
    sb.release_data(job);
    host.drain(500_000);
    u_mem.clear_errors();
    $display("abort_idle_bound round %0d: abort at %0d, idle released at %0d, record at %0d, %s",
             round, abort_cycle, release_cycle, post_cycle, record_text(job.record));

    log_holds(desc.tag, FaultWatchdog, UnitFault, logged);
    if (abort_cycle == 0 || post_cycle == 0) begin
      sb.fail($sformatf("round %0d: the job was not aborted, or its record was not posted", round));
    end else if (round == 0) begin
      if (post_cycle - abort_cycle > 8 + Limit || post_cycle - abort_cycle + 1 < 7 + Limit)
        sb.fail($sformatf("record %0d cycles after the abort, expected %0d to %0d",
                          post_cycle - abort_cycle, 7 + Limit, 8 + Limit));
      if (!logged) sb.fail("no FAULT/WATCHDOG entry for the unit that stayed busy");
    end else begin
      if (post_cycle < release_cycle || post_cycle - abort_cycle >= 7 + Limit)
        sb.fail($sformatf("record %0d cycles after the abort with idle released after %0d",
                          post_cycle - abort_cycle, release_cycle - abort_cycle));
      if (logged) sb.fail("a FAULT/WATCHDOG entry although the unit reported idle within the bound");
    end
    host.apb_write(RegHaltClear, 32'h1);
  end
  finish_test();
endtask

// A hard-decision buffer word with one flipped bit in each half, or two with +halves_double. At
// Zc above ZMax/2 every read of the word checks both halves in one cycle, and the record must
// count two corrected, or two uncorrectable, errors per read that comes before the word is
// written again. An uncorrectable half in the check pass asks for a new decode, which rewrites
// the word.
task automatic test_error_count_halves();
  mnc_desc_t   desc;
  mnc_tb_job   job;
  int unsigned words;
  int unsigned width;
  int unsigned word;
  int unsigned reads;
  int unsigned corrected;
  int unsigned uncorrectable;
  bit          double_bits;
  bit          rewritten;
  double_bits = $test$plusargs("halves_double");
  bring_up();
  ram_size(RamHardDecision, words, width);
  desc = job_at(make_desc(ModelBg2, 256, 10 * 256 - 24, 1, 2 * 10 * 256, 2, 0, 0, 8, 16'hc600), 0);
  stage_input(desc, 0);
  clear_writes();
  host.push_job(desc, 0, 1'b1, job);
  job.corrected_free = 1'b1;
  job.retries_free = double_bits;
  job.check_fields = !double_bits;

  // the first word written, flipped in each half once it has landed
  while (hd_writes.size() == 0) begin
    @(negedge clk);
    if (cycle - job.push_cycle > 400_000) $fatal(1, "the decoder wrote no hard decisions");
  end
  word = hd_writes[0];
  @(negedge clk);
  ram_flip(RamHardDecision, word, 5);
  ram_flip(RamHardDecision, word, width / 2 + 5);
  if (double_bits) begin
    ram_flip(RamHardDecision, word, 6);
    ram_flip(RamHardDecision, word, width / 2 + 6);
  end
  $display("error_count_halves: bits 5 and %0d%s of buffer word %0d flipped at cycle %0d",
           width / 2 + 5, double_bits ? $sformatf(", 6 and %0d", width / 2 + 6) : "", word, cycle);

  reads = 0;
  rewritten = 1'b0;
  while (ring_write_cycles.size() == 0 && cycle - job.push_cycle < 1_000_000) begin
    @(negedge clk);
    if (u_dut.u_crc.u_hd_buf.u_ram.wr_en_i === 1'b1 &&
        int'(u_dut.u_crc.u_hd_buf.u_ram.wr_addr_i) == word)
      rewritten = 1'b1;
    if (!rewritten && u_dut.u_crc.u_hd_buf.u_ram.rd_en_i === 1'b1 &&
        int'(u_dut.u_crc.u_hd_buf.u_ram.rd_addr_i) == word)
      reads++;
  end
  watch_writes = 1'b0;
  host.drain(1_000_000);
  $display("error_count_halves: %s, %0d reads of the word before it was written again",
           record_text(job.record), reads);
  corrected = double_bits ? 0 : 2 * reads;
  uncorrectable = double_bits ? 2 * reads : 0;
  if (reads == 0) sb.fail("the output stage never read the flipped word");
  if (job.record.corrected != corrected || job.record.uncorrectable != uncorrectable)
    sb.fail($sformatf("CORRECTED %0d and UNCORRECTABLE %0d, expected %0d and %0d",
                      job.record.corrected, job.record.uncorrectable, corrected, uncorrectable));
  if (double_bits) begin
    if (record_differences(job, job.record) != "")
      sb.fail($sformatf("the record differs from the model in:%s", record_differences(job, job.record)));
    if (job.record.retries == 0) sb.fail("the block was not decoded again");
  end
  finish_test();
endtask


// The input read of a one-block job is answered (RETRY_LIMIT + 1.5) WDOG_LIMIT cycles after its
// request, so the load watchdog trips RETRY_LIMIT + 1 times and the last trip passes the limit.
// The job must end FAULT with a RETRIES entry after the WATCHDOG entries. The data land within
// the abort's wait, so the abort adds no entry. +retry_limit sets the limit, 2 by default.
task automatic test_retry_limit();
  localparam int unsigned WdogLimit = 450;
  mnc_desc_t   desc;
  mnc_tb_job   job;
  int unsigned limit;
  int unsigned trips;
  int unsigned newest;
  int unsigned reads;
  logic [31:0] count;
  logic [31:0] entry;
  if (!$value$plusargs("retry_limit=%d", limit)) limit = 2;
  trips = limit + 1;
  bring_up();
  host.apb_write(RegWdogLimit, WdogLimit);
  host.apb_write(RegRetryLimit, limit);
  host.apb_write(RegLogCount, 32'h0);
  sb.wdog_limit  = WdogLimit;
  sb.retry_limit = limit;
  u_mem.set_fixed_latency(trips * WdogLimit + WdogLimit / 2);

  desc = job_at(make_desc(ModelBg2, 6, 60, 1, 180, 2, 0, 0, 1, 16'h1f01), 0);
  stage_input(desc, 0);
  reads = u_mem.ar_count;
  host.push_job(desc, 0, 1'b1, job);
  job.status = StatusFault;
  job.check_fields = 1'b0;
  sb.release_data(job);

  // only the input read is slow, so a job that wrongly runs on ends soon after its data
  while (u_mem.ar_count == reads) begin
    @(negedge clk);
    if (cycle - job.push_cycle > 10_000) $fatal(1, "the job made no read");
  end
  u_mem.set_latency(1, 128);
  host.drain(2 * trips * WdogLimit + 20_000);
  $display("retry_limit: RETRY_LIMIT %0d, %s", limit, record_text(job.record));
  if (job.seen == 1 && int'(job.record.retries) != (trips > 255 ? 255 : trips))
    sb.fail($sformatf("retries %0d, expected %0d trips", job.record.retries, trips));

  // the newest entry is the retry limit, every older one a load trip of the block
  host.apb_read(RegLogCount, count);
  $display("retry_limit: LOG_COUNT %0d, NEXT %0d", count[15:0], count[19:16]);
  if (int'(count[15:0]) != trips + 1)
    sb.fail($sformatf("LOG_COUNT %0d, expected %0d", count[15:0], trips + 1));
  newest = (int'(count[19:16]) + Cfg.FaultLogDepth - 1) % Cfg.FaultLogDepth;
  for (int unsigned i = 0; i < count[15:0] && i < Cfg.FaultLogDepth; i++) begin
    int unsigned index;
    index = (newest + Cfg.FaultLogDepth - i) % Cfg.FaultLogDepth;
    host.apb_read(RegLogEntry + 12'(4 * index), entry);
    if (i < 3) begin
      $display("retry_limit: log %0d kind %0d unit %0d cb %0d tag %h", index, entry[3:0],
               entry[7:4], entry[15:8], entry[31:16]);
    end
    if (i == 0 && entry != {16'h1f01, 8'd0, 4'(UnitFault), 4'(FaultRetries)})
      sb.fail($sformatf("newest log entry 0x%08h, expected RETRIES of FAULT for block 0", entry));
    if (i != 0 && entry != {16'h1f01, 8'd0, 4'(UnitRatrec), 4'(FaultWatchdog)})
      sb.fail($sformatf("log entry %0d 0x%08h, expected WATCHDOG of RATREC for block 0", index,
                        entry));
  end

  // normal limits, the next job runs
  host.apb_write(RegWdogLimit, 32'h0010_0000);
  host.apb_write(RegRetryLimit, 32'd2);
  sb.wdog_limit  = 32'h0010_0000;
  sb.retry_limit = 2;
  host.apb_write(RegHaltClear, 32'h1);
  run_job(small_bg2(16'h1f02), 1, 0);
  host.drain(300_000);
  finish_test();
endtask
