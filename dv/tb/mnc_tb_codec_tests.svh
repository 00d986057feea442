// encode cases

string codec_folder = "dv/tests/cases/codec";

function automatic mnc_tb_codec_case load_codec_case(input string name);
  mnc_tb_codec_case item;
  item = new();
  if (item.load(codec_folder, name) != 0) $fatal(1, "cannot read codec case %s", name);
  return item;
endfunction

function automatic void read_codec_list(input string list, ref string names[$]);
  if (mnc_model_case::read_list({codec_folder, "/", list}, names) != 0 || names.size() == 0) begin
    $fatal(1, "no case list %s in %s", list, codec_folder);
  end
endfunction

// the transport block goes to the input of slot, at the case's byte offset
function automatic mnc_desc_t place_encode(input mnc_tb_codec_case item, input int unsigned slot,
                                           input logic [15:0] tag);
  mnc_desc_t desc;
  desc = item.desc(InAddr + 64'(slot) * JobStride, OutAddr + 64'(slot) * JobStride, tag);
  for (int unsigned b = 0; b < item.get("in_bytes"); b++) poke(in_addr_of(desc) + 64'(b), item.tb[b]);
  return desc;
endfunction

task automatic push_encode(input mnc_tb_codec_case item, input int unsigned slot,
                           input logic [15:0] tag, input int unsigned queue,
                           output mnc_tb_job job);
  mnc_desc_t desc;
  desc = place_encode(item, slot, tag);
  host.push_encode_job(desc, queue, item.stream, job);
endtask

task automatic require_codec_build();
  if (!Cfg.HasEncoder) $fatal(1, "test %s needs the codec build (dv/tb/tb_codec.f)", test_name);
endtask

// the decode job of the same code parameters, reading LLRs from llr_addr
function automatic mnc_desc_t decode_of(input mnc_desc_t encode, input longint unsigned llr_addr,
                                        input longint unsigned out_addr,
                                        input logic [15:0] tag);
  mnc_desc_t desc;
  desc = encode;
  desc.op = OpDecode;
  desc.tag = tag;
  desc.max_iter = IterWidth'(20);
  desc.early_term = 1'b1;
  set_addresses(desc, llr_addr, out_addr, HarqAddr);
  return desc;
endfunction

// no read burst of the job starts outside the beats that hold its transport block
function automatic void check_input_reads(input mnc_tb_job job, input mnc_tb_codec_case item);
  longint unsigned first;
  longint unsigned last;
  longint unsigned slot_base;
  int unsigned     strays;
  int unsigned     hits;
  first = in_addr_of(job.desc);
  last = first + 64'(item.get("in_bytes")) - 1;
  slot_base = InAddr + ((first - InAddr) / JobStride) * JobStride;
  strays = 0;
  hits = 0;
  foreach (u_mem.ar_log[i]) begin
    if (u_mem.ar_log[i] >= slot_base && u_mem.ar_log[i] < slot_base + JobStride) begin
      if (u_mem.ar_log[i] < (first / 16) * 16 || u_mem.ar_log[i] > last) strays++;
      else hits++;
    end
  end
  if (hits == 0 || strays != 0) begin
    sb.fail($sformatf("tag %h: %0d read bursts inside its transport block, %0d outside", job.desc.tag,
                      hits, strays));
  end
endfunction

// tests

task automatic test_codec_smoke();
  mnc_tb_job job;
  require_codec_build();
  bring_up();
  host.apb_check(RegVersion, 32'h8000_0000, 32'h8000_0000);
  push_encode(load_codec_case("bg1_z64_smoke"), 0, 16'hc500, 0, job);
  host.drain(300_000);
  if (u_mem.ar_count == 0 || u_mem.aw_count == 0) begin
    sb.fail($sformatf("encode job made %0d reads and %0d writes", u_mem.ar_count, u_mem.aw_count));
  end
  $display("codec_smoke: %0d cycles from push to record", job.record_cycle - job.push_cycle);
  finish_test();
endtask

// every directed case, queued together on two queues
task automatic test_codec_cases();
  string     names[$];
  string     only;
  mnc_tb_job jobs[$];
  require_codec_build();
  bring_up();
  read_codec_list("codec_list.txt", names);
  if ($value$plusargs("case=%s", only)) begin
    names.delete();
    names.push_back(only);
  end
  foreach (names[i]) begin
    mnc_tb_job job;
    push_encode(load_codec_case(names[i]), i, 16'(16'hc600 + i), i % 2, job);
    jobs.push_back(job);
  end
  host.drain(5_000_000);
  foreach (jobs[i]) begin
    $display("codec_cases: %s, %0d cycles from push to record, status %s", names[i],
             jobs[i].record_cycle - jobs[i].push_cycle, jobs[i].record.status.name());
    check_input_reads(jobs[i], load_codec_case(names[i]));
  end
  finish_test();
endtask

// Encode jobs with Ncb = K - 2 Zc, so that the fillers end the circular buffer and k0 of the
// case's rv lies among them. Selection must then start at position 0.
localparam int unsigned NumFillersWrap = 2;

task automatic test_codec_ncb_fillers_wrap();
  string            names[NumFillersWrap] = '{
      "bg2_z22_ncb_fillers_rv3", "bg1_z24_ncb_fillers_rv2"
  };
  mnc_tb_codec_case items[NumFillersWrap];
  mnc_tb_job        jobs[NumFillersWrap];
  require_codec_build();
  bring_up();
  foreach (names[i]) begin
    int unsigned first_filler;
    int unsigned buffer_end;
    items[i] = load_codec_case(names[i]);
    first_filler = items[i].get("kprime") - 2 * items[i].get("zc");
    buffer_end = (items[i].get("bg") == 1 ? 20 : 8) * items[i].get("zc");

    // a regenerated case that no longer meets the condition would pass without testing it
    if (items[i].get("filler") == 0 || items[i].get("ncb") != buffer_end ||
        items[i].get("k0") < first_filler) begin
      $fatal(1, "case %s does not place k0 among fillers that reach Ncb", names[i]);
    end
    push_encode(items[i], i, 16'(16'hd900 + i), 0, jobs[i]);
  end
  host.drain(200_000);

  foreach (jobs[i]) begin
    $display("codec_ncb_fillers_wrap: %s, Ncb %0d, k0 %0d, %0d cycles from push to record, status %s",
             names[i], items[i].get("ncb"), items[i].get("k0"),
             jobs[i].record_cycle - jobs[i].push_cycle, jobs[i].record.status.name());
  end
  finish_test();
endtask

// encode output mapped to LLRs (bit 0 positive) and decoded by a decode job of the same build
localparam int unsigned NumLoopback = 5;

task automatic test_codec_loopback();
  string names[NumLoopback] = '{
      "bg1_z64_smoke", "bg2_z56_c2", "bg1_z120_ncb_rv3", "bg1_z2_crc16", "bg1_z88_c2_rv0"
  };
  int unsigned spread[NumLoopback] = '{0, 6, 6, 0, 10};
  require_codec_build();
  bring_up();
  foreach (names[i]) begin
    mnc_tb_codec_case item;
    mnc_tb_job        encode_job;
    mnc_tb_job        decode_job;
    mnc_desc_t        desc;
    longint unsigned  llr_addr;
    longint unsigned  out_addr;
    int unsigned      wrong;

    item = load_codec_case(names[i]);
    push_encode(item, i, 16'(16'hc700 + i), 0, encode_job);
    host.drain(2_000_000);

    // LLRs from what the encode job wrote, not from the expected stream
    llr_addr = InAddr + 64'(NumLoopback + i) * JobStride;
    out_addr = OutAddr + 64'(NumLoopback + i) * JobStride;
    for (int unsigned b = 0; b < item.get("enc_bits"); b++) begin
      bit coded;
      int magnitude;
      coded = u_mem.read_byte(encode_job.out_base + 64'(b / 8))[b%8];
      magnitude = 20 - int'(spread[i]) + $urandom_range(2 * spread[i], 0);
      poke(llr_addr + 64'(b), clip_llr(coded ? -magnitude : magnitude));
    end
    desc = decode_of(encode_job.desc, llr_addr, out_addr, 16'(16'hc780 + i));
    host.push_job(desc, 0, 1'b1, decode_job);
    if (decode_job.model.record.status != StatusOk) begin
      sb.fail($sformatf("loopback %s: the model does not decode the encoded stream (%s)", names[i],
                        decode_job.model.record.status.name()));
    end
    host.drain(2_000_000);

    wrong = 0;
    for (int unsigned b = 0; b < item.get("out_bytes"); b++) begin
      if (u_mem.read_byte(out_addr + 64'(b)) != item.tb[b]) wrong++;
    end
    if (wrong != 0) begin
      sb.fail($sformatf("loopback %s: %0d decoded bytes differ from the transport block", names[i],
                        wrong));
    end
    $display("codec_loopback: %s, LLR magnitude 20 +- %0d, decode %s in %0d iterations, %0d bytes differ",
             names[i], spread[i], decode_job.record.status.name(), decode_job.record.total_iter,
             wrong);
  end
  finish_test();
endtask

// Cycles from enabling dispatch to the first record, which is the decode job's. With encode
// jobs, three of eight blocks each are queued behind it, so that encoding goes on for the whole
// decode, and the cycle of the last encode output write is returned.
localparam int unsigned NumMixedEncodes = 3;

task automatic decode_span(input int unsigned iterations, input bit with_encode,
                           input int unsigned slot, output longint unsigned span,
                           output longint unsigned encode_end);
  mnc_desc_t       desc;
  mnc_tb_job       job;
  longint unsigned start;
  longint unsigned memory_start;
  int unsigned     records;
  records = sb.records;
  host.set_ctrl(1'b0, 1'b0);
  desc = make_desc(ModelBg1, 384, 22 * 384, 1, 66 * 384, 2, 0, 0, iterations,
                   16'(16'hc800 + 4 * slot + with_encode));
  desc.early_term = 1'b0;
  desc = job_at(desc, slot);
  stage_input(desc, 1);
  host.push(desc);
  if (with_encode) begin
    for (int unsigned e = 0; e < NumMixedEncodes; e++) begin
      push_encode(load_codec_case("bg1_z384_c8"), slot + 1 + e, 16'(16'hc880 + 4 * slot + e), 0,
                  job);
    end
  end
  host.apb_write(RegIrqStatus, IrqDone);
  host.set_ctrl(1'b1, 1'b0);
  start = cycle;
  memory_start = u_mem.cycle;
  while (irq !== 1'b1 && cycle - start < 4_000_000) @(negedge clk);
  span = cycle - start;
  if (sb.records != records) sb.fail("a record was read before the decode job's");
  host.drain(8_000_000);
  if (sb.posted[records].desc.op != OpDecode) sb.fail("the decode job did not post first");
  encode_end = 0;
  foreach (u_mem.write_log[i]) begin
    if (u_mem.write_log[i].addr >= OutAddr + 64'(slot + 1) * JobStride &&
        u_mem.write_log[i].addr < OutAddr + 64'(slot + 1 + NumMixedEncodes) * JobStride &&
        u_mem.write_log[i].aw_cycle > memory_start + encode_end) begin
      encode_end = u_mem.write_log[i].aw_cycle - memory_start;
    end
  end
  host.apb_write(RegIrqStatus, IrqDone);
endtask

// the decoder's cycles per iteration with encode jobs running beside it
task automatic test_codec_mixed();
  int unsigned     iterations[2] = '{4, 36};
  longint unsigned alone[2];
  longint unsigned mixed[2];
  longint unsigned encode_end;
  longint unsigned unused;
  real             per_alone;
  real             per_mixed;
  require_codec_build();
  bring_up(1'b0);
  u_mem.set_backpressure(100, 100);
  u_mem.set_fixed_latency(20);
  host.apb_write(RegIrqEnable, IrqDone);
  for (int unsigned run = 0; run < 2; run++) begin
    decode_span(iterations[run], 1'b0, 8 * run, alone[run], unused);
    decode_span(iterations[run], 1'b1, 8 * run + 2, mixed[run], encode_end);
    $display("codec_mixed: %0d iterations, decode alone %0d cycles, with encode jobs %0d cycles, last encode write at %0d",
             iterations[run], alone[run], mixed[run], encode_end);
    if (encode_end < mixed[run])
      sb.fail($sformatf("the encode jobs wrote their last output at %0d, before the decode ended at %0d",
                        encode_end, mixed[run]));
  end
  per_alone = real'(alone[1] - alone[0]) / real'(iterations[1] - iterations[0]);
  per_mixed = real'(mixed[1] - mixed[0]) / real'(iterations[1] - iterations[0]);
  $display("codec_mixed: BG1 Zc 384, %0.2f cycles per iteration alone, %0.2f with encode jobs",
           per_alone, per_mixed);
  // A lower figure with encode jobs is accepted, because the encoder's schedule reads also keep
  // the schedule scrubber out, whose reads cost the decoder a few cycles in the run alone.
  if (per_mixed > per_alone + 1.0) begin
    sb.fail($sformatf("cycles per iteration %0.2f with encode jobs, %0.2f alone", per_mixed,
                      per_alone));
  end
  finish_test();
endtask

// encode descriptors that break a rule, each INVALID with no memory access
localparam int unsigned NumEncodeRules = 8;

function automatic mnc_desc_t break_encode_rule(input mnc_desc_t base, input int unsigned rule);
  mnc_desc_t bad;
  bad = base;
  case (rule)
    0: bad.harq_combine = 1'b1;
    1: bad.harq_store = 1'b1;
    2: begin
      bad.crc16 = 1'b1;
      bad.num_cb = 8'd2;
      bad.e1_first = 8'd2;
    end
    3: begin
      bad.kprime = KWidth'(int'(bad.kprime) - 4);
      bad.filler = KWidth'(int'(bad.filler) + 4);
    end
    4: begin
      bad.kprime = KWidth'(24);
      bad.filler = KWidth'(bg_k(bad.bg, int'(bad.zc)) - 24);
    end
    5: begin
      bad.num_cb = 8'd2;
      bad.e1_first = 8'd2;
      bad.kprime = KWidth'(32);
      bad.filler = KWidth'(bg_k(bad.bg, int'(bad.zc)) - 32);
    end
    6: begin
      bad.num_cb = 8'd3;
      bad.e1_first = 8'd3;
      bad.kprime = KWidth'(int'(bad.kprime) - 3);
      bad.filler = KWidth'(int'(bad.filler) + 3);
    end
    // Ncb of fillers only, with CRC16 (A = 16). It is the last refused descriptor, so the valid
    // encode jobs below show that the rate matcher still runs after it.
    default: begin
      bad = break_rule(base, NumRules - 1);
      bad.crc16 = 1'b1;
    end
  endcase
  return bad;
endfunction

task automatic test_codec_invalid();
  mnc_desc_t        base;
  mnc_desc_t        desc[$];
  mnc_tb_codec_case item;
  mnc_tb_job        job;
  int unsigned      reads;
  int unsigned      writes;
  require_codec_build();
  bring_up();

  // the common rules, except those an encode job ignores (OP is encode already, MAX_ITER and
  // HARQ_ADDR are not checked), and then the encode rules
  base = job_at(small_bg2(16'hc900), 0);
  base.op = OpEncode;
  for (int unsigned rule = 0; rule < NumRules; rule++) begin
    if (rule inside {3, 16, 19}) continue;
    desc.push_back(break_rule(base, rule));
  end
  for (int unsigned rule = 0; rule < NumEncodeRules; rule++) begin
    desc.push_back(break_encode_rule(base, rule));
  end
  foreach (desc[i]) begin
    desc[i].tag = 16'(16'hc900 + i);
    reads = u_mem.ar_count;
    writes = u_mem.aw_count;
    host.push_job(desc[i], i % NumQueues, 1'b0, job);
    expect_refused(job);
    host.drain(50_000);
    if (u_mem.ar_count != reads || u_mem.aw_count != writes) begin
      sb.fail($sformatf(
              "invalid encode descriptor %0d made %0d reads and %0d writes",
              i,
              u_mem.ar_count - reads,
              u_mem.aw_count - writes
              ));
    end
  end

  // fields an encode job ignores do not make it invalid
  item = load_codec_case("bg2_z36_rv3");
  base = place_encode(item, 1, 16'hc9f0);
  base.max_iter = 6'd0;
  base.harq_addr_lo = 32'h0000_0004;
  base.early_term = 1'b0;
  base.dual_allowed = 1'b1;
  host.push_encode_job(base, 0, item.stream, job);
  host.drain(300_000);

  // a valid encode job still runs afterwards
  push_encode(load_codec_case("bg1_z52_fillers"), 2, 16'hc9ff, 1, job);
  host.drain(300_000);
  finish_test();
endtask

// decode-only build: an encode descriptor completes INVALID without memory access
task automatic test_encode_invalid_decode_only();
  mnc_desc_t   desc;
  int unsigned reads;
  int unsigned writes;
  string       names[2] = '{"bg1_z64_smoke", "bg1_z44_c3"};
  if (Cfg.HasEncoder) $fatal(1, "test %s needs the decode-only build", test_name);
  bring_up();
  host.apb_check(RegVersion, 32'h0, 32'h8000_0000);
  foreach (names[i]) begin
    desc = place_encode(load_codec_case(names[i]), i, 16'(16'hca00 + i));
    reads = u_mem.ar_count;
    writes = u_mem.aw_count;
    host.push(desc, i, 1'b0);
    host.drain(50_000);
    if (u_mem.ar_count != reads || u_mem.aw_count != writes) begin
      sb.fail($sformatf("encode descriptor %s made %0d reads and %0d writes", names[i],
                        u_mem.ar_count - reads, u_mem.aw_count - writes));
    end
  end
  run_job(small_bg2(16'hcaff), 2, 0);
  host.drain(300_000);
  finish_test();
endtask

// streams that reach the systematic bits, which every decodable directed case does
localparam int unsigned NumDecodable = 8;

// LLR +20 for bit 0 and -20 for bit 1
function automatic void stage_stream_llrs(input mnc_tb_codec_case item,
                                          input longint unsigned llr_addr);
  for (int unsigned b = 0; b < item.get("enc_bits"); b++) begin
    poke(llr_addr + 64'(b), item.stream[b/8][b%8] ? 8'hec : 8'h14);
  end
endfunction

// the expected streams of the decodable directed cases, mapped to LLRs and decoded: each must
// give its transport block, which checks the case generator against the decoder and the model
task automatic test_codec_stream_decode();
  string     names[NumDecodable] = '{
      "bg1_z64_smoke", "bg1_z2_crc16", "bg1_z384_qm8", "bg2_z36_rv3", "bg1_z120_ncb_rv3",
      "bg2_z56_c2", "bg2_z104_ncb_rv3", "bg1_z88_c2_rv0"
  };
  mnc_tb_job jobs[NumDecodable];
  bring_up();
  foreach (names[i]) begin
    mnc_tb_codec_case item;
    mnc_desc_t        desc;
    longint unsigned  llr_addr;
    item = load_codec_case(names[i]);
    llr_addr = InAddr + 64'(i) * JobStride;
    stage_stream_llrs(item, llr_addr);
    desc = decode_of(item.desc(llr_addr, OutAddr, 16'h0), llr_addr, OutAddr + 64'(i) * JobStride,
                     16'(16'hcf00 + i));
    host.push_job(desc, i % 2, 1'b1, jobs[i]);
    if (jobs[i].model.record.status != StatusOk) begin
      sb.fail($sformatf("%s: the model does not decode the expected stream (%s)", names[i],
                        jobs[i].model.record.status.name()));
    end
  end
  host.drain(10_000_000);
  foreach (jobs[i]) begin
    mnc_tb_codec_case item;
    int unsigned      wrong;
    item = load_codec_case(names[i]);
    wrong = 0;
    for (int unsigned b = 0; b < item.get("out_bytes"); b++) begin
      if (u_mem.read_byte(OutAddr + 64'(i) * JobStride + 64'(b)) != item.tb[b]) wrong++;
    end
    if (wrong != 0) begin
      sb.fail($sformatf("%s: %0d decoded bytes differ from the transport block", names[i], wrong));
    end
    $display("codec_stream_decode: %s, %s in %0d iterations, %0d bytes differ", names[i],
             jobs[i].record.status.name(), jobs[i].record.total_iter, wrong);
  end
  finish_test();
endtask

// An rv1 stream of BG2 that holds extension parity bits only leaves every core column at zero,
// so the core checks hold at once and the all-zero block passes its CRC. The received parity
// bits contradict that word, so the job must not end OK.
task automatic test_decode_parity_only();
  mnc_tb_codec_case item;
  mnc_tb_job        job;
  mnc_desc_t        desc;
  bring_up();
  item = load_codec_case("bg2_z40_qm1");
  stage_stream_llrs(item, InAddr);
  desc = decode_of(item.desc(InAddr, OutAddr, 16'h0), InAddr, OutAddr, 16'hcf80);
  host.push_job(desc, 0, 1'b1, job);
  job.status = StatusFail;
  job.check_fields = 1'b0;
  sb.release_data(job);
  host.drain(300_000);
  $display("decode_parity_only: %s", record_text(job.record));
  finish_test();
endtask

// SLVERR on encode output writes and on the transport block read
task automatic test_codec_slverr();
  mnc_tb_codec_case item;
  mnc_tb_job        job;
  logic [31:0]      status;
  require_codec_build();
  bring_up();

  // twice on one burst: the DMA gives up and the job faults with its record written
  item = load_codec_case("bg1_z44_c3");
  u_mem.inject_error(OutAddr + 256, OutAddr + 271, 2, 1'b0, 1'b1, AxiRespSlvErr);
  push_encode(item, 0, 16'hcb00, 0, job);
  job.status = StatusFault;
  job.check_fields = 1'b0;
  sb.release_data(job);
  host.drain(500_000);
  if (u_mem.errors_pending() != 0) sb.fail("an injected output SLVERR was never taken");
  if (job.seen == 0) begin
    sb.fail("no record after two SLVERRs on one output burst");
  end else begin
    $display("codec_slverr: %s", record_text(job.record));
    if (job.record.retries != 0) begin
      sb.fail($sformatf("FAULT record with retries %0d, expected 0", job.record.retries));
    end
  end

  // once: the DMA sends the burst again and no stage sees it
  u_mem.inject_error(OutAddr + JobStride + 128, OutAddr + JobStride + 143, 1, 1'b0, 1'b1,
                     AxiRespSlvErr);
  push_encode(load_codec_case("bg2_z56_c2"), 1, 16'hcb01, 0, job);
  host.drain(500_000);
  if (u_mem.errors_pending() != 0) sb.fail("an injected output SLVERR was never taken");

  // once on the transport block read
  item = load_codec_case("bg1_z52_fillers");
  u_mem.inject_error(InAddr + 2 * JobStride, InAddr + 2 * JobStride + 15, 1, 1'b1, 1'b0,
                     AxiRespSlvErr);
  push_encode(item, 2, 16'hcb02, 0, job);
  host.drain(500_000);
  if (u_mem.errors_pending() != 0) sb.fail("an injected input SLVERR was never taken");

  // twice on one input burst: the read ends with err and the CRC attach stage faults the job
  item = load_codec_case("bg2_z40_qm1");
  u_mem.inject_error(InAddr + 6 * JobStride, InAddr + 6 * JobStride + 15, 2, 1'b1, 1'b0,
                     AxiRespSlvErr);
  push_encode(item, 6, 16'hcb06, 0, job);
  job.status = StatusFault;
  job.check_fields = 1'b0;
  sb.release_data(job);
  host.drain(500_000);
  if (u_mem.errors_pending() != 0) sb.fail("an injected input SLVERR was never taken");
  if (job.seen != 0 && (job.record.first_fail_cb != 0 || job.record.retries != 0)) begin
    sb.fail($sformatf("FAULT record with first_fail_cb %0d and retries %0d, expected 0 and 0",
                      job.record.first_fail_cb, job.record.retries));
  end

  // two on the first write of the job: the job faults at once and halts
  u_mem.inject_error(OutAddr + 3 * JobStride, OutAddr + 3 * JobStride + 15, 2, 1'b0, 1'b1,
                     AxiRespSlvErr);
  push_encode(load_codec_case("bg2_z36_rv3"), 3, 16'hcb03, 0, job);
  job.status = StatusFault;
  job.check_fields = 1'b0;
  sb.release_data(job);
  host.drain(500_000);
  if (job.seen != 0) begin
    $display("codec_slverr: %s", record_text(job.record));
    if (job.record.first_fail_cb != 0 || job.record.retries != 8'd0) begin
      sb.fail($sformatf("FAULT record with first_fail_cb %0d and retries %0d, expected 0 and 0",
                        job.record.first_fail_cb, job.record.retries));
    end
  end
  if (u_mem.reads_in_flight != 0 || u_mem.writes_in_flight != 0) begin
    sb.fail($sformatf("FAULT record posted with %0d reads and %0d writes outstanding",
                      u_mem.reads_in_flight, u_mem.writes_in_flight));
  end
  u_mem.clear_errors();
  host.apb_read(RegStatus, status);
  if ((status & StatusHalted) == 0) sb.fail($sformatf("STATUS 0x%08h not halted after a fault", status));

  // while halted a fenced encode job is aborted at dispatch without memory access
  begin
    mnc_desc_t   desc;
    int unsigned reads;
    int unsigned writes;
    item = load_codec_case("bg1_z2_crc16");
    desc = place_encode(item, 5, 16'hcb05);
    desc.fence = 1'b1;
    reads = u_mem.ar_count;
    writes = u_mem.aw_count;
    host.push_encode_job(desc, 0, item.stream, job);
    job.status = StatusAborted;
    job.check_fields = 1'b0;
    sb.release_data(job);
    host.drain(100_000);
    if (u_mem.ar_count != reads || u_mem.aw_count != writes) begin
      sb.fail($sformatf("aborted encode job made %0d reads and %0d writes", u_mem.ar_count - reads,
                        u_mem.aw_count - writes));
    end
  end
  host.apb_write(RegHaltClear, 32'h1);
  host.apb_write(RegIrqStatus, IrqFault);

  push_encode(load_codec_case("bg1_z24_crc16"), 4, 16'hcb04, 0, job);
  host.drain(500_000);
  finish_test();
endtask

// reset while encode jobs move data, an access in the cycle reset ends, then an encode job
task automatic test_codec_reset();
  mnc_tb_job   job;
  int unsigned beats;
  logic [31:0] value;
  bit          error;
  require_codec_build();
  bring_up();
  beats = u_mem.w_beats;
  push_encode(load_codec_case("bg1_z384_c8"), 0, 16'hcd80, 0, job);
  push_encode(load_codec_case("bg1_z44_c3"), 1, 16'hcd81, 1, job);
  while (u_mem.w_beats < beats + 8) host.idle(1);
  if (u_mem.idle()) sb.fail("no AXI traffic in flight when reset was asserted");
  rst_n = 1'b0;
  apb_if.req = '0;
  host.idle(5);
  foreach (sb.jobs[i]) sb.release_data(sb.jobs[i]);
  sb.reset();
  host.ring_tail = 0;

  @(negedge clk);
  rst_n = 1'b1;
  host.access(1'b0, RegId, 32'h0, 4'h0, value, error);
  if (error || value != IdValue) sb.fail($sformatf("first access after reset read 0x%08h", value));
  host.apb_check(RegRingHead, 32'h0);
  host.apb_check(RegQueueSeq, 32'h0);
  host.apb_check(RegCtrl, 32'h0);
  host.apb_check(RegSchedLoad, 32'h0, SchedReady);
  host.idle(200);

  load_schedule();
  host.program_config();
  host.set_ctrl(1'b1, 1'b1);
  push_encode(load_codec_case("bg2_z56_c2"), 2, 16'hcd82, 0, job);
  host.drain(500_000);
  finish_test();
endtask

// a stage without progress trips its watchdog, the encode job faults within its bound
task automatic test_codec_watchdog();
  localparam int unsigned Limit = 400;
  localparam int unsigned Retries = 1;
  mnc_tb_job       job;
  logic [31:0]     count;
  logic [31:0]     entry;
  longint unsigned bound;
  int unsigned     trips;
  require_codec_build();
  bring_up();
  host.apb_write(RegWdogLimit, 32'(Limit));
  host.apb_write(RegRetryLimit, 32'(Retries));
  host.apb_write(RegLogCount, 32'h0);
  sb.wdog_limit  = Limit;
  sb.retry_limit = Retries;
  u_mem.set_fixed_latency(3000);
  push_encode(load_codec_case("bg1_z44_c3"), 0, 16'hcd90, 0, job);
  job.status = StatusFault;
  job.check_fields = 1'b0;
  sb.release_data(job);
  host.drain(200_000);

  // the encode bound and the abort bound of the job control chapter, with slack for dispatch and
  // polling
  bound = 64'(6 * 3 + 3 * Retries + 1) * 64'(Limit + 1) + 64'(8 + Limit) + 200;
  if (job.seen != 0 && job.record_cycle - job.push_cycle > bound) begin
    sb.fail($sformatf("FAULT record %0d cycles after the push, bound %0d",
                      job.record_cycle - job.push_cycle, bound));
  end
  host.apb_read(RegLogCount, count);
  trips = 0;
  for (int unsigned i = 0; i < count[15:0] && i < Cfg.FaultLogDepth; i++) begin
    host.apb_read(RegLogEntry + 12'(4 * i), entry);
    $display("fault log %0d: kind %0d unit %0d cb %0d tag %h", i, entry[3:0], entry[7:4],
             entry[15:8], entry[31:16]);
    if (entry[3:0] == FaultWatchdog && entry[31:16] == 16'hcd90 &&
        entry[7:4] inside {UnitCrc, UnitEnc, UnitRatmatch}) begin
      trips++;
    end
  end

  // one stall counts one trip per WDOG_LIMIT, and the trip that passes RETRY_LIMIT faults
  if (trips != Retries + 1 || (job.seen != 0 && job.record.retries != 8'(Retries + 1))) begin
    sb.fail($sformatf("%0d WATCHDOG entries of encode stages and RETRIES %0d, expected %0d of each",
                      trips, job.record.retries, Retries + 1));
  end
  $display("codec_watchdog: %s, %0d cycles from push to record, bound %0d",
           record_text(job.record), job.record_cycle - job.push_cycle, bound);

  // normal latency and limits, the next encode job runs
  u_mem.set_latency(1, 128);
  host.apb_write(RegWdogLimit, 32'h0010_0000);
  host.apb_write(RegRetryLimit, 32'd2);
  sb.wdog_limit  = 32'h0010_0000;
  sb.retry_limit = 2;
  host.apb_write(RegHaltClear, 32'h1);
  push_encode(load_codec_case("bg2_z56_c2"), 1, 16'hcd91, 0, job);
  host.drain(300_000);
  finish_test();
endtask

// an encode job with FENCE behind a decode job reads only after every write of the decode job
// has its response
task automatic test_codec_fence();
  mnc_desc_t        desc;
  mnc_tb_codec_case item;
  mnc_tb_job        job;
  longint unsigned  last_response;
  longint unsigned  first_read;
  require_codec_build();
  bring_up();
  u_mem.set_write_response_delay(400);
  host.set_ctrl(1'b0, 1'b1);
  desc = make_desc(ModelBg1, 44, 22 * 44 - 16, 2, 2 * 22 * 44 + 6, 2, 0, 0, 8, 16'hcda0);
  run_job(desc, 0, 0);
  item = load_codec_case("bg1_z64_smoke");
  desc = place_encode(item, 1, 16'hcda1);
  desc.fence = 1'b1;
  host.push_encode_job(desc, 0, item.stream, job);
  host.set_ctrl(1'b1, 1'b1);
  host.drain(1_000_000);
  last_response = u_mem.last_response_in(OutAddr, OutAddr + JobStride - 1);
  first_read = u_mem.first_read_in(InAddr + JobStride, InAddr + 2 * JobStride - 1);
  $display("codec_fence: last decode write response at %0d, first encode read at %0d",
           last_response, first_read);
  if (first_read == 0 || last_response == 0 || first_read <= last_response) begin
    sb.fail($sformatf("fenced encode job read at %0d, the decode job's last write response at %0d",
                      first_read, last_response));
  end
  finish_test();
endtask

// random encode and decode jobs on random queues
task automatic test_codec_random();
  string names[$];
  int unsigned count;
  require_codec_build();
  bring_up($urandom_range(1, 0));
  read_codec_list("random_list.txt", names);
  count = 14;
  void'($value$plusargs("jobs=%d", count));
  for (int unsigned j = 0; j < count; j++) begin
    int unsigned queue;
    queue = $urandom_range(NumQueues - 1, 0);
    if ($urandom_range(2, 0) == 0) begin
      mnc_desc_t desc;
      int unsigned kinds[3] = '{0, 1, 3};
      desc = upset_job(kinds[$urandom_range(2, 0)], 16'(16'hcc00 + j));
      run_job(desc, j, $urandom_range(1, 0), queue);
    end else begin
      mnc_tb_job job;
      push_encode(load_codec_case(names[$urandom_range(names.size() - 1, 0)]), j,
                  16'(16'hcc00 + j), queue, job);
    end
  end
  host.drain(5_000_000);
  finish_test();
endtask

`ifdef MNC_TB_CODEC
// single upsets in the encode path's RAMs, one in each encode job
localparam int unsigned NumUpsetCases = 4;

task automatic test_codec_upset();
  string            names[NumUpsetCases] = '{
      "bg1_z64_smoke", "bg1_z44_c3", "bg2_z104_ncb_rv3", "bg1_z384_qm8"
  };
  mnc_tb_codec_case items[NumUpsetCases];
  longint unsigned  duration[NumUpsetCases];
  int unsigned      upsets;
  int unsigned      tally[upset_outcome_e];
  string            misses[$];
  bit               used[longint unsigned];
  upset_counts_t    counts;

  require_codec_build();
  upsets = 40;
  void'($value$plusargs("upsets=%d", upsets));
  init_upset_places();
  tally[UpsetCorrect] = 0;
  tally[UpsetFlagged] = 0;
  tally[UpsetMiss] = 0;
  tally[UpsetHang] = 0;
  seu_bring_up(8192);

  // each case once without an upset
  foreach (names[k]) begin
    mnc_tb_job job;
    items[k] = load_codec_case(names[k]);
    push_encode(items[k], k, 16'(16'hcd00 + k), 0, job);
    host.drain(1_000_000);
    duration[k] = job.record_cycle - job.push_cycle;
    $display("codec_upset: %s takes %0d cycles without an upset", names[k], duration[k]);
  end
  check_memory();
  read_upset_counts(counts);
  if (counts.ecc_corrected + counts.ecc_uncorrectable + counts.tmr_mismatch != 0)
    sb.fail("error counters moved without an upset");

  $assertoff(0, u_dut);
  for (int unsigned n = 0; n < upsets; n++) begin
    int unsigned     k;
    int unsigned     words;
    int unsigned     width;
    mnc_desc_t       desc;
    upset_t          upset;
    upset_outcome_e  outcome;
    mnc_record_t     rec;
    bit              got;
    bit              lost;
    bit              injected;
    int unsigned     wrong;
    longint unsigned push_cycle;
    longint unsigned offset;
    longint unsigned base;
    string           detail;

    k = n % NumUpsetCases;
    upset.place = 0;
    upset.index = RamEncBuffer + $urandom_range(RamLast - RamEncBuffer, 0);
    ram_size(upset.index, words, width);
    upset.word = $urandom_range(words - 1, 0);
    upset.bit_index = $urandom_range(width - 1, 0);
    upset.copy = 0;
    upset.held = 1'b1;
    upset.known = 1'b1;
    foreach (upset_places[p]) begin
      if (upset_places[p].kind == PlaceRam && upset.index >= upset_places[p].first &&
          upset.index < upset_places[p].first + upset_places[p].count) begin
        upset.place = p;
      end
    end

    desc = place_encode(items[k], NumUpsetCases + n, 16'(16'hce00 + n));
    base = mnc_model_job::addr_of(desc.out_addr_hi, desc.out_addr_lo);
    for (int unsigned b = 0; b < items[k].stream.size(); b++) used[base+64'(b)] = 1'b1;
    offset = 64'($urandom_range(int'(duration[k] * 9 / 10), 0));
    host.stage_desc(desc);
    host.apb_write(RegDescPush, 32'h0);
    push_cycle = cycle;
    injected = 1'b0;
    fork
      begin
        repeat (int'(offset)) @(negedge clk);
        inject_now(upset);
        injected = 1'b1;
      end
    join_none

    got = 1'b0;
    lost = 1'b0;
    while (!got && cycle - push_cycle < 400_000) begin
      host.idle(32);
      take_record(got, lost, rec);
    end
    wait (injected);
    read_upset_counts(counts);

    wrong = 0;
    foreach (items[k].stream[b]) begin
      if (u_mem.read_byte(base + 64'(b)) != items[k].stream[b] ||
          !u_mem.written.exists(base + 64'(b))) wrong++;
    end
    detail = got ? $sformatf("%s, %0d output bytes wrong", record_text(rec), wrong) : "no record";
    if (!got) outcome = UpsetHang;
    else if (lost) outcome = UpsetFlagged;
    else if (rec.status == StatusFault && rec.tag == desc.tag) outcome = UpsetFlagged;
    else if (rec.status == StatusOk && rec.tag == desc.tag && wrong == 0) outcome = UpsetCorrect;
    else outcome = UpsetMiss;
    tally[outcome]++;
    $display("codec_upset %0d: %s, %s %0d cycles after the push: %s, %s", n, upset_text(upset),
             names[k], upset.cycle - push_cycle, outcome.name(), detail);
    if (outcome inside {UpsetMiss, UpsetHang}) begin
      misses.push_back($sformatf("%s in %s: %s", upset_text(upset), names[k], detail));
      if (!got) seu_bring_up(8192);
    end
    if (got && rec.status == StatusFault) host.apb_write(RegHaltClear, 32'h1);
  end
  $asserton(0, u_dut);

  foreach (u_mem.written[addr]) begin
    if (addr >= OutAddr + 64'(NumUpsetCases) * JobStride && !used.exists(addr)) begin
      sb.fail($sformatf("write to 0x%010h outside every encode output", addr));
      break;
    end
  end
  $display("codec_upset: %0d upsets, %0d correct, %0d flagged, %0d missed, %0d hung", upsets,
           tally[UpsetCorrect], tally[UpsetFlagged], tally[UpsetMiss], tally[UpsetHang]);
  foreach (misses[i]) $display("codec_upset: miss %s", misses[i]);
  if (misses.size() != 0) sb.fail($sformatf("%0d upsets were missed or hung", misses.size()));
endtask
`else
task automatic test_codec_upset();
  require_codec_build();
endtask
`endif

// the input and output ranges of a job slot
function automatic longint unsigned slot_in(input int unsigned slot);
  return InAddr + 64'(slot) * JobStride;
endfunction

function automatic longint unsigned slot_out(input int unsigned slot);
  return OutAddr + 64'(slot) * JobStride;
endfunction

// Encode jobs one after another on one queue, the base graph alternating and Zc and Qm changing
// from job to job. The sequencer takes one encode job at a time, so no read of a job may start
// before the last output write of the previous job has its response.
localparam int unsigned NumBackToBack = 10;

task automatic test_codec_back_to_back();
  string            pool[$];
  string            bg_names[2][$];
  string            chosen[$];
  mnc_tb_codec_case items[$];
  mnc_tb_job        jobs[$];
  int unsigned      last_zc;
  int unsigned      last_qm;
  require_codec_build();
  bring_up();
  read_codec_list("codec_list.txt", pool);
  begin
    string randoms[$];
    read_codec_list("random_list.txt", randoms);
    foreach (randoms[i]) pool.push_back(randoms[i]);
  end
  foreach (pool[i]) begin
    mnc_tb_codec_case item;
    item = load_codec_case(pool[i]);
    bg_names[item.get("bg")-1].push_back(pool[i]);
  end

  // random picks, each of the other base graph and with a new Zc and Qm
  last_zc = 0;
  last_qm = 0;
  for (int unsigned j = 0; j < NumBackToBack; j++) begin
    int unsigned      bg;
    int unsigned      tries;
    mnc_tb_codec_case item;
    bg = j % 2;
    tries = 0;
    do begin
      item = load_codec_case(bg_names[bg][$urandom_range(bg_names[bg].size() - 1, 0)]);
      tries++;
    end while ((item.get("zc") == last_zc || item.get("qm") == last_qm) && tries < 100);
    if (tries >= 100) $fatal(1, "no case of base graph %0d with a new Zc and Qm", bg + 1);
    last_zc = item.get("zc");
    last_qm = item.get("qm");
    chosen.push_back(item.name);
    items.push_back(item);
  end

  // queued while dispatch is off, so the jobs follow each other without a gap
  host.set_ctrl(1'b0, 1'b1);
  foreach (items[j]) begin
    mnc_tb_job job;
    push_encode(items[j], j, 16'(16'hd200 + j), 0, job);
    jobs.push_back(job);
  end
  host.set_ctrl(1'b1, 1'b1);
  host.drain(5_000_000);

  foreach (jobs[j]) begin
    longint unsigned first_read;
    longint unsigned last_response;
    first_read = u_mem.first_read_in(slot_in(j), slot_in(j) + JobStride - 1);
    last_response = j == 0 ? 0 : u_mem.last_response_in(slot_out(j - 1), slot_out(j) - 1);
    $display("codec_back_to_back: %s (BG%0d Zc %0d Qm %0d), first read at %0d, previous job's last write response at %0d",
             chosen[j], items[j].get("bg"), items[j].get("zc"), items[j].get("qm"), first_read,
             last_response);
    if (first_read == 0 || first_read <= last_response) begin
      sb.fail($sformatf("%s read its transport block at %0d, the previous encode job's last write response was at %0d",
                        chosen[j], first_read, last_response));
    end
    if (j > 0 && jobs[j].record_cycle < jobs[j-1].record_cycle) begin
      sb.fail($sformatf("%s posted before the job pushed ahead of it", chosen[j]));
    end
  end
  finish_test();
endtask

// Encode and decode jobs on queues of different priority. Queued while dispatch is off, they must
// post by queue, queue 0 first. Then decode jobs of queue 0 are pushed while a long encode job
// runs: the first runs beside the encode job in the other job context, and a later one overtakes
// an encode job of queue 3 that was pushed before it.
task automatic test_codec_priority();
  mnc_tb_job       job;
  mnc_tb_job       encode_long;
  mnc_tb_job       decode_beside;
  mnc_tb_job       encode_late;
  mnc_tb_job       decode_late;
  mnc_desc_t       desc;
  string           encode_names[3] = '{"bg2_z36_rv3", "bg1_z52_fillers", "random_03"};
  longint unsigned start;
  int unsigned     first_posted;
  require_codec_build();
  bring_up();

  // strict priority from a full set of queues
  host.set_ctrl(1'b0, 1'b1);
  foreach (encode_names[i]) begin
    push_encode(load_codec_case(encode_names[i]), i, 16'(16'hd300 + i), 3, job);
  end
  run_job(small_bg2(16'hd310), 3, 0, 1);
  push_encode(load_codec_case("bg2_z40_qm1"), 4, 16'hd320, 2, job);
  for (int unsigned j = 0; j < 2; j++) run_job(upset_job(j, 16'(16'hd330 + j)), 5 + j, 0, 0);
  host.set_ctrl(1'b1, 1'b1);
  host.drain(2_000_000);
  foreach (sb.posted[i]) begin
    $display("codec_priority: posted %0d, queue %0d, tag %h, op %0d", i, sb.posted[i].queue,
             sb.posted[i].desc.tag, sb.posted[i].desc.op);
    if (i > 0 && sb.posted[i].queue < sb.posted[i-1].queue) begin
      sb.fail($sformatf("queue %0d job (tag %h) posted after a queue %0d job",
                        sb.posted[i].queue, sb.posted[i].desc.tag, sb.posted[i-1].queue));
    end
  end

  // decode jobs of queue 0 beside and ahead of encode jobs of queue 3
  first_posted = sb.posted.size();
  push_encode(load_codec_case("bg1_z384_c8"), 8, 16'hd340, 3, encode_long);
  start = cycle;
  while (u_mem.first_read_in(slot_in(8), slot_in(9) - 1) == 0 && cycle - start < 100_000)
    host.idle(4);
  desc = job_at(upset_job(3, 16'hd341), 9);
  stage_input(desc, 1);
  host.push_job(desc, 0, 1'b1, decode_beside);
  start = cycle;
  while (u_mem.first_read_in(slot_in(9), slot_in(10) - 1) == 0 && cycle - start < 100_000)
    host.idle(4);
  push_encode(load_codec_case("bg2_z56_c2"), 10, 16'hd342, 3, encode_late);
  desc = job_at(small_bg2(16'hd343), 11);
  stage_input(desc, 0);
  host.push_job(desc, 0, 1'b1, decode_late);
  host.drain(2_000_000);

  begin
    longint unsigned encode_end;
    longint unsigned decode_start;
    encode_end = u_mem.last_response_in(slot_out(8), slot_out(9) - 1);
    decode_start = u_mem.first_read_in(slot_in(9), slot_in(10) - 1);
    $display("codec_priority: decode job read from %0d, the encode job's last write response at %0d",
             decode_start, encode_end);
    if (decode_start == 0 || decode_start >= encode_end) begin
      sb.fail("the decode job of queue 0 did not run beside the encode job");
    end
  end
  if (sb.posted.size() != first_posted + 4) begin
    sb.fail($sformatf("%0d records of the second part, expected 4", sb.posted.size() - first_posted));
  end else begin
    $display("codec_priority: second part posted %h %h %h %h", sb.posted[first_posted].desc.tag,
             sb.posted[first_posted+1].desc.tag, sb.posted[first_posted+2].desc.tag,
             sb.posted[first_posted+3].desc.tag);
    if (sb.posted[first_posted] != encode_long || sb.posted[first_posted+1] != decode_beside ||
        sb.posted[first_posted+2] != decode_late || sb.posted[first_posted+3] != encode_late) begin
      sb.fail("second part not posted as encode, decode, decode of queue 0, encode of queue 3");
    end
  end
  finish_test();
endtask

// An encode job of eight blocks at Zc 384 faults in the middle, by two SLVERRs on one burst of
// a block's transport block read or of its output. Its stages are aborted while the other
// blocks are in flight. A fenced encode job behind it is aborted without a memory access, a
// decode job without fence beside it must finish correctly, and the next encode job of the same
// case must be exact.
localparam int unsigned NumAbortRounds = 3;
localparam int unsigned AbortCbBytes = 8424 / 8;

task automatic test_codec_abort();
  mnc_tb_codec_case item;
  require_codec_build();
  bring_up();
  host.apb_write(RegLogCount, 32'h0);
  item = load_codec_case("bg1_z384_c8");
  for (int unsigned round = 0; round < NumAbortRounds; round++) begin
    mnc_tb_job       faulted;
    mnc_tb_job       fenced;
    mnc_tb_job       beside;
    mnc_tb_job       clean;
    mnc_desc_t       desc;
    int unsigned     block;
    bit              on_read;
    int unsigned     slot;
    longint unsigned target;
    int unsigned     reads;
    int unsigned     writes;
    logic [31:0]     status;

    slot = 4 * round;
    block = $urandom_range(6, 1);
    on_read = round != 1;
    target = on_read ? slot_in(slot) + 64'(block * AbortCbBytes + 32) :
        slot_out(slot) + 64'(block * 480 / 8 + 16);
    u_mem.inject_error(target, target, 2, on_read, !on_read, AxiRespSlvErr);

    push_encode(item, slot, 16'(16'hd400 + 16 * round), 0, faulted);
    faulted.status = StatusFault;
    faulted.check_fields = 1'b0;
    sb.release_data(faulted);
    if (round == 2) begin
      // a decode job without fence in the other job context continues
      desc = job_at(upset_job(1, 16'(16'hd402 + 16 * round)), slot + 2);
      stage_input(desc, 1);
      host.push_job(desc, 1, 1'b1, beside);
    end else begin
      desc = place_encode(load_codec_case("bg2_z36_rv3"), slot + 1, 16'(16'hd401 + 16 * round));
      desc.fence = 1'b1;
      host.push_encode_job(desc, 1, load_codec_case("bg2_z36_rv3").stream, fenced);
      fenced.status = StatusAborted;
      fenced.check_fields = 1'b0;
      sb.release_data(fenced);
    end
    host.drain(1_000_000);
    if (u_mem.errors_pending() != 0) sb.fail("an injected SLVERR was never taken");
    if (faulted.seen == 0) begin
      sb.fail("no record of the faulted encode job");
    end else begin
      $display("codec_abort: round %0d, two SLVERRs on the %s of block %0d: %s", round,
               on_read ? "transport block read" : "output", block, record_text(faulted.record));
      if (faulted.record.retries != 0 || faulted.record.harq_incomplete != CbNone ||
          faulted.record.total_iter != 0 || faulted.record.first_fail_cb != 8'(block)) begin
        sb.fail($sformatf("FAULT record with retries %0d, first_fail_cb %0d, harq_incomplete %0d, expected 0, %0d and 255",
                          faulted.record.retries, faulted.record.first_fail_cb,
                          faulted.record.harq_incomplete, block));
      end
    end
    if (round != 2 && u_mem.reads_in(slot_in(slot + 1), slot_in(slot + 2) - 1) != 0) begin
      sb.fail("the fenced encode job behind the faulted one read its input");
    end

    // nothing of the aborted job moves after its record
    reads = u_mem.ar_count;
    writes = u_mem.aw_count;
    host.idle(2000);
    if (u_mem.ar_count != reads || u_mem.aw_count != writes || !u_mem.idle()) begin
      sb.fail($sformatf("%0d reads and %0d writes after every record was posted",
                        u_mem.ar_count - reads, u_mem.aw_count - writes));
    end
    host.apb_read(RegStatus, status);
    if ((status & StatusHalted) == 0) sb.fail("STATUS not halted after the fault");
    host.apb_write(RegHaltClear, 32'h1);
    host.apb_write(RegIrqStatus, 32'h3f);
    u_mem.clear_errors();

    // the same case again, exact
    push_encode(item, slot + 3, 16'(16'hd403 + 16 * round), 0, clean);
    host.drain(1_000_000);
  end
  finish_test();
endtask

// Fences around encode jobs: a fenced encode job behind an encode job, and a fenced decode job
// behind an encode job, read only after every write of the earlier job has its response.
task automatic test_codec_fence_encode();
  mnc_desc_t        desc;
  mnc_tb_codec_case item;
  mnc_tb_job        job;
  longint unsigned  last_response;
  longint unsigned  first_read;
  require_codec_build();
  bring_up();
  u_mem.set_write_response_delay(400);

  for (int unsigned step = 0; step < 2; step++) begin
    int unsigned slot;
    slot = 2 * step;
    host.set_ctrl(1'b0, 1'b1);
    push_encode(load_codec_case(step == 0 ? "bg1_z44_c3" : "bg2_z56_c2"), slot,
                16'(16'hd500 + 2 * step), 0, job);
    if (step == 0) begin
      item = load_codec_case("bg1_z64_smoke");
      desc = place_encode(item, slot + 1, 16'(16'hd501));
      desc.fence = 1'b1;
      host.push_encode_job(desc, 0, item.stream, job);
    end else begin
      desc = job_at(upset_job(0, 16'(16'hd503)), slot + 1);
      desc.fence = 1'b1;
      stage_input(desc, 0);
      host.push_job(desc, 0, 1'b1, job);
    end
    host.set_ctrl(1'b1, 1'b1);
    host.drain(1_000_000);
    last_response = u_mem.last_response_in(slot_out(slot), slot_out(slot + 1) - 1);
    first_read = u_mem.first_read_in(slot_in(slot + 1), slot_in(slot + 2) - 1);
    $display("codec_fence_encode: %s behind an encode job, last write response at %0d, first read at %0d",
             step == 0 ? "fenced encode job" : "fenced decode job", last_response, first_read);
    if (first_read == 0 || last_response == 0 || first_read <= last_response) begin
      sb.fail($sformatf("fenced job read at %0d, the encode job's last write response at %0d",
                        first_read, last_response));
    end
  end
  finish_test();
endtask

// With the ring full of INVALID records, two encode jobs still write all their output, their
// records wait without loss, and both post once software frees the ring.
task automatic test_codec_ring_full();
  string            names[2] = '{"bg2_z56_c2", "bg1_z64_smoke"};
  mnc_tb_codec_case items[2];
  mnc_tb_job        jobs[2];
  mnc_desc_t        base;
  logic [31:0]      head;
  logic [31:0]      status;
  longint unsigned  start;
  int unsigned      wrong;
  require_codec_build();
  bring_up();
  base = job_at(small_bg2(16'hd700), 0);
  base.op = OpEncode;
  for (int unsigned j = 0; j < Cfg.RingDepth; j++) begin
    mnc_desc_t bad;
    bad = break_encode_rule(base, 0);
    bad.tag = 16'(16'hd700 + j);
    host.push(bad, j % NumQueues, 1'b0);
  end
  start = cycle;
  do begin
    host.idle(64);
    host.apb_read(RegRingHead, head);
  end while ((head - 32'(host.ring_tail)) % RingPtrMod != Cfg.RingDepth && cycle - start < 50_000);
  if ((head - 32'(host.ring_tail)) % RingPtrMod != Cfg.RingDepth) sb.fail("the ring did not fill");

  foreach (names[i]) begin
    items[i] = load_codec_case(names[i]);
    push_encode(items[i], 1 + i, 16'(16'hd7f0 + i), 0, jobs[i]);
  end

  // both outputs complete while the ring stays full
  start = cycle;
  do begin
    host.idle(256);
    wrong = 0;
    foreach (items[i]) begin
      foreach (items[i].stream[b]) begin
        if (!u_mem.written.exists(jobs[i].out_base + 64'(b)) ||
            u_mem.read_byte(jobs[i].out_base + 64'(b)) != items[i].stream[b]) begin
          wrong++;
        end
      end
    end
  end while (wrong != 0 && cycle - start < 200_000);
  if (wrong != 0) sb.fail($sformatf("%0d output bytes missing or wrong while the ring is full", wrong));
  host.apb_read(RegRingHead, head);
  if ((head - 32'(host.ring_tail)) % RingPtrMod != Cfg.RingDepth) begin
    sb.fail($sformatf("ring holds %0d records while full", (head - 32'(host.ring_tail)) % RingPtrMod));
  end
  host.apb_read(RegStatus, status);
  if ((status & StatusRecordLost) != 0) sb.fail("RECORD_LOST set while the ring was full");
  $display("codec_ring_full: both encode outputs complete %0d cycles after the pushes with the ring full",
           cycle - start);
  host.drain(200_000);
  finish_test();
endtask

// the codec tests that run_test does not name
task automatic run_codec_test(input string name);
  case (name)
    "codec_back_to_back": test_codec_back_to_back();
    "codec_priority":     test_codec_priority();
    "codec_abort":        test_codec_abort();
    "codec_fence_encode": test_codec_fence_encode();
    "codec_tbin_retry":   test_codec_tbin_retry();
    "codec_enc_retry":    test_codec_enc_retry();
    "codec_rm_refill":    test_codec_rm_refill();
    "codec_ring_full":    test_codec_ring_full();
    "codec_ncb_fillers_wrap": test_codec_ncb_fillers_wrap();
    "codec_seu":          test_codec_seu();
    default:              run_cover_test(name);
  endcase
endtask

`include "mnc_tb_codec_upset_tests.svh"
