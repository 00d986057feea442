// upset outcomes
typedef enum int unsigned {
  UpsetCorrect,
  UpsetFlagged,
  UpsetMiss,
  UpsetHang
} upset_outcome_e;

localparam logic [11:0] EccRegs[3] = '{RegEccQueue, RegEccRing, RegEccLog};

// error counters that software can see, read after every job
typedef struct {
  int unsigned log_count;
  int unsigned ecc_corrected;
  int unsigned ecc_uncorrectable;
  int unsigned tmr_mismatch;
} upset_counts_t;

// reads and clears the ECC and TMR counters and reads the log count
task automatic read_upset_counts(output upset_counts_t counts);
  logic [31:0] value;
  counts = '{default: 0};
  host.apb_read(RegLogCount, value);
  counts.log_count = 32'(value[15:0]);
  foreach (EccRegs[i]) begin
    host.apb_read(EccRegs[i], value);
    counts.ecc_corrected += 32'(value[15:0]);
    counts.ecc_uncorrectable += 32'(value[31:16]);
    if (value != 0) host.apb_write(EccRegs[i], 32'h0);
  end
  host.apb_read(RegTmrMismatch, value);
  counts.tmr_mismatch = 32'(value[15:0]);
  if (value != 0) host.apb_write(RegTmrMismatch, 32'h0);
endtask

// reads one record if there is one; a read with PSLVERR marks it lost
task automatic take_record(output bit got, output bit lost, output mnc_record_t rec);
  logic [31:0] head;
  logic [31:0] value;
  logic [RecordWords-1:0][31:0] words;
  bit error;
  got  = 1'b0;
  lost = 1'b0;
  rec  = '0;
  host.apb_read(RegRingHead, head);
  if ((32'(host.ring_tail) & 32'h1f) == (head & 32'h1f)) return;
  for (int unsigned w = 0; w < RecordWords; w++) begin
    host.access(1'b0, RegRingRecord + 12'(16 * (host.ring_tail % host.ring_depth) + 4 * w), 32'h0,
                4'h0, value, error);
    words[w] = value;
    if (error) lost = 1'b1;
  end
  host.ring_tail = (host.ring_tail + 1) % RingPtrMod;
  host.apb_write(RegRingTail, 32'(host.ring_tail));
  got = 1'b1;
  rec = record_of(words);
endtask

// stages and pushes one job without checking QUEUE_SEQ, which an upset may disturb
task automatic push_quiet(input mnc_desc_t desc, input int unsigned queue, output mnc_tb_job job);
  host.stage_desc(desc);
  host.apb_write(RegDescPush, 32'(queue));
  job = sb.predict(desc, queue, 1'b1);
  job.push_cycle = cycle;
endtask

// job mix of the campaign
localparam int unsigned NumUpsetJobs = 5;

function automatic mnc_desc_t upset_job(input int unsigned kind, input logic [15:0] tag);
  mnc_desc_t desc;
  case (kind)
    0: desc = small_bg2(tag);
    1: desc = make_desc(ModelBg1, 24, 22 * 24 - 8, 2, bg_n(ModelBg1, 24), 2, 0, 0, 8, tag);
    2: begin
      desc = make_desc(ModelBg2, 20, 10 * 20 - 6, 2, e_for(10 * 20 + 60, 4), 4, 2, 0, 6, tag);
      desc.harq_combine = 1'b1;
      desc.harq_store = 1'b1;
    end
    3: desc = make_desc(ModelBg2, 192, 10 * 192 - 24, 1, 2 * 10 * 192, 2, 0, 0, 8, tag);
    default: begin
      desc = make_desc(ModelBg2, 96, 10 * 96, 2, 2 * 10 * 96, 4, 0, 0, 8, tag);
      desc.dual_allowed = 1'b1;
    end
  endcase
  return desc;
endfunction

// HARQ regions near saturation for a combine job
function automatic void stage_harq(input mnc_desc_t desc);
  for (int unsigned r = 0; r < int'(desc.num_cb); r++) begin
    longint unsigned region;
    region = harq_addr_of(desc) + 64'(r) * harq_stride(int'(desc.ncb));
    for (int unsigned k = 0; k < int'(desc.ncb); k++) begin
      poke(region + 64'(k), clip_llr(
           k % 5 == 0 ? 100 - $urandom_range(8, 0) : $urandom_range(40, 0) - 4));
    end
  end
endfunction

// bytes of the job's output and HARQ regions that differ from the model, and bytes written
// elsewhere
function automatic void compare_output(input mnc_tb_job job, output int unsigned wrong,
                                       output int unsigned stray);
  longint unsigned base;
  longint unsigned size;
  base  = mnc_model_job::addr_of(job.desc.out_addr_hi, job.desc.out_addr_lo);
  size  = 64'(job.model.out_bytes.size());
  wrong = 0;
  stray = 0;
  foreach (job.model.out_bytes[i]) begin
    if (u_mem.read_byte(base + 64'(i)) != job.model.out_bytes[i] ||
        !u_mem.written.exists(base + 64'(i))) begin
      wrong++;
    end
  end
  foreach (job.model.harq_out[addr]) begin
    if (u_mem.read_byte(addr) != job.model.harq_out[addr] || !u_mem.written.exists(addr)) wrong++;
  end
  foreach (u_mem.written[addr]) begin
    if ((addr < base || addr >= base + size) && !job.model.harq_out.exists(addr)) stray++;
  end
endfunction

// record fields that differ from the model, as text, empty when none does
function automatic string record_differences(input mnc_tb_job job, input mnc_record_t rec);
  string       text;
  mnc_record_t exp;
  exp  = job.model.record;
  text = "";
  if (rec.tag != job.desc.tag) text = {text, " tag"};
  if (rec.queue != QueueWidth'(job.queue)) text = {text, " queue"};
  if (rec.seq != SeqWidth'(job.seq)) text = {text, " seq"};
  if (rec.op != job.desc.op) text = {text, " op"};
  if (rec.status != exp.status) text = {text, " status"};
  if (rec.tb_crc_ok != exp.tb_crc_ok) text = {text, " tb_crc_ok"};
  if (rec.max_iter_used != exp.max_iter_used) text = {text, " max_iter_used"};
  if (rec.total_iter != exp.total_iter) text = {text, " total_iter"};
  if (rec.cb_crc_fail != exp.cb_crc_fail) text = {text, " cb_crc_fail"};
  if (rec.unconverged != exp.unconverged) text = {text, " unconverged"};
  if (rec.first_fail_cb != exp.first_fail_cb) text = {text, " first_fail_cb"};
  if (rec.harq_incomplete != exp.harq_incomplete) text = {text, " harq_incomplete"};
  return text;
endfunction

// SEU campaign: a stream of jobs, one upset in each at a random place and time
task automatic test_seu();
  int unsigned     upsets;
  int unsigned     wdog;
  int              only_place;
  string           place_name;
  longint unsigned duration          [NumUpsetJobs];
  int unsigned     tally             [upset_outcome_e];
  int unsigned     counted;
  int unsigned     place_tally       [int unsigned][upset_outcome_e];
  upset_counts_t   counts;
  upset_counts_t   last_counts;
  upset_t          previous;
  real             good_percent;

  upsets = 100;
  void'($value$plusargs("upsets=%d", upsets));
  wdog = 8192;
  init_upset_places();
  only_place = -1;
  if ($value$plusargs("upset_place=%s", place_name)) begin
    only_place = find_upset_place(place_name);
    if (only_place < 0) $fatal(1, "no upset place named %s", place_name);
  end
  tally[UpsetCorrect] = 0;
  tally[UpsetFlagged] = 0;
  tally[UpsetMiss]    = 0;
  tally[UpsetHang]    = 0;
  counted = 0;
  previous.place = 0;
  previous.cycle = 0;

  seu_bring_up(wdog);
  read_upset_counts(last_counts);

  // each job kind once without an upset, which must match the model exactly
  for (int unsigned kind = 0; kind < NumUpsetJobs; kind++) begin
    mnc_desc_t desc;
    mnc_tb_job job;
    desc = job_at(upset_job(kind, 16'(16'h5e00 + kind)), kind);
    stage_input(desc, 0);
    if (desc.harq_combine) stage_harq(desc);
    host.push_job(desc, 0, 1'b1, job);
    host.drain(2_000_000);
    duration[kind] = job.record_cycle - job.push_cycle;
    $display("seu: job kind %0d takes %0d cycles without an upset", kind, duration[kind]);
  end
  check_memory();
  read_upset_counts(last_counts);
  if (last_counts.ecc_corrected + last_counts.ecc_uncorrectable + last_counts.tmr_mismatch != 0)
    sb.fail("error counters moved without an upset");

  for (int unsigned n = 0; n < upsets; n++) begin
    mnc_desc_t       desc;
    mnc_tb_job       job;
    mnc_record_t     rec;
    upset_t          upset;
    upset_outcome_e  outcome;
    int unsigned     kind;
    int unsigned     place;
    int unsigned     wrong;
    int unsigned     stray;
    bit              got;
    bit              lost;
    bit              flagged;
    bit              injected;
    longint unsigned offset;
    longint unsigned bound;
    string           differences;
    string           detail;

    kind  = n % NumUpsetJobs;
    place = only_place >= 0 ? only_place : $urandom_range(upset_places.size() - 1, 0);
    upset = draw_upset(place);
    desc  = job_at(upset_job(kind, 16'(n)), 4 + n % 4);
    stage_input(desc, 0);
    if (desc.harq_combine) stage_harq(desc);
    u_mem.clear_written();
    offset = 64'($urandom_range(int'(duration[kind] * 9 / 10), 0));
    bound = 2 * (64'(desc.num_cb) + 1) * 64'(8 + 7 * sb.retry_limit) * 64'(wdog) + 8;

    injected = 1'b0;
    push_quiet(desc, n % NumQueues, job);
    fork
      begin
        repeat (int'(offset)) @(negedge clk);
        inject_now(upset);
        injected = 1'b1;
      end
    join_none

    // wait for the record within the job's bound
    got  = 1'b0;
    lost = 1'b0;
    while (!got && cycle - job.push_cycle < bound) begin
      host.idle(32);
      take_record(got, lost, rec);
    end
    wait (injected);
    if (got) job.record_cycle = cycle;
    job.seen = 1;

    // classify
    read_upset_counts(counts);
    flagged = counts.log_count != last_counts.log_count || counts.ecc_corrected != 0 ||
        counts.ecc_uncorrectable != 0 || counts.tmr_mismatch != 0;
    last_counts = counts;
    wrong = 0;
    stray = 0;
    differences = "";
    if (!got) begin
      outcome = UpsetHang;
      detail  = $sformatf("no record within %0d cycles", bound);
    end else if (lost) begin
      host.apb_check(RegStatus, StatusRecordLost, StatusRecordLost);
      host.apb_write(RegStatus, StatusRecordLost);
      host.apb_write(RegIrqStatus, IrqRecordLost);
      outcome = UpsetFlagged;
      detail  = "record lost, PSLVERR and RECORD_LOST";
    end else begin
      compare_output(job, wrong, stray);
      differences = record_differences(job, rec);
      flagged |= rec.retries != 0 || rec.corrected != 0 || rec.uncorrectable != 0;
      detail = $sformatf("%s, %0d output or HARQ bytes wrong, %0d stray bytes, differs in:%s",
                         record_text(rec), wrong, stray, differences);
      if (rec.status inside {StatusFault, StatusDescLost} &&
          (rec.tag == job.desc.tag || rec.status == StatusDescLost)) begin
        outcome = UpsetFlagged;
      end else if (wrong == 0 && stray == 0 && differences == "") begin
        outcome = UpsetCorrect;
      end else if (flagged && stray == 0 && rec.status == StatusFail) begin
        outcome = UpsetFlagged;
      end else if (flagged && wrong == 0 && stray == 0 &&
                   rec.status == job.model.record.status) begin
        outcome = UpsetFlagged;
      end else begin
        outcome = UpsetMiss;
      end
    end

    tally[outcome]++;
    if (outcome == UpsetCorrect && flagged) counted++;
    if (!place_tally.exists(place)) begin
      place_tally[place][UpsetCorrect] = 0;
      place_tally[place][UpsetFlagged] = 0;
      place_tally[place][UpsetMiss]    = 0;
      place_tally[place][UpsetHang]    = 0;
    end
    place_tally[place][outcome]++;
    $display("seu %0d: %s, job tag %h kind %0d pushed at %0d, upset %0d cycles later: %s%s", n,
             upset_text(upset), desc.tag, kind, job.push_cycle, upset.cycle - job.push_cycle,
             outcome.name(), (outcome == UpsetCorrect) ? (flagged ? ", counted" : "") : {", ", detail});
    if (outcome inside {UpsetMiss, UpsetHang}) begin
      $display("seu %0d: MISS %s at cycle %0d (%s), previous upset %s", n,
               upset_places[place].name, upset.cycle, upset_text(upset), upset_text(previous));
    end
    previous = upset;

    // recover for the next job
    if (outcome == UpsetHang) begin
      seu_bring_up(wdog);
      read_upset_counts(last_counts);
    end else if (got && rec.status inside {StatusFault, StatusDescLost}) begin
      host.apb_write(RegHaltClear, 32'h1);
      host.apb_write(RegIrqStatus, 32'h3f);
    end
    sb.jobs.delete();
    sb.posted.delete();
  end

  // figures
  $display("seu: by place (correct, flagged, miss, hang)");
  foreach (place_tally[p]) begin
    $display("seu:   %s: %0d %0d %0d %0d", upset_places[p].name, place_tally[p][UpsetCorrect],
             place_tally[p][UpsetFlagged], place_tally[p][UpsetMiss], place_tally[p][UpsetHang]);
  end
  good_percent = upsets == 0 ? 0.0 :
      100.0 * real'(tally[UpsetCorrect] + tally[UpsetFlagged]) / real'(upsets);
  $display(
      "seu: %0d upsets, %0d correct (%0d of them counted), %0d flagged, %0d missed, %0d hung, %0.2f %% correct or flagged (target 99 %%), %0d cycles",
      upsets, tally[UpsetCorrect], counted, tally[UpsetFlagged], tally[UpsetMiss],
      tally[UpsetHang], good_percent, cycle);
  if (upsets == 0 || good_percent < 99.0) begin
    sb.fail($sformatf("%0.2f %% of %0d upsets ended correct or flagged, below 99 %%", good_percent,
                      upsets));
  end
endtask

task automatic seu_bring_up(input int unsigned wdog);
  bring_up(1'b1, 1'b1);
  host.apb_write(RegWdogLimit, 32'(wdog));
  sb.wdog_limit = wdog;
  host.apb_write(RegLogCount, 32'h0);
endtask

// writes into the queue, ring and hard-decision RAMs, seen one edge ahead of the write
bit          watch_writes;
int unsigned queue_writes[$];
int unsigned ring_writes[$];
int unsigned hd_writes[$];

initial watch_writes = 1'b0;

always @(negedge clk) begin
  if (watch_writes && rst_n) begin
    if (u_dut.u_regs.u_queue.u_ram.wr_en_i === 1'b1)
      queue_writes.push_back(int'(u_dut.u_regs.u_queue.u_ram.wr_addr_i));
    if (u_dut.u_regs.u_ring.u_ram.wr_en_i === 1'b1)
      ring_writes.push_back(int'(u_dut.u_regs.u_ring.u_ram.wr_addr_i));
    if (u_dut.u_crc.u_hd_buf.u_ram.wr_en_i === 1'b1)
      hd_writes.push_back(int'(u_dut.u_crc.u_hd_buf.u_ram.wr_addr_i));
  end
end

task automatic clear_writes();
  queue_writes.delete();
  ring_writes.delete();
  hd_writes.delete();
  watch_writes = 1'b1;
endtask

// one generated case placed in a slot, its input staged
function automatic mnc_desc_t place_case(input string name, input int unsigned slot,
                                         input logic [15:0] tag, output mnc_model_case item);
  mnc_desc_t desc;
  item = new();
  if (item.load("dv/tests/cases", name) != 0) $fatal(1, "cannot read case %s", name);
  desc = item.desc(InAddr + 64'(slot) * JobStride, OutAddr + 64'(slot) * JobStride,
                   HarqAddr + 64'(slot) * JobStride);
  desc.tag = tag;
  for (int unsigned b = 0; b < item.get("llr_bytes"); b++) begin
    poke(InAddr + 64'(slot) * JobStride + 64'(b), item.llr[b]);
  end
  return desc;
endfunction

function automatic void compare_with_source(input mnc_model_case item, input int unsigned slot,
                                            input string name);
  int unsigned wrong;
  wrong = 0;
  for (int unsigned b = 0; b < item.get("out_bytes") && b < item.tb.size(); b++) begin
    if (u_mem.read_byte(OutAddr + 64'(slot) * JobStride + 64'(b)) != item.tb[b]) wrong++;
  end
  if (wrong != 0) sb.fail($sformatf("%s: %0d output bytes differ from the transmitted block", name,
                                    wrong));
endfunction

// A converged block whose hard decisions change after the decoder wrote them and before the
// check reads them. One word is overwritten with another written word of the same buffer, which
// carries valid check bits, so only the CRC can see it and the block must be decoded again.
task automatic test_upset_readout();
  mnc_model_case item;
  mnc_desc_t     desc;
  mnc_tb_job     job;
  int unsigned   source;
  int unsigned   target;
  int unsigned   width;
  int unsigned   words;
  int unsigned   flipped;
  bit            done;
  bring_up();
  ram_size(RamHardDecision, words, width);
  desc = place_case("bg2_z52_r15", 0, 16'h7701, item);
  clear_writes();
  host.push_job(desc, 0, 1'b1, job);
  job.retries_free = 1'b1;

  // the second word written replaced by the first, at the first edge after it lands
  done = 1'b0;
  flipped = 0;
  while (!done) begin
    @(negedge clk);
    if (hd_writes.size() >= 2) begin
      source = hd_writes[0];
      target = hd_writes[1];
      @(negedge clk);
      for (int unsigned b = 0; b < width; b++) begin
        if (u_dut.u_crc.u_hd_buf.u_ram.mem[target][b] != u_dut.u_crc.u_hd_buf.u_ram.mem[source][b])
        begin
          ram_flip(RamHardDecision, target, b);
          flipped++;
        end
      end
      done = 1'b1;
    end
  end
  $display("upset_readout: word %0d overwritten with word %0d at cycle %0d, %0d bits changed",
           target, source, cycle, flipped);
  if (flipped == 0) sb.fail("the two hard-decision words were equal, nothing was changed");
  host.drain(500_000);
  if (job.record.retries != 1) sb.fail($sformatf("retries %0d, expected 1", job.record.retries));
  compare_with_source(item, 0, "upset_readout");
  watch_writes = 1'b0;
  finish_test();
endtask

// a single upset in a copy of the job-control state is masked and counted
task automatic test_upset_tmr();
  mnc_desc_t   desc;
  mnc_tb_job   job;
  upset_t      upset;
  int unsigned width;
  bring_up();
  init_upset_places();
  width = tmr_width(TmrJobControl);
  for (int unsigned j = 0; j < 6; j++) begin
    desc = job_at(upset_job(j % 2, 16'(16'h7800 + j)), j);
    stage_input(desc, 0);
    host.push_job(desc, 0, 1'b1, job);
    job.corrected_free = 1'b1;
    upset.place = find_upset_place("job control");
    upset.index = TmrJobControl;
    upset.copy = j % 3;
    upset.word = 0;
    upset.bit_index = $urandom_range(width - 1, 0);
    host.idle($urandom_range(1000, 200));
    inject_now(upset);
    host.drain(500_000);
    $display("upset_tmr: %s, %s", upset_text(upset), record_text(job.record));
    if (job.record.corrected == 0) sb.fail("a masked job-control upset was not counted");
  end
  finish_test();
endtask

// a double-bit upset in a queued descriptor gives DESC_LOST with its queue and sequence number
task automatic test_upset_queue();
  mnc_desc_t   desc;
  mnc_tb_job   jobs[4];
  int unsigned word;
  logic [31:0] value;
  bring_up();
  host.set_ctrl(1'b0, 1'b1);
  for (int unsigned j = 0; j < 4; j++) begin
    desc = job_at(small_bg2(16'(16'h7900 + j)), j);
    stage_input(desc, 0);
    clear_writes();
    host.push_job(desc, 1, 1'b1, jobs[j]);
    host.idle(2);
    if (j == 1) begin
      if (queue_writes.size() == 0) $fatal(1, "no queue RAM write seen for a push");
      word = queue_writes[0];
    end
  end
  watch_writes = 1'b0;
  ram_flip(RamQueue, word, 3);
  ram_flip(RamQueue, word, 4);
  $display("upset_queue: bits 3 and 4 of queue RAM word %0d flipped at cycle %0d", word, cycle);
  jobs[1].status = StatusDescLost;
  jobs[1].check_fields = 1'b0;
  jobs[1].tag_free = 1'b1;
  jobs[1].no_traffic = 1'b1;
  sb.release_data(jobs[1]);
  host.set_ctrl(1'b1, 1'b1);
  host.drain(500_000);
  host.apb_read(RegEccQueue, value);
  if (value[31:16] == 0) sb.fail($sformatf("ECC_QUEUE 0x%08h counts no uncorrectable read", value));
  $display("upset_queue: lost record %s", record_text(jobs[1].record));
  host.apb_write(RegHaltClear, 32'h1);
  finish_test();
endtask

// a double-bit upset in a posted record: PSLVERR, RECORD_LOST, every other number seen
task automatic test_upset_ring();
  mnc_tb_job   jobs[4];
  mnc_record_t rec;
  int unsigned word;
  int unsigned lost_count;
  bit          got;
  bit          lost;
  logic [31:0] head;
  bring_up();
  clear_writes();
  for (int unsigned j = 0; j < 4; j++) host.push_job(invalid_desc(16'(16'h7a00 + j)), 2, 1'b0, jobs[j]);
  do begin
    host.idle(16);
    host.apb_read(RegRingHead, head);
  end while (head[4:0] != 5'd4);
  watch_writes = 1'b0;
  if (ring_writes.size() < 2) $fatal(1, "%0d ring RAM writes seen for 4 records", ring_writes.size());
  word = ring_writes[1];
  ram_flip(RamRing, word, 5);
  ram_flip(RamRing, word, 6);
  $display("upset_ring: bits 5 and 6 of ring RAM word %0d flipped at cycle %0d", word, cycle);

  lost_count = 0;
  for (int unsigned j = 0; j < 4; j++) begin
    take_record(got, lost, rec);
    if (!got) sb.fail("fewer than four records in the ring");
    else if (lost) begin
      lost_count++;
      host.apb_check(RegStatus, StatusRecordLost, StatusRecordLost);
      host.apb_check(RegIrqStatus, IrqRecordLost, IrqRecordLost);
      host.apb_write(RegStatus, StatusRecordLost);
      host.apb_write(RegIrqStatus, IrqRecordLost);
    end else sb.check_record(rec, cycle);
  end
  if (lost_count != 1) sb.fail($sformatf("%0d ring reads lost, expected 1", lost_count));

  // the missing sequence number is the lost record
  foreach (jobs[j]) begin
    if (jobs[j].seen == 0) begin
      $display("upset_ring: sequence %0d of queue 2 reported lost", jobs[j].seq);
      jobs[j].seen = 1;
    end
  end
  finish_test();
endtask

// job A passes its check while the write path is held, job B decodes into both buffers, and A's
// output must still be A's data
task automatic test_upset_hold();
  mnc_model_case item;
  mnc_desc_t     desc;
  mnc_tb_job     job_a;
  mnc_tb_job     job_b;
  int unsigned   hold;
  int unsigned   writes[2];
  hold = 60_000;
  void'($value$plusargs("hold=%d", hold));
  bring_up();
  clear_writes();
  u_mem.set_write_hold(1'b1);
  desc = place_case("bg2_z52_r15", 0, 16'h7b01, item);
  host.push_job(desc, 0, 1'b1, job_a);
  desc = job_at(make_desc(ModelBg2, 52, 10 * 52 - 24, 3, 1600, 2, 0, 0, 8, 16'h7b02), 1);
  stage_input(desc, 1);
  host.push_job(desc, 0, 1'b1, job_b);
  host.idle(hold);
  writes = '{0, 0};
  foreach (hd_writes[i]) writes[hd_writes[i] / 22]++;
  $display("upset_hold: %0d and %0d hard-decision words written into the two buffers in %0d cycles of hold, %0d AW",
           writes[0], writes[1], hold, u_mem.aw_count);
  watch_writes = 1'b0;
  u_mem.set_write_hold(1'b0);
  host.drain(1_000_000);
  compare_with_source(item, 0, "upset_hold");
  finish_test();
endtask
