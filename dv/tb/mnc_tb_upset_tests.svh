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

// Reads one record if there is one; a read with PSLVERR marks it lost. A head that holds more
// records than the ring has entries moved back, which only a reset of the block does, and is
// kept in ring_moved_back instead of being read.
bit ring_moved_back;

initial ring_moved_back = 1'b0;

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
  if (((head - 32'(host.ring_tail)) & 32'h1f) > 32'(host.ring_depth)) begin
    if (!ring_moved_back) begin
      $display("tb: RING_HEAD %0d with the tail at %0d, the block was reset", head,
               host.ring_tail);
    end
    ring_moved_back = 1'b1;
    return;
  end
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

// How the job of one upset ended. Only a correct job and a flagged, retried job whose clean
// follow-up job is correct meet the target, every other end is a miss.
typedef enum int unsigned {
  EndCorrect,
  EndRetried,
  EndWrongData,
  EndNoRetry,
  EndLasting,
  EndHang
} upset_end_e;

function automatic string end_text(input upset_end_e ending);
  case (ending)
    EndCorrect:   return "correct";
    EndRetried:   return "flagged and retried";
    EndWrongData: return "wrong data";
    EndNoRetry:   return "flagged without a retry";
    EndLasting:   return "lasting fault";
    default:      return "hang";
  endcase
endfunction

function automatic upset_outcome_e outcome_of(input upset_end_e ending);
  case (ending)
    EndCorrect: return UpsetCorrect;
    EndRetried: return UpsetFlagged;
    EndHang:    return UpsetHang;
    default:    return UpsetMiss;
  endcase
endfunction

// the end of a job that posted a readable record, from its record, output and stray writes
function automatic upset_end_e record_end(input mnc_record_t rec, input mnc_status_e exp_status,
                                          input int unsigned exp_retries, input bit named,
                                          input int unsigned wrong, input int unsigned stray,
                                          input string differences, output string reason);
  bit shown;
  shown = rec.status != exp_status || rec.corrected != 0 || rec.uncorrectable != 0;
  reason = "";
  if (wrong == 0 && stray == 0 && differences == "") return EndCorrect;
  if (stray != 0) begin
    reason = "bytes written outside the job's regions";
    return EndWrongData;
  end
  if (!named) begin
    reason = "the record names another job";
    return EndWrongData;
  end
  if (rec.status == StatusOk) begin
    reason = "delivered as OK with wrong output or record";
    return EndWrongData;
  end
  if (!shown) begin
    reason = "wrong output or record with nothing in the record";
    return EndWrongData;
  end
  if (32'(rec.retries) <= exp_retries) begin
    reason = "flagged, RETRIES not above the model's";
    return EndNoRetry;
  end
  return EndRetried;
endfunction

// The end of one upset, from the record, the job's memory and the counters that software sees.
// flagged tells whether the record, the log or a counter shows the upset. A flagged, retried
// end holds only once the caller has run a clean follow-up job.
task automatic judge_job(input mnc_tb_job job, input bit got, input bit lost,
                         input mnc_record_t rec, input longint unsigned bound,
                         inout upset_counts_t last_counts, output upset_end_e ending,
                         output bit flagged, output string detail);
  upset_counts_t counts;
  int unsigned   wrong;
  int unsigned   stray;
  string         differences;
  string         reason;
  read_upset_counts(counts);
  flagged = counts.log_count != last_counts.log_count || counts.ecc_corrected != 0 ||
      counts.ecc_uncorrectable != 0 || counts.tmr_mismatch != 0;
  last_counts = counts;
  if (!got && ring_moved_back) begin
    ending = EndHang;
    detail = "no record, RING_HEAD moved back as after a reset of the block";
  end else if (!got) begin
    ending = EndHang;
    detail = $sformatf("no record within %0d cycles", bound);
  end else if (lost) begin
    host.apb_check(RegStatus, StatusRecordLost, StatusRecordLost);
    host.apb_write(RegStatus, StatusRecordLost);
    host.apb_write(RegIrqStatus, IrqRecordLost);
    ending = EndNoRetry;
    detail = "record lost, PSLVERR and RECORD_LOST, no RETRIES to read";
  end else begin
    compare_output(job, wrong, stray);
    differences = record_differences(job, rec);
    flagged |= rec.retries != 0 || rec.corrected != 0 || rec.uncorrectable != 0;
    ending = record_end(rec, job.model.record.status, 32'(job.model.record.retries),
                        rec.tag == job.desc.tag || rec.status == StatusDescLost, wrong, stray,
                        differences, reason);
    detail = $sformatf("%s%s, %0d output or HARQ bytes wrong, %0d stray bytes, differs in:%s",
                       reason == "" ? "" : {reason, ", "}, record_text(rec), wrong, stray,
                       differences);
  end
endtask

// the same judgement as a campaign outcome, for tests that need no follow-up job
task automatic judge_upset(input mnc_tb_job job, input bit got, input bit lost,
                           input mnc_record_t rec, input longint unsigned bound,
                           inout upset_counts_t last_counts, output upset_outcome_e outcome,
                           output bit flagged, output string detail);
  upset_end_e ending;
  judge_job(job, got, lost, rec, bound, last_counts, ending, flagged, detail);
  outcome = outcome_of(ending);
endtask

// a flagged and retried job stands when the clean follow-up job is correct
function automatic void settle_end(inout upset_end_e ending, input bit clean,
                                   inout string detail);
  if (clean) return;
  if (ending == EndRetried) begin
    ending = EndLasting;
    detail = {"the clean follow-up job is wrong, ", detail};
  end else begin
    detail = {detail, ", the clean follow-up job is wrong too"};
  end
endfunction

// halt and interrupts cleared after a faulted job, so that the follow-up job can run
task automatic clear_fault(input bit got, input bit lost, input mnc_record_t rec);
  if (got && !lost && rec.status inside {StatusFault, StatusDescLost}) begin
    host.apb_write(RegHaltClear, 32'h1);
    host.apb_write(RegIrqStatus, 32'h3f);
  end
endtask

// SEU campaign: a stream of jobs, one upset in each at a random place and time
task automatic test_seu();
  int unsigned     upsets;
  int unsigned     wdog;
  string           place_name;
  string           place_prefix;
  string           unit_name;
  string           kind_name;
  bit              expect_correct;
  int unsigned     unknown_bits;
  int unsigned     redrawn;
  int unsigned     landed;
  longint unsigned duration          [NumUpsetJobs];
  int unsigned     tally             [upset_outcome_e];
  int unsigned     ends              [upset_end_e];
  int unsigned     counted;
  int unsigned     class_tally       [string][upset_outcome_e];
  int unsigned     unit_tally        [string][upset_outcome_e];
  string           misses            [$];
  upset_counts_t   last_counts;
  upset_t          previous;
  real             good_percent;

  upsets = 100;
  void'($value$plusargs("upsets=%d", upsets));
  wdog = 8192;
  init_upset_places();
  place_name   = "";
  place_prefix = "";
  unit_name    = "";
  kind_name    = "";
  void'($value$plusargs("upset_place=%s", place_name));
  void'($value$plusargs("upset_prefix=%s", place_prefix));
  void'($value$plusargs("upset_unit=%s", unit_name));
  void'($value$plusargs("upset_kind=%s", kind_name));
  expect_correct = $test$plusargs("expect_correct");
  select_places(place_name, place_prefix, unit_name, kind_name);
  $display("seu: %0d places, %0d bits to draw from (%0d flop bits in %0d variables)",
           draw_places.size(), draw_total, FlopBits, FlopVariables);
  unknown_bits = 0;
  redrawn = 0;
  landed = 0;
  tally[UpsetCorrect] = 0;
  tally[UpsetFlagged] = 0;
  tally[UpsetMiss]    = 0;
  tally[UpsetHang]    = 0;
  for (int e = EndCorrect; e <= EndHang; e++) ends[upset_end_e'(e)] = 0;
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

  // The block's own assertions are turned off from here on, because an upset can break a
  // handshake rule on purpose and the outcome is judged by the record and the memory.
  $assertoff(0, u_dut);
  for (int unsigned n = 0; landed < upsets; n++) begin
    mnc_desc_t       desc;
    mnc_tb_job       job;
    mnc_record_t     rec;
    upset_t          upset;
    upset_outcome_e  outcome;
    upset_end_e      ending;
    int unsigned     kind;
    int unsigned     place;
    bit              got;
    bit              lost;
    bit              flagged;
    // static, because a Verilator build stops at its start on a null pointer where a wait
    // reads an automatic variable that a fork shares
    static bit       injected;
    longint unsigned offset;
    longint unsigned bound;
    string           detail;

    // data registers that are never reset hold unknown bits for long, so the redraws of a class
    // run on them can take three jobs for every counted upset
    if (n >= 4 * upsets + 40) begin
      sb.fail($sformatf("%0d jobs drawn for %0d upsets, too many upsets hit unknown bits", n,
                        upsets));
      break;
    end
    kind  = n % NumUpsetJobs;
    place = draw_place();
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
    ring_moved_back = 1'b0;
    while (!got && !ring_moved_back && cycle - job.push_cycle < bound) begin
      host.idle(32);
      take_record(got, lost, rec);
    end
    wait (injected);
    if (got) job.record_cycle = cycle;
    if (!upset.held) sb.fail($sformatf("the injector did not reach %s", upset_text(upset)));
    if (!upset.known) unknown_bits++;
    job.seen = 1;

    judge_job(job, got, lost, rec, bound, last_counts, ending, flagged, detail);

    // A flip of an unknown bit leaves it unknown and changes nothing, so it is drawn again.
    // Its job still counts when it went wrong, which an earlier upset caused.
    if (!upset.known && ending inside {EndCorrect, EndRetried}) begin
      redrawn++;
      $display("seu %0d: %s, job tag %h kind %0d: %s, not counted and drawn again", n,
               upset_text(upset), desc.tag, kind, end_text(ending));
      clear_fault(got, lost, rec);
      sb.jobs.delete();
      sb.posted.delete();
      continue;
    end
    landed++;

    // Every job that did not end correct is followed by one clean job of its kind. A flagged,
    // retried job whose follow-up is wrong left a lasting fault. The block is reset after every
    // miss, so that one upset does not count in every later job.
    if (ending != EndCorrect && ending != EndHang) begin
      bit clean;
      clear_fault(got, lost, rec);
      sb.jobs.delete();
      sb.posted.delete();
      probe_job(kind, n, wdog, bound, clean);
      settle_end(ending, clean, detail);
      host.apb_write(RegIrqStatus, 32'h3f);
    end
    if (ending != EndCorrect && ending != EndRetried) begin
      seu_bring_up(wdog);
    end
    read_upset_counts(last_counts);
    outcome = outcome_of(ending);

    tally[outcome]++;
    ends[ending]++;
    if (outcome == UpsetCorrect && flagged) counted++;
    begin
      string group;
      string unit;
      unit  = upset_places[place].unit;
      group = place_class[place];
      if (!class_tally.exists(group)) begin
        foreach (tally[o]) class_tally[group][o] = 0;
      end
      if (!unit_tally.exists(unit)) begin
        foreach (tally[o]) unit_tally[unit][o] = 0;
      end
      class_tally[group][outcome]++;
      unit_tally[unit][outcome]++;
    end
    $display("seu %0d: %s, job tag %h kind %0d pushed at %0d, upset %0d cycles later: %s%s", n,
             upset_text(upset), desc.tag, kind, job.push_cycle, upset.cycle - job.push_cycle,
             outcome.name(), (outcome == UpsetCorrect) ? (flagged ? ", counted" : "") :
             {", ", end_text(ending), ", ", detail});
    if (outcome inside {UpsetMiss, UpsetHang}) begin
      $display("seu %0d: MISS %s at cycle %0d (%s), previous upset %s: %s, %s", n,
               upset_places[place].name, upset.cycle, upset_text(upset), upset_text(previous),
               end_text(ending), detail);
      misses.push_back($sformatf("%s: %s, job kind %0d, previous upset %s, %s",
                                 end_text(ending), upset_text(upset), kind,
                                 upset_text(previous), detail));
    end
    previous = upset;
    sb.jobs.delete();
    sb.posted.delete();
  end

  // figures, one line each so that the runs of a split campaign can be added up
  foreach (unit_tally[u]) begin
    $display("seu: unit %s correct %0d flagged %0d miss %0d hang %0d", u,
             unit_tally[u][UpsetCorrect], unit_tally[u][UpsetFlagged], unit_tally[u][UpsetMiss],
             unit_tally[u][UpsetHang]);
  end
  foreach (class_tally[p]) begin
    $display("seu: class %s correct %0d flagged %0d miss %0d hang %0d", p,
             class_tally[p][UpsetCorrect], class_tally[p][UpsetFlagged], class_tally[p][UpsetMiss],
             class_tally[p][UpsetHang]);
  end
  foreach (misses[i]) $display("seu: missed %s", misses[i]);
  $display("seu: unknown %0d upsets hit a flop bit that held an unknown value, %0d drawn again",
           unknown_bits, redrawn);
  print_ends(ends);
  good_percent = upsets == 0 ? 0.0 :
      100.0 * real'(tally[UpsetCorrect] + tally[UpsetFlagged]) / real'(upsets);
  $display("seu: total %0d upsets, %0d correct, %0d counted, %0d flagged, %0d missed, %0d hung, %0d cycles",
           landed, tally[UpsetCorrect], counted, tally[UpsetFlagged], tally[UpsetMiss],
           tally[UpsetHang], cycle);
  $display("seu: %0.2f %% of %0d upsets correct or flagged and retried, target 99 %%",
           good_percent, upsets);
  if (upsets == 0 || good_percent < 99.0) begin
    sb.fail($sformatf("%0.2f %% of %0d upsets ended correct or flagged and retried, below 99 %%",
                      good_percent, upsets));
  end

  // places whose upsets must be retried or masked, never a fault
  if (expect_correct && tally[UpsetCorrect] != landed) begin
    sb.fail($sformatf("%0d of %0d upsets did not end correct", landed - tally[UpsetCorrect],
                      landed));
  end
endtask

// the upsets of each end, in one line that the summary of a split campaign adds up
function automatic void print_ends(input int unsigned ends[upset_end_e]);
  $display("seu: ends correct %0d retried %0d wrong_data %0d no_retry %0d lasting %0d hang %0d",
           ends[EndCorrect], ends[EndRetried], ends[EndWrongData], ends[EndNoRetry],
           ends[EndLasting], ends[EndHang]);
endfunction

// true while a unit holds work of a job, seen on its idle_job_o port, while the AXI port has
// reads or writes outstanding or a W beat presented, when rate recovery takes an LLR beat or the
// CRC unit presents an output beat, while the decoder's schedule stream is open (sched_stop low),
// or for "job" until the job's record is written into the ring
function automatic bit unit_busy(input string unit);
  case (unit)
    "axi_read":  return u_mem.reads_in_flight != 0;
    "axi_write": return u_mem.writes_in_flight != 0 || axi_req.aw_valid === 1'b1 ||
                        axi_req.w_valid === 1'b1;
    "axi_w":     return axi_req.w_valid === 1'b1;
    "llr_beat":  return u_dut.u_ratrec.llr_data_valid_i === 1'b1 &&
                        u_dut.u_ratrec.llr_data_ready_o === 1'b1;
    "crc_out":   return u_dut.u_crc.out_data_valid_o === 1'b1;
    "hd_write":  return u_dut.u_crc.u_hd_buf.wr_valid_q === 1'b1;
    "stream":    return u_dut.u_dec.sched_stop_o === 1'b0;
    "dec":    return !(u_dut.u_dec.idle_job_o === 2'b11);
    "ratrec": return !(u_dut.u_ratrec.idle_job_o === 2'b11);
    "crc":    return !(u_dut.u_crc.idle_job_o === 2'b11);
    "dma":    return !(u_dut.u_dma.idle_job_o === 2'b11);
    "job":    return ring_write_cycles.size() == 0;
    default:  $fatal(1, "no upset trigger '%s'", unit);
  endcase
  return 1'b0;
endfunction

// input and HARQ bytes of a job, put back before each run so that every run sees the same data
byte unsigned saved_input[longint unsigned];

function automatic void save_job_input(input mnc_desc_t desc);
  longint unsigned base;
  saved_input.delete();
  base = in_addr_of(desc);
  for (longint unsigned a = base; a < base + total_e(desc); a++) saved_input[a] = sb.exp_mem[a];
  if (!desc.harq_combine) return;
  for (int unsigned r = 0; r < int'(desc.num_cb); r++) begin
    base = harq_addr_of(desc) + 64'(r) * harq_stride(int'(desc.ncb));
    for (longint unsigned a = base; a < base + 64'(desc.ncb); a++) saved_input[a] = sb.exp_mem[a];
  end
endfunction

function automatic void restore_job_input();
  foreach (saved_input[a]) poke(a, saved_input[a]);
endfunction

// Directed upsets in one protected state class (+upset_class=KEY). One job of the class's kind
// is staged once and run without an upset, which gives the cycles in which the trigger unit
// holds its work. Each later run of the same job takes one upset in a flop of the class at one
// of those cycles, and the outcome must be the one that the class requires.
task automatic test_upset_class();
  string           key;
  int              class_index;
  upset_class_t    upset_class;
  int unsigned     upsets;
  int unsigned     wdog;
  int unsigned     landed;
  int unsigned     acted;
  int unsigned     failures;
  int unsigned     lasting;
  longint unsigned busy[$];
  longint unsigned duration;
  mnc_desc_t       desc;
  mnc_tb_job       job;
  upset_counts_t   last_counts;

  if (!$value$plusargs("upset_class=%s", key)) $fatal(1, "upset_class needs +upset_class=KEY");
  upsets = 8;
  void'($value$plusargs("upsets=%d", upsets));
  wdog = 8192;
  init_upset_places();
  class_index = find_upset_class(key);
  if (class_index < 0) $fatal(1, "no upset class '%s'", key);
  upset_class = upset_classes[class_index];
  select_places("", "", "", "", upset_class.name);
  $display("upset_class: %s (%s), %0d flop variables, %0d bits, expected %s",
           upset_class.name, upset_class.unit, draw_places.size(), draw_total,
           upset_class.rule.name());
  if (upset_class.rule == ExpectLive) begin
    test_upset_class_live(upset_class, upsets, wdog);
    return;
  end
  seu_bring_up(wdog);
  read_upset_counts(last_counts);

  // the job once without an upset, and the cycles in which the trigger unit holds it
  desc = job_at(upset_job(upset_class.job_kind, 16'h6000), 0);
  stage_input(desc, 0);
  if (desc.harq_combine) stage_harq(desc);
  save_job_input(desc);
  clear_writes();
  host.push_job(desc, 0, 1'b1, job);
  while (ring_write_cycles.size() == 0 && cycle - job.push_cycle < 2_000_000) begin
    if (unit_busy(upset_class.trigger)) busy.push_back(cycle - job.push_cycle);
    @(negedge clk);
  end
  host.drain(2_000_000);
  watch_writes = 1'b0;
  if (ring_write_cycles.size() == 0) $fatal(1, "the job without an upset posted no record");
  duration = ring_write_cycles[0] - job.push_cycle;
  $display("upset_class: job kind %0d takes %0d cycles without an upset, %s holds work in %0d",
           upset_class.job_kind, duration, upset_class.trigger, busy.size());
  if (busy.size() == 0) $fatal(1, "%s never held work of the job", upset_class.trigger);
  read_upset_counts(last_counts);

  // upsets break handshake rules on purpose, the outcome is judged by the record and memory
  $assertoff(0, u_dut);
  landed   = 0;
  acted    = 0;
  failures = 0;
  lasting  = 0;
  for (int unsigned n = 0; landed < upsets; n++) begin
    mnc_record_t     rec;
    upset_t          upset;
    upset_outcome_e  outcome;
    upset_end_e      ending;
    int unsigned     place;
    bit              got;
    bit              lost;
    bit              flagged;
    // static, because a Verilator build stops at its start on a null pointer where a wait
    // reads an automatic variable that a fork shares
    static bit       injected;
    bit              late;
    bit              retried;
    bit              good;
    longint unsigned offset;
    longint unsigned bound;
    string           detail;
    string           verdict;

    if (n >= 4 * upsets) begin
      sb.fail($sformatf("%0d runs gave only %0d upsets on known bits while the unit held work", n,
                        landed));
      break;
    end
    place = draw_place();
    upset = draw_upset(place);
    restore_job_input();
    desc.tag = 16'(16'h6100 + n);
    u_mem.clear_written();
    clear_writes();
    bound = 2 * (64'(desc.num_cb) + 1) * 64'(8 + 7 * sb.retry_limit) * 64'(wdog) + 8;
    offset = busy[$urandom_range(busy.size() - 1, 0)];

    // the drawn cycle, or the next one in which the unit holds the job, before the record
    injected = 1'b0;
    late = 1'b0;
    push_quiet(desc, 0, job);
    fork
      begin
        while (cycle - job.push_cycle < offset && ring_write_cycles.size() == 0) @(negedge clk);
        while (!unit_busy(upset_class.trigger) && ring_write_cycles.size() == 0) @(negedge clk);
        if (ring_write_cycles.size() != 0) late = 1'b1;
        else begin
          upset.cycle = cycle;
          apply_upset(upset);
        end
        injected = 1'b1;
      end
    join_none

    got  = 1'b0;
    lost = 1'b0;
    while (!got && cycle - job.push_cycle < bound) begin
      host.idle(32);
      take_record(got, lost, rec);
    end
    wait (injected);
    watch_writes = 1'b0;
    job.seen = 1;
    if (!late && !upset.held) sb.fail($sformatf("the injector did not reach %s", upset_text(upset)));
    judge_job(job, got, lost, rec, bound, last_counts, ending, flagged, detail);
    outcome = outcome_of(ending);
    retried = got && !lost && rec.retries != job.model.record.retries;

    // a run whose upset found no work or an unknown bit is drawn again, unless it went wrong
    good = outcome inside {UpsetCorrect, UpsetFlagged};
    if ((late || !upset.known) && good) begin
      $display("upset_class %0d: %s, %s, drawn again", n, late ? "the record came first" :
               upset_text(upset), outcome.name());
    end else begin
      landed++;
      case (upset_class.rule)
        ExpectCounted: begin
          good &= outcome == UpsetCorrect && !retried && flagged;
          verdict = "masked, no retry, counted";
        end
        ExpectMasked: begin
          good &= outcome == UpsetCorrect && !retried;
          verdict = "masked, no retry";
        end
        default: verdict = "correct, or flagged and retried";
      endcase

      // a flagged, retried run stands when the same job then runs clean
      if (ending == EndRetried) begin
        bit clean;
        clear_fault(got, lost, rec);
        sb.jobs.delete();
        sb.posted.delete();
        rerun_job(desc, 16'(16'h6a00 + n), bound, clean);
        settle_end(ending, clean, detail);
        host.apb_write(RegIrqStatus, 32'h3f);
        read_upset_counts(last_counts);
        if (ending == EndLasting) begin
          lasting++;
          outcome = UpsetMiss;
          good = 1'b0;
        end
      end
      if (flagged || retried) acted++;
      if (!good) failures++;
      $display("upset_class %0d: %s, %0d cycles after the push: %s%s, %s, %s, expected %s", n,
               upset_text(upset), upset.cycle - job.push_cycle, outcome.name(),
               flagged ? " and counted" : "", end_text(ending), detail, verdict);
      if (!good) sb.fail($sformatf("%s: %s ended %s (%s), expected %s", upset_class.name,
                                   upset_text(upset), outcome.name(), end_text(ending),
                                   verdict));
    end

    // recover for the next run, from reset after a miss, a hang or a redrawn run that went wrong
    clear_fault(got, lost, rec);
    if (ending != EndCorrect && ending != EndRetried) begin
      seu_bring_up(wdog);
    end
    host.apb_write(RegIrqStatus, 32'h3f);
    read_upset_counts(last_counts);
    sb.jobs.delete();
    sb.posted.delete();
  end

  $display("upset_class: %s, %0d upsets, %0d detected or counted, %0d not as expected, %0d lasting faults",
           upset_class.name, landed, acted, failures, lasting);
  if (upset_class.rule == ExpectDetected && acted == 0)
    sb.fail($sformatf("no upset in %s was detected", upset_class.name));
endtask

// the job of a class run once more without an upset, from the same input, under a new tag
task automatic rerun_job(input mnc_desc_t desc, input logic [15:0] tag,
                         input longint unsigned bound, output bit clean);
  mnc_tb_job   job;
  mnc_record_t rec;
  bit          got;
  bit          lost;
  int unsigned wrong;
  int unsigned stray;
  restore_job_input();
  desc.tag = tag;
  u_mem.clear_written();
  push_quiet(desc, 0, job);
  got  = 1'b0;
  lost = 1'b0;
  while (!got && cycle - job.push_cycle < bound) begin
    host.idle(32);
    take_record(got, lost, rec);
  end
  job.seen = 1;
  clean = 1'b0;
  if (got && !lost) begin
    compare_output(job, wrong, stray);
    clean = wrong == 0 && stray == 0 && record_differences(job, rec) == "";
  end
  sb.jobs.delete();
  sb.posted.delete();
endtask

// one job of a kind without an upset, clean when its record and output equal the model
task automatic probe_job(input int unsigned kind, input int unsigned n, input int unsigned wdog,
                         input longint unsigned bound, output bit clean);
  mnc_desc_t   desc;
  mnc_tb_job   job;
  mnc_record_t rec;
  bit          got;
  bit          lost;
  int unsigned wrong;
  int unsigned stray;
  desc = job_at(upset_job(kind, 16'(16'h8000 + n)), 4 + (n + 1) % 4);
  stage_input(desc, 0);
  if (desc.harq_combine) stage_harq(desc);
  u_mem.clear_written();
  push_quiet(desc, 0, job);
  got  = 1'b0;
  lost = 1'b0;
  while (!got && cycle - job.push_cycle < bound) begin
    host.idle(32);
    take_record(got, lost, rec);
  end
  clean = 1'b0;
  if (got && !lost) begin
    compare_output(job, wrong, stray);
    clean = wrong == 0 && stray == 0 && record_differences(job, rec) == "";
  end
  job.seen = 1;
  sb.jobs.delete();
  sb.posted.delete();
endtask

// +retry_limit=N sets RETRY_LIMIT, so that a single upset that costs a retry can end the job
task automatic seu_bring_up(input int unsigned wdog);
  int unsigned limit;
  bring_up(1'b1, 1'b1);
  host.apb_write(RegWdogLimit, 32'(wdog));
  sb.wdog_limit = wdog;
  if ($value$plusargs("retry_limit=%d", limit)) begin
    host.apb_write(RegRetryLimit, 32'(limit));
    sb.retry_limit = limit;
  end
  host.apb_write(RegLogCount, 32'h0);
endtask

// writes into the queue, ring and hard-decision RAMs, seen one edge ahead of the write
bit              watch_writes;
int unsigned     queue_writes[$];
int unsigned     ring_writes[$];
longint unsigned ring_write_cycles[$];
int unsigned     hd_writes[$];

initial watch_writes = 1'b0;

always @(negedge clk) begin
  if (watch_writes && rst_n) begin
    if (u_dut.u_regs.u_queue.u_ram.wr_en_i === 1'b1)
      queue_writes.push_back(int'(u_dut.u_regs.u_queue.u_ram.wr_addr_i));
    if (u_dut.u_regs.u_ring.u_ram.wr_en_i === 1'b1) begin
      ring_writes.push_back(int'(u_dut.u_regs.u_ring.u_ram.wr_addr_i));
      ring_write_cycles.push_back(cycle);
    end
    if (u_dut.u_crc.u_hd_buf.u_ram.wr_en_i === 1'b1)
      hd_writes.push_back(int'(u_dut.u_crc.u_hd_buf.u_ram.wr_addr_i));
  end
end

task automatic clear_writes();
  queue_writes.delete();
  ring_writes.delete();
  ring_write_cycles.delete();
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
  logic [MaxTmrWidth-1:0] source_word;
  logic [MaxTmrWidth-1:0] target_word;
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
      source_word = ram_word(RamHardDecision, source);
      target_word = ram_word(RamHardDecision, target);
      for (int unsigned b = 0; b < width; b++) begin
        if (target_word[b] != source_word[b]) begin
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

// true in a cycle in which the decoder uses the register of a case of upset_dec_shifter
function automatic bit dec_register_used(input int unsigned flip);
  case (flip)
    0, 1: return u_dut.u_dec.u_shift.valid_mid_q === 1'b1;
    2, 3: return u_dut.u_dec.u_dp.written_q === 1'b1;
    default:
    return u_dut.u_dec.u_dp.wr_valid_i === 1'b1 && u_dut.u_dec.u_dp.wr_first_i === 1'b0
        && u_dut.u_dec.u_dp.wr_ext_i === 1'b1 && u_dut.u_dec.u_dp.wr_we_i[0] === 1'b1;
  endcase
endfunction

// One flip in each of the decoder's read shifter (a data lane and a control bit), row parity,
// settled bits and largest message, each in its own job, in a cycle in which the decoder uses
// the register. Every job must end with the model's output and one retry more than the model.
task automatic test_upset_dec_shifter();
  string       names [5];
  int unsigned bits  [5];
  mnc_desc_t   desc;
  mnc_tb_job   job;
  int unsigned waited;
  names = '{"u_dut.u_dec.u_shift.data_q[0]", "u_dut.u_dec.u_shift.take_down_q",
            "u_dut.u_dec.u_dp.g_row[0].u_row.row_par_q",
            "u_dut.u_dec.u_dp.g_row[0].u_row.ext_sure_q", "u_dut.u_dec.u_dp.top_q"};
  bits = '{3, 0, 0, 0, 1};
  bring_up();
  init_upset_places();
  for (int unsigned k = 0; k < 5; k++) begin
    desc = job_at(upset_job(1, 16'(16'h7c00 + k)), k);
    stage_input(desc, 0);
    host.push_job(desc, 0, 1'b1, job);
    job.retries_free = 1'b1;

    // the flip in the first cycle that uses the register, assertions off until the job ends
    waited = 0;
    @(negedge clk);
    while (!dec_register_used(k) && waited < 200_000) begin
      @(negedge clk);
      waited++;
    end
    if (waited == 200_000) begin
      sb.fail($sformatf("%s was not used within 200,000 cycles", names[k]));
      continue;
    end
    $assertoff(0, u_dut);
    flip_flop_now(names[k], bits[k]);
    host.drain(500_000);
    $asserton(0, u_dut);
    $display("upset_dec_shifter: %s bit %0d, %s", names[k], bits[k], record_text(job.record));
    if (job.record.retries != job.model.record.retries + 1) begin
      sb.fail($sformatf("%s: retries %0d, expected %0d", names[k], job.record.retries,
                        job.model.record.retries + 1));
    end
  end
  finish_test();
endtask

// A single upset in a copy of the job-control state is masked and counted. Each job runs once
// without an upset to measure its own time from push to posting, and then again with the upset
// within the first 80 % of that time. The duration of a job depends on its data, so the time of
// another job is no guide, and an upset after the posting reaches no record.
task automatic test_upset_tmr();
  mnc_desc_t       desc;
  mnc_tb_job       job;
  upset_t          upset;
  int unsigned     width;
  longint unsigned push_cycle;
  longint unsigned duration;
  bring_up();
  init_upset_places();
  width = tmr_width(TmrJobControl);
  for (int unsigned j = 0; j < 6; j++) begin
    desc = job_at(upset_job(j % 2, 16'(16'h7800 + j)), j);
    stage_input(desc, 0);

    // the same job without an upset
    clear_writes();
    host.push_job(desc, 0, 1'b1, job);
    push_cycle = job.push_cycle;
    host.drain(500_000);
    if (ring_write_cycles.size() != 1)
      $fatal(1, "%0d ring writes for one record", ring_write_cycles.size());
    duration = ring_write_cycles[0] - push_cycle;

    // and with the upset
    desc.tag = 16'(16'h7810 + j);
    clear_writes();
    host.push_job(desc, 0, 1'b1, job);
    job.corrected_free = 1'b1;
    upset.place = find_upset_place("job control");
    upset.index = TmrJobControl;
    upset.copy = j % 3;
    upset.word = 0;
    upset.bit_index = $urandom_range(width - 1, 0);
    host.idle($urandom_range(int'(duration * 8 / 10), int'(duration / 10)));
    inject_now(upset);
    if (ring_write_cycles.size() != 0) begin
      sb.fail($sformatf("the upset at cycle %0d came after the record was posted at cycle %0d",
                        upset.cycle, ring_write_cycles[0]));
    end
    host.drain(500_000);
    watch_writes = 1'b0;
    $display("upset_tmr: %s, %0d cycles after the push of a job of %0d cycles, %s",
             upset_text(upset), upset.cycle - job.push_cycle, duration, record_text(job.record));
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

`include "mnc_tb_upset_live.svh"
