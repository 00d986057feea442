`ifdef MNC_TB_CODEC
// encode jobs of the codec upset campaign, numbered after the decode job kinds
localparam int unsigned NumSeuEncodes = 4;
localparam int unsigned NumSeuKinds = NumUpsetJobs + NumSeuEncodes;

string seu_encode_names[NumSeuEncodes] = '{
    "bg1_z64_smoke", "bg2_z56_c2", "bg1_z44_c3", "bg2_z104_ncb_rv3"
};

// the encode job of a campaign kind in an output slot, its transport block staged
function automatic mnc_desc_t seu_encode_desc(input mnc_tb_codec_case item,
                                              input int unsigned slot,
                                              input logic [15:0] tag);
  mnc_desc_t desc;
  desc = item.desc(InAddr + 64'(slot) * JobStride, OutAddr + 64'(slot) * JobStride, tag);
  for (int unsigned b = 0; b < item.get("in_bytes"); b++) begin
    u_mem.write_byte(in_addr_of(desc) + 64'(b), item.tb[b]);
  end
  return desc;
endfunction

// output bytes of an encode job that differ from py3gpp's stream, and bytes written elsewhere
function automatic void compare_encode_output(input mnc_desc_t desc, input mnc_tb_codec_case item,
                                              output int unsigned wrong,
                                              output int unsigned stray);
  longint unsigned base;
  longint unsigned size;
  base  = mnc_model_job::addr_of(desc.out_addr_hi, desc.out_addr_lo);
  size  = 64'(item.stream.size());
  wrong = 0;
  stray = 0;
  foreach (item.stream[i]) begin
    if (u_mem.read_byte(base + 64'(i)) != item.stream[i] || !u_mem.written.exists(base + 64'(i)))
      wrong++;
  end
  foreach (u_mem.written[addr]) if (addr < base || addr >= base + size) stray++;
endfunction

// record fields of an encode job that differ from the interface chapter's OK record
function automatic string encode_record_differences(input mnc_desc_t desc,
                                                    input mnc_record_t rec);
  string text;
  text = "";
  if (rec.tag != desc.tag) text = {text, " tag"};
  if (rec.op != OpEncode) text = {text, " op"};
  if (rec.status != StatusOk) text = {text, " status"};
  if (!rec.tb_crc_ok) text = {text, " tb_crc_ok"};
  if (rec.max_iter_used != 0) text = {text, " max_iter_used"};
  if (rec.total_iter != 0) text = {text, " total_iter"};
  if (rec.cb_crc_fail != 0) text = {text, " cb_crc_fail"};
  if (rec.unconverged != 0) text = {text, " unconverged"};
  if (rec.first_fail_cb != CbNone) text = {text, " first_fail_cb"};
  if (rec.harq_incomplete != CbNone) text = {text, " harq_incomplete"};
  return text;
endfunction

// the end of one upset in an encode job, by the rules of judge_job
task automatic judge_encode_upset(input mnc_desc_t desc, input mnc_tb_codec_case item,
                                  input bit got, input bit lost, input mnc_record_t rec,
                                  input longint unsigned bound,
                                  inout upset_counts_t last_counts,
                                  output upset_end_e ending, output bit flagged,
                                  output string detail);
  upset_counts_t counts;
  int unsigned   wrong;
  int unsigned   stray;
  string         differences;
  string         reason;
  read_upset_counts(counts);
  flagged = counts.log_count != last_counts.log_count || counts.ecc_corrected != 0 ||
      counts.ecc_uncorrectable != 0 || counts.tmr_mismatch != 0;
  last_counts = counts;
  if (!got) begin
    ending = EndHang;
    detail = $sformatf("no record within %0d cycles", bound);
  end else if (lost) begin
    host.apb_check(RegStatus, StatusRecordLost, StatusRecordLost);
    host.apb_write(RegStatus, StatusRecordLost);
    host.apb_write(RegIrqStatus, IrqRecordLost);
    ending = EndNoRetry;
    detail = "record lost, PSLVERR and RECORD_LOST, no RETRIES to read";
  end else begin
    compare_encode_output(desc, item, wrong, stray);
    differences = encode_record_differences(desc, rec);
    flagged |= rec.retries != 0 || rec.corrected != 0 || rec.uncorrectable != 0;
    ending = record_end(rec, StatusOk, 0, rec.tag == desc.tag || rec.status == StatusDescLost,
                        wrong, stray, differences, reason);
    detail = $sformatf("%s%s, %0d output bytes wrong, %0d stray bytes, differs in:%s",
                       reason == "" ? "" : {reason, ", "}, record_text(rec), wrong, stray,
                       differences);
  end
endtask

// waits for one record within the bound
task automatic wait_record(input longint unsigned start, input longint unsigned bound,
                           output bit got, output bit lost, output mnc_record_t rec);
  got  = 1'b0;
  lost = 1'b0;
  rec  = '0;
  while (!got && cycle - start < bound) begin
    host.idle(32);
    take_record(got, lost, rec);
  end
endtask

// one encode job of a kind without an upset, clean when its record and output are right
task automatic probe_encode(input mnc_tb_codec_case item, input int unsigned n,
                            input longint unsigned bound, output bit clean);
  mnc_desc_t       desc;
  mnc_record_t     rec;
  bit              got;
  bit              lost;
  int unsigned     wrong;
  int unsigned     stray;
  longint unsigned start;
  desc = seu_encode_desc(item, 4 + (n + 1) % 4, 16'(16'h9000 + n));
  u_mem.clear_written();
  host.stage_desc(desc);
  host.apb_write(RegDescPush, 32'h0);
  start = cycle;
  wait_record(start, bound, got, lost, rec);
  clean = 1'b0;
  if (got && !lost) begin
    compare_encode_output(desc, item, wrong, stray);
    clean = wrong == 0 && stray == 0 && encode_record_differences(desc, rec) == "";
  end
endtask

// SEU campaign of the codec build: decode and encode jobs in turn, one upset in each at a random
// place and time, judged against the model for decode jobs and py3gpp for encode jobs
task automatic test_codec_seu();
  int unsigned      upsets;
  int unsigned      wdog;
  string            place_name;
  string            place_prefix;
  string            unit_name;
  string            kind_name;
  string            job_mix;
  int unsigned      unknown_bits;
  int unsigned      redrawn;
  int unsigned      landed;
  mnc_tb_codec_case items       [NumSeuEncodes];
  longint unsigned  duration    [NumSeuKinds];
  int unsigned      tally       [upset_outcome_e];
  int unsigned      ends        [upset_end_e];
  int unsigned      op_tally    [2][upset_outcome_e];
  int unsigned      counted;
  int unsigned      class_tally [string][upset_outcome_e];
  int unsigned      unit_tally  [string][upset_outcome_e];
  string            misses      [$];
  upset_counts_t    last_counts;
  upset_t           previous;
  real              good_percent;

  require_codec_build();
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
  job_mix = "both";
  void'($value$plusargs("seu_jobs=%s", job_mix));
  if (!(job_mix inside {"both", "encode", "decode"}))
    $fatal(1, "+seu_jobs=%s is not both, encode or decode", job_mix);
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
  for (int op = 0; op < 2; op++) begin
    op_tally[op][UpsetCorrect] = 0;
    op_tally[op][UpsetFlagged] = 0;
    op_tally[op][UpsetMiss]    = 0;
    op_tally[op][UpsetHang]    = 0;
  end
  counted = 0;
  previous.place = 0;
  previous.cycle = 0;
  foreach (items[e]) items[e] = load_codec_case(seu_encode_names[e]);

  seu_bring_up(wdog);
  read_upset_counts(last_counts);

  // each job kind once without an upset, which must match the model or py3gpp exactly
  for (int unsigned kind = 0; kind < NumSeuKinds; kind++) begin
    mnc_desc_t desc;
    mnc_tb_job job;
    if (job_mix != "both" && (kind < NumUpsetJobs) != (job_mix == "decode")) continue;
    if (kind < NumUpsetJobs) begin
      desc = job_at(upset_job(kind, 16'(16'h5e00 + kind)), kind);
      stage_input(desc, 0);
      if (desc.harq_combine) stage_harq(desc);
      host.push_job(desc, 0, 1'b1, job);
    end else begin
      push_encode(items[kind-NumUpsetJobs], kind, 16'(16'h5e00 + kind), 0, job);
      $display("codec_seu: job kind %0d is the encode case %s", kind,
               seu_encode_names[kind-NumUpsetJobs]);
    end
    host.drain(2_000_000);
    duration[kind] = job.record_cycle - job.push_cycle;
    $display("seu: job kind %0d takes %0d cycles without an upset", kind, duration[kind]);
  end
  check_memory();
  read_upset_counts(last_counts);
  if (last_counts.ecc_corrected + last_counts.ecc_uncorrectable + last_counts.tmr_mismatch != 0)
    sb.fail("error counters moved without an upset");

  // the block's own assertions are off from here on, as in the decode-only campaign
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
    int unsigned     encode;
    bit              is_encode;
    bit              got;
    bit              lost;
    bit              flagged;
    bit              injected;
    longint unsigned offset;
    longint unsigned bound;
    longint unsigned push_cycle;
    string           detail;

    if (n >= 4 * upsets + 40) begin
      sb.fail($sformatf("%0d jobs drawn for %0d upsets, too many upsets hit unknown bits", n,
                        upsets));
      break;
    end

    // even jobs encode and odd jobs decode, unless +seu_jobs names one of them
    if (job_mix == "both") begin
      is_encode = n % 2 == 0;
      encode = (n / 2) % NumSeuEncodes;
      kind = is_encode ? NumUpsetJobs + encode : (n / 2) % NumUpsetJobs;
    end else begin
      is_encode = job_mix == "encode";
      encode = n % NumSeuEncodes;
      kind = is_encode ? NumUpsetJobs + encode : n % NumUpsetJobs;
    end
    place = draw_place();
    upset = draw_upset(place);
    u_mem.clear_written();
    offset = 64'($urandom_range(int'(duration[kind] * 9 / 10), 0));
    if (is_encode) begin
      desc = seu_encode_desc(items[encode], 4 + n % 4, 16'(n));
      bound = 64'(6 * int'(desc.num_cb) + 3 * sb.retry_limit + 1) * 64'(wdog + 1) +
          64'(8 + wdog) + 1000;
      host.stage_desc(desc);
      host.apb_write(RegDescPush, 32'(n % NumQueues));
      push_cycle = cycle;
    end else begin
      desc = job_at(upset_job(kind, 16'(n)), 4 + n % 4);
      stage_input(desc, 0);
      if (desc.harq_combine) stage_harq(desc);
      bound = 2 * (64'(desc.num_cb) + 1) * 64'(8 + 7 * sb.retry_limit) * 64'(wdog) + 8;
      push_quiet(desc, n % NumQueues, job);
      push_cycle = job.push_cycle;
    end

    injected = 1'b0;
    fork
      begin
        repeat (int'(offset)) @(negedge clk);
        inject_now(upset);
        injected = 1'b1;
      end
    join_none

    wait_record(push_cycle, bound, got, lost, rec);
    wait (injected);
    if (!upset.held) sb.fail($sformatf("the injector did not reach %s", upset_text(upset)));
    if (!upset.known) unknown_bits++;
    if (is_encode) begin
      judge_encode_upset(desc, items[encode], got, lost, rec, bound, last_counts, ending,
                         flagged, detail);
    end else begin
      if (got) job.record_cycle = cycle;
      job.seen = 1;
      judge_job(job, got, lost, rec, bound, last_counts, ending, flagged, detail);
    end

    // a flip of an unknown bit changes nothing, so it is drawn again, as in the decode campaign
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

    // a clean follow-up job of the kind after every end but a correct one, as in the decode
    // campaign, and a reset after every miss
    if (ending != EndCorrect && ending != EndHang) begin
      bit clean;
      clear_fault(got, lost, rec);
      sb.jobs.delete();
      sb.posted.delete();
      if (is_encode) probe_encode(items[encode], n, bound, clean);
      else probe_job(kind, n, wdog, bound, clean);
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
    op_tally[is_encode][outcome]++;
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
             upset_text(upset), desc.tag, kind, push_cycle, upset.cycle - push_cycle,
             outcome.name(), (outcome == UpsetCorrect) ? (flagged ? ", counted" : "") :
             {", ", end_text(ending), ", ", detail});
    if (outcome inside {UpsetMiss, UpsetHang}) begin
      $display("seu %0d: MISS %s at cycle %0d (%s), previous upset %s: %s, %s", n,
               upset_places[place].name, upset.cycle, upset_text(upset), upset_text(previous),
               end_text(ending), detail);
      misses.push_back($sformatf("%s: %s, %s job kind %0d, previous upset %s, %s",
                                 end_text(ending), upset_text(upset),
                                 is_encode ? "encode" : "decode", kind, upset_text(previous),
                                 detail));
    end
    previous = upset;
    sb.jobs.delete();
    sb.posted.delete();
  end

  // figures in the lines of the decode-only campaign, so that its summary adds up the runs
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
  for (int op = 0; op < 2; op++) begin
    $display("codec_seu: %s jobs correct %0d flagged %0d miss %0d hang %0d",
             op == 1 ? "encode" : "decode", op_tally[op][UpsetCorrect],
             op_tally[op][UpsetFlagged], op_tally[op][UpsetMiss], op_tally[op][UpsetHang]);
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
endtask

// whether the fault log holds an entry of the tag with this kind, unit and block
task automatic find_log_entry(input logic [15:0] tag, input mnc_fault_e kind,
                              input mnc_unit_e unit, input int unsigned cb, output bit found);
  logic [31:0] count;
  logic [31:0] entry;
  found = 1'b0;
  host.apb_read(RegLogCount, count);
  for (int unsigned i = 0; i < count[15:0] && i < Cfg.FaultLogDepth; i++) begin
    host.apb_read(RegLogEntry + 12'(4 * i), entry);
    $display("%s: log %0d kind %0d unit %0d cb %0d tag %h", test_name, i, entry[3:0],
             entry[7:4], entry[15:8], entry[31:16]);
    if (entry[31:16] == tag && entry[3:0] == kind && entry[7:4] == unit && entry[15:8] == 8'(cb))
      found = 1'b1;
  end
endtask

// Block 2 of an eight-block job at Zc 384 is read into the CRC attach stage's beat buffer while
// the encoder still holds blocks 0 and 1, so its beats wait there. Two bits of one waiting beat
// are flipped once its word has been written, which the stage must find as an uncorrectable
// beat and answer with StageRetry, read again and deliver right.
localparam int unsigned RetryBlock = 2;
localparam int unsigned RetryWord = 52;

task automatic wait_block_buffered(input longint unsigned block_addr, output bit buffered);
  logic [$bits(u_dut.g_codec.u_crc_attach.u_buf.mem[0])-1:0] previous_word;
  longint unsigned start;
  buffered = 1'b0;

  // the block's read request at the port, then the word changing from the previous block's beat
  start = cycle;
  while (u_mem.reads_in(block_addr - 16, block_addr + 15) == 0) begin
    @(negedge clk);
    if (cycle - start > 200_000) return;
  end
  previous_word = u_dut.g_codec.u_crc_attach.u_buf.mem[RetryWord];
  while (u_dut.g_codec.u_crc_attach.u_buf.mem[RetryWord] === previous_word) begin
    @(negedge clk);
    if (cycle - start > 200_000) return;
  end
  buffered = 1'b1;
endtask

task automatic upset_waiting_beat(input longint unsigned block_addr, output bit hit,
                                  output longint unsigned hit_cycle);
  int unsigned first;
  wait_block_buffered(block_addr, hit);
  hit_cycle = cycle;
  if (!hit) return;
  first = $urandom_range($bits(u_dut.g_codec.u_crc_attach.u_buf.mem[0]) - 2, 0);
  u_dut.g_codec.u_crc_attach.u_buf.flip_bit(RetryWord, first);
  u_dut.g_codec.u_crc_attach.u_buf.flip_bit(RetryWord, first + 1);
endtask

// One bit of the word register while the stage waits for the encoder with a word of the block
// in it. The bit is taken from the middle of the word, because the leading pad bits of the
// block's first word are dropped by the packer and have no effect.
task automatic upset_waiting_word(input longint unsigned block_addr, output bit hit,
                                  output longint unsigned hit_cycle);
  wait_block_buffered(block_addr, hit);
  hit_cycle = cycle;
  if (!hit) return;
  repeat (20) @(negedge clk);
  flip_flop("u_dut.g_codec.u_crc_attach.w_q", $urandom_range(96, 32));
  hit_cycle = cycle;
endtask

// one bit of the block CRC register of the first CRC copy while the block is read in
task automatic upset_crc_copy(input string name, input int unsigned bit_index,
                              input longint unsigned read_addr, output bit hit,
                              output longint unsigned hit_cycle);
  longint unsigned start;
  hit = 1'b0;
  hit_cycle = 0;
  start = cycle;
  while (u_mem.reads_in(read_addr, read_addr + 15) == 0) begin
    @(negedge clk);
    if (cycle - start > 200_000) return;
  end
  repeat (40) @(negedge clk);
  flip_flop(name, bit_index);
  hit = 1'b1;
  hit_cycle = cycle;
endtask

// the record of a job with one transport-block retry: OK, one retry and py3gpp's stream
task automatic check_retry_record(input mnc_tb_job job, input string what,
                                  input bit expect_uncorrectable);
  if (job.seen == 0) begin
    sb.fail($sformatf("%s: no record", what));
    return;
  end
  $display("codec_tbin_retry: %s, %s", what, record_text(job.record));
  if (job.record.retries != 8'd1) begin
    sb.fail($sformatf("%s: retries %0d, expected 1", what, job.record.retries));
  end
  if (expect_uncorrectable && job.record.uncorrectable == 0) begin
    sb.fail($sformatf("%s: no uncorrectable error counted", what));
  end
  if (job.record.first_fail_cb != CbNone || job.record.harq_incomplete != CbNone ||
      !job.record.tb_crc_ok || job.record.total_iter != 0 || job.record.cb_crc_fail != 0) begin
    sb.fail($sformatf("%s: record fields differ from an OK encode record", what));
  end
endtask

// transport-block retries of an encode job at the top level
task automatic test_codec_tbin_retry();
  mnc_tb_codec_case item;
  mnc_tb_job        job;
  bit               hit;
  bit               found;
  longint unsigned  hit_cycle;
  string            crc_register;
  require_codec_build();
  init_upset_places();
  bring_up();
  host.apb_write(RegLogCount, 32'h0);
  u_mem.set_fixed_latency(100);
  u_mem.set_backpressure(100, 100);

  // double-bit error in a waiting beat
  item = load_codec_case("bg1_z384_c8");
  push_encode(item, 0, 16'hd100, 0, job);
  job.check_fields = 1'b0;
  $assertoff(0, u_dut.g_codec.u_crc_attach);
  upset_waiting_beat(in_addr_of(job.desc) + 64'(RetryBlock * 8424 / 8), hit, hit_cycle);
  if (!hit) sb.fail("block 2 of the transport block never reached the beat buffer");
  host.drain(1_000_000);
  $asserton(0, u_dut.g_codec.u_crc_attach);
  $display("codec_tbin_retry: beat buffer word %0d flipped twice at cycle %0d", RetryWord,
           hit_cycle);
  check_retry_record(job, "double-bit beat", 1'b1);
  find_log_entry(16'hd100, FaultEccUncorr, UnitCrc, RetryBlock, found);
  if (!found) sb.fail("no fault log entry of unit CRC, kind ECC_UNCORR for block 2");
  host.apb_write(RegLogCount, 32'h0);
  check_memory();

  // one flipped bit of the word register, caught by the block parity
  push_encode(item, 3, 16'hd103, 0, job);
  job.check_fields = 1'b0;
  $assertoff(0, u_dut.g_codec.u_crc_attach);
  upset_waiting_word(in_addr_of(job.desc) + 64'(RetryBlock * 8424 / 8), hit, hit_cycle);
  if (!hit) sb.fail("block 2 of the second transport block never reached the beat buffer");
  host.drain(1_000_000);
  $asserton(0, u_dut.g_codec.u_crc_attach);
  $display("codec_tbin_retry: word register flipped at cycle %0d", hit_cycle);
  check_retry_record(job, "word register", 1'b0);
  find_log_entry(16'hd103, FaultParity, UnitCrc, RetryBlock, found);
  if (!found) sb.fail("no fault log entry of unit CRC, kind PARITY for block 2");
  host.apb_write(RegLogCount, 32'h0);
  check_memory();

  // one flipped bit of the first CRC copy's block CRC, a three-block job at an odd offset
  crc_register = "";
  void'($value$plusargs("crc_register=%s", crc_register));
  if (crc_register == "") crc_register = "u_dut.g_codec.u_crc_attach.g_crc[0].u_crc.cb_q";
  item = load_codec_case("bg1_z44_c3");
  push_encode(item, 1, 16'hd101, 0, job);
  job.check_fields = 1'b0;
  $assertoff(0, u_dut.g_codec.u_crc_attach);
  upset_crc_copy(crc_register, $urandom_range(23, 0), (in_addr_of(job.desc) + 64'(936 / 8)) & ~64'hf,
                 hit, hit_cycle);
  if (!hit) sb.fail("block 1 of the transport block was never read");
  host.drain(1_000_000);
  $asserton(0, u_dut.g_codec.u_crc_attach);
  $display("codec_tbin_retry: %s flipped at cycle %0d", crc_register, hit_cycle);
  check_retry_record(job, "CRC copy", 1'b0);
  find_log_entry(16'hd101, FaultSelfCheck, UnitCrc, 1, found);
  if (!found) sb.fail("no fault log entry of unit CRC, kind SELF_CHECK for block 1");

  // a clean job after both
  push_encode(load_codec_case("bg2_z56_c2"), 2, 16'hd102, 0, job);
  host.drain(500_000);
  finish_test();
endtask
// One bit of the encoder's core row sums while the encoding pass adds the core rows. The solved
// parity is then wrong, the check pass must fail, and the block is encoded again from the
// information that the encoder holds. The sums are seen to change three times first, so that
// the flip falls after the clear at the start of the pass and before the solve.
task automatic test_codec_enc_retry();
  mnc_tb_codec_case item;
  mnc_tb_job        job;
  bit               found;
  logic [$bits(u_dut.g_codec.u_enc.u_core.lambda_q)-1:0] previous_sums;
  int unsigned      changes;
  longint unsigned  start;
  require_codec_build();
  init_upset_places();
  bring_up();
  host.apb_write(RegLogCount, 32'h0);
  item = load_codec_case("bg1_z384_qm8");
  push_encode(item, 0, 16'hd600, 0, job);
  job.check_fields = 1'b0;
  start = cycle;
  changes = 0;
  previous_sums = u_dut.g_codec.u_enc.u_core.lambda_q;
  while (changes < 3 && cycle - start < 200_000) begin
    @(negedge clk);
    if (u_dut.g_codec.u_enc.u_core.lambda_q !== previous_sums) changes++;
    previous_sums = u_dut.g_codec.u_enc.u_core.lambda_q;
  end
  if (changes < 3) sb.fail("the encoder's core row sums never changed");
  else flip_flop("u_dut.g_codec.u_enc.u_core.lambda_q",
                 $urandom_range($bits(u_dut.g_codec.u_enc.u_core.lambda_q) - 1, 0));
  host.drain(1_000_000);
  if (job.seen == 0) begin
    sb.fail("no record");
  end else begin
    $display("codec_enc_retry: %s", record_text(job.record));
    if (job.record.retries != 8'd1) sb.fail($sformatf("retries %0d, expected 1", job.record.retries));
    if (job.record.first_fail_cb != CbNone || !job.record.tb_crc_ok)
      sb.fail("record fields differ from an OK encode record");
  end
  find_log_entry(16'hd600, FaultSelfCheck, UnitEnc, 0, found);
  if (!found) sb.fail("no fault log entry of unit ENC, kind SELF_CHECK for block 0");
  push_encode(load_codec_case("bg2_z56_c2"), 1, 16'hd601, 0, job);
  host.drain(500_000);
  finish_test();
endtask
// One bit of a fill copy of the rate matcher, flipped while the fill of the chosen block runs.
// The copies then disagree, the block is lost in the rate matcher, and job control has the
// encoder deliver its kept codeword again, so the job ends OK with one retry.
task automatic flip_fill(input int unsigned cb, input int unsigned copy, input string register,
                         input int unsigned bit_index, output bit hit);
  longint unsigned start;
  string           name;
  start = cycle;
  hit   = 1'b0;
  while (!hit && cycle - start < 400_000) begin
    @(negedge clk);
    hit = u_dut.g_codec.u_ratmatch.state_q == 4'd1 &&
        u_dut.g_codec.u_ratmatch.block.cb == CbWidth'(cb) &&
        u_dut.g_codec.u_ratmatch.g_fill[0].u_fill.count_q > 10'd8;
  end
  if (!hit) return;
  name = $sformatf("u_dut.g_codec.u_ratmatch.g_fill[%0d].u_fill.%s", copy, register);
  flip_flop(name, bit_index);
endtask

task automatic check_refill(input mnc_tb_job job, input logic [15:0] tag, input int unsigned cb,
                            input string what);
  bit found;
  if (job.seen == 0) begin
    sb.fail($sformatf("%s: no record", what));
    return;
  end
  $display("codec_rm_refill: %s, %s", what, record_text(job.record));
  if (job.record.retries != 8'd1) begin
    sb.fail($sformatf("%s: retries %0d, expected 1", what, job.record.retries));
  end
  if (job.record.first_fail_cb != CbNone || !job.record.tb_crc_ok) begin
    sb.fail($sformatf("%s: record fields differ from an OK encode record", what));
  end
  find_log_entry(tag, FaultSelfCheck, UnitRatmatch, cb, found);
  if (!found) sb.fail($sformatf("%s: no fault log entry of unit RATMATCH, kind SELF_CHECK", what));
  host.apb_write(RegLogCount, 32'h0);
  check_memory();
endtask

task automatic test_codec_rm_refill();
  mnc_tb_job job;
  bit        hit;
  require_codec_build();
  init_upset_places();
  bring_up();
  host.apb_write(RegLogCount, 32'h0);

  // the driving copy's accumulator, in block 2 of eight
  push_encode(load_codec_case("bg1_z384_c8"), 0, 16'hd700, 0, job);
  job.check_fields = 1'b0;
  flip_fill(2, 0, "acc_q", $urandom_range(7, 0), hit);
  if (!hit) sb.fail("the fill of block 2 was never seen");
  host.drain(1_000_000);
  check_refill(job, 16'hd700, 2, "driving accumulator");

  // the checking copy ends its fill early, and the rest of the delivery must be dropped
  push_encode(load_codec_case("bg1_z44_c3"), 1, 16'hd701, 0, job);
  job.check_fields = 1'b0;
  flip_fill(1, 1, "cols_done_q", 0, hit);
  if (!hit) sb.fail("the fill of block 1 was never seen");
  host.drain(1_000_000);
  check_refill(job, 16'hd701, 1, "checking copy done early");

  // the driving copy claims the block filled
  push_encode(load_codec_case("bg2_z56_c2"), 2, 16'hd702, 0, job);
  job.check_fields = 1'b0;
  flip_fill(0, 0, "filled_q", 0, hit);
  if (!hit) sb.fail("the fill of block 0 was never seen");
  host.drain(1_000_000);
  check_refill(job, 16'hd702, 0, "driving copy filled early");

  // a clean job after them
  push_encode(load_codec_case("bg1_z64_smoke"), 3, 16'hd703, 0, job);
  host.drain(500_000);
  finish_test();
endtask
`else
task automatic test_codec_enc_retry();
  require_codec_build();
endtask

task automatic test_codec_rm_refill();
  require_codec_build();
endtask

task automatic test_codec_seu();
  require_codec_build();
endtask

task automatic test_codec_tbin_retry();
  require_codec_build();
endtask
`endif
