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
      trial = new();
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
  saved = MaxTmrWidth'(u_dut.u_sched.u_ram.mem[word]);
  ram_flip(RamSched, word, 5);
  ram_flip(RamSched, word, width - 7);
  $display("upset_sched_double: bits 5 and %0d of schedule word %0d flipped at cycle %0d, %0d cycles after the push",
           width - 7, word, cycle, cycle - job.push_cycle);

  // the reload writes the whole image again
  reload_writes = 0;
  fork
    begin : count_writes
      forever begin
        @(negedge clk);
        if (u_dut.u_sched.u_ram.en_i === 1'b1 && u_dut.u_sched.u_ram.we_i === 1'b1)
          reload_writes++;
      end
    end
  join_none
  host.drain(1_000_000);
  disable count_writes;

  $display("upset_sched_double: %s, %0d schedule RAM writes after the flip", record_text(job.record),
           reload_writes);
  if (job.record.status != StatusOk) sb.fail("the job did not end OK");
  if (job.record.retries != 1) sb.fail($sformatf("retries %0d, expected 1", job.record.retries));
  if (record_differences(job, job.record) != "")
    sb.fail($sformatf("the record differs from the model in:%s", record_differences(job, job.record)));
  if (job.record.uncorrectable == 0) sb.fail("the double-bit error is not in UNCORRECTABLE");
  if (job.record.corrected != 0) sb.fail($sformatf("CORRECTED %0d, expected 0", job.record.corrected));

  // the uncorrectable read and the aborted decode each leave a log entry of the job
  log_holds(desc.tag, FaultSchedErr, UnitSched, logged);
  if (!logged) sb.fail("no SCHED log entry of kind SCHED_ERR for the job");
  log_holds(desc.tag, FaultSchedErr, UnitDec, logged);
  if (!logged) sb.fail("no DEC log entry of kind SCHED_ERR for the aborted decode");
  if (reload_writes < 16) sb.fail("the schedule image was not reloaded");
  if (MaxTmrWidth'(u_dut.u_sched.u_ram.mem[word]) !== saved)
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

// Steady-state rate of one-block jobs at BG1 Zc 384, taken from the posting of the second record
// to that of the tenth, so the pipeline fill is left out. The same runs with HARQ combine and
// with HARQ store, which add HARQ reads and writes to every block.
task automatic test_throughput_steady();
  localparam int unsigned Jobs = 10;
  localparam int unsigned First = 1;
  localparam int unsigned Blocks = 8;
  string       modes[3] = '{"plain", "HARQ combine", "HARQ store"};
  int unsigned only_mode;
  mnc_desc_t   desc;
  mnc_tb_job   jobs[Jobs];
  only_mode = 3;
  void'($value$plusargs("throughput_mode=%d", only_mode));
  bring_up(1'b1);
  u_mem.set_fixed_latency(100);
  u_mem.set_backpressure(100, 100);
  for (int unsigned mode = 0; mode < 3; mode++) begin
    longint unsigned span;
    real             rate;
    if (only_mode < 3 && mode != only_mode) continue;
    host.set_ctrl(1'b0, 1'b1);
    for (int unsigned j = 0; j < Jobs; j++) begin
      desc = make_desc(ModelBg1, 384, 22 * 384, 1, 66 * 384, 2, 0, 0, 8,
                       16'(16'h1500 + 16 * mode + j));
      desc.early_term = 1'b0;
      desc = job_at(desc, j);
      desc.harq_combine = mode == 1;
      desc.harq_store = mode == 2;
      stage_input(desc, 0);
      if (desc.harq_combine) stage_harq(desc);
      host.push_job(desc, 0, 1'b1, jobs[j]);
    end
    post_cycles.delete();
    watch_posts = 1'b1;
    host.set_ctrl(1'b1, 1'b1);
    host.drain(8_000_000);
    watch_posts = 1'b0;
    if (post_cycles.size() != Jobs) begin
      sb.fail($sformatf("%0d ring writes for %0d records", post_cycles.size(), Jobs));
      continue;
    end
    span = post_cycles[First+Blocks] - post_cycles[First];
    rate = real'(Blocks * (22 * 384 - 24)) * real'(ClockHz) / real'(span) / 1.0e6;
    $display("throughput steady state, %s: %0d blocks, %0.1f cycles per block, %0.1f Mb/s at 64 MHz%s",
             modes[mode], Blocks, real'(span) / real'(Blocks), rate,
             mode == 0 ? " (target 160)" : "");
  end
  finish_test();
endtask
