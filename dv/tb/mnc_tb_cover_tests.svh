// schedule images

localparam longint unsigned BadSchedAddr = 64'h00_0008_0000;

function automatic void read_image(output logic [127:0] words[$]);
  int fd;
  string line;
  logic [127:0] word;
  words.delete();
  fd = $fopen(sched_path, "r");
  if (fd == 0) $fatal(1, "cannot open the schedule image %s", sched_path);
  while ($fgets(
      line, fd
  ) > 0) begin
    if (line.len() >= 2 && line.substr(0, 1) == "//") continue;
    if ($sscanf(line, "%h", word) == 1) words.push_back(word);
  end
  $fclose(fd);
endfunction

// the header total follows the counts, so that only the broken field fails the check
function automatic void fix_total(ref logic [127:0] words[$]);
  int unsigned total;
  total = 1 + int'(words[0][71:64]) + int'(words[0][79:72]) + int'(words[0][95:80]) +
      int'(words[0][111:96]);
  words[0][63:48] = 16'(total);
endfunction

localparam int unsigned NumImageFaults = 25;
localparam int unsigned BadBg2Row = 11;
localparam int unsigned BadBg2Column = 20;

function automatic string break_image(ref logic [127:0] words[$], input int unsigned fault);
  int unsigned layers1;
  int unsigned edges1;
  int unsigned layers2;
  int unsigned edge1_at;
  int unsigned layer2_at;
  int unsigned edge2_at;
  layers1   = int'(words[0][71:64]);
  edges1    = int'(words[0][95:80]);
  layers2   = int'(words[0][79:72]);
  edge1_at  = 1 + layers1;
  layer2_at = 1 + layers1 + edges1;
  edge2_at  = layer2_at + layers2;
  case (fault)
    0: begin
      words[0][31:0] = 32'h5343_4E4C;
      return "magic";
    end
    1: begin
      words[0][47:32] = 16'd2;
      return "version";
    end
    2: begin
      words[0][63:48] = words[0][63:48] + 16'd1;
      return "total";
    end
    3: begin
      words[0][71:64] = 8'd0;
      fix_total(words);
      return "no BG1 layer";
    end
    4: begin
      words[0][71:64] = 8'd47;
      fix_total(words);
      return "47 BG1 layers";
    end
    5: begin
      words[0][79:72] = 8'd0;
      fix_total(words);
      return "no BG2 layer";
    end
    6: begin
      words[0][95:80] = 16'd0;
      fix_total(words);
      return "no BG1 edge word";
    end
    7: begin
      words[0][111:96] = words[0][111:96] + 16'd1;
      fix_total(words);
      return "odd BG2 edge count";
    end
    8: begin
      words[0][95:80] = 16'(2 * Cfg.SchedWords);
      fix_total(words);
      return "more edges than the RAM holds";
    end
    9: begin
      words[0][112] = 1'b1;
      return "header reserved bit";
    end
    10: begin
      words[1][7:0] = 8'd200;
      return "BG1 layer row";
    end
    11: begin
      words[layer2_at][7:0] = 8'd44;
      return "BG2 layer row";
    end
    12: begin
      words[1][23:16] = 8'd4;
      return "degree class";
    end
    13: begin
      words[1][31:24] = 8'd100;
      return "extension-parity column";
    end
    14: begin
      words[1][15:8] = 8'd0;
      return "degree zero";
    end
    15: begin
      words[1][15:8] = 8'd32;
      return "degree 32";
    end
    16: begin
      words[2][47:32] = words[2][47:32] + 16'd1;
      return "odd first edge index";
    end
    17: begin
      words[layers1][47:32] = 16'(edges1);
      return "edges past the section";
    end
    18: begin
      words[1][48] = 1'b1;
      return "layer reserved bit";
    end
    19: begin
      words[edge1_at][7:0] = 8'd200;
      return "BG1 edge column";
    end
    20: begin
      words[edge2_at][7:0] = 8'd60;
      return "BG2 edge column";
    end
    21: begin
      words[edge1_at][15:8] = 8'd200;
      return "edge row";
    end
    22: begin
      words[edge1_at][43:32] = 12'd384;
      return "shift 384";
    end
    23: begin
      words[edge1_at + 3][31:16] = 16'h0100;
      return "edge reserved bits";
    end
    default: begin
      words[edge2_at + 2][127:124] = 4'h8;
      return "edge reserved high bits";
    end
  endcase
endfunction

task automatic place_image(input longint unsigned base, input logic [127:0] words[$]);
  foreach (words[i]) begin
    for (int b = 0; b < 16; b++) u_mem.write_byte(base + 64'(16 * i + b), words[i][8*b+:8]);
  end
endtask

// starts a load and waits for its end, returns SCHED_LOAD
task automatic try_load(input longint unsigned base, output logic [31:0] value);
  host.apb_write(RegSchedBaseLo, base[31:0]);
  host.apb_write(RegSchedBaseHi, {24'h0, base[39:32]});
  host.apb_write(RegSchedLoad, SchedStart);
  for (int unsigned poll = 0;; poll++) begin
    host.apb_read(RegSchedLoad, value);
    if (!value[0]) break;
    if (poll > 20_000) $fatal(1, "schedule load from 0x%010h did not finish", base);
    host.idle(16);
  end
endtask

task automatic expect_load_error(input string what, input logic [31:0] value);
  logic [31:0] irq_status;
  if ((value & (SchedReady | SchedError)) != SchedError) begin
    sb.fail($sformatf("image with a bad %s: SCHED_LOAD 0x%08h, expected ERROR alone", what, value));
  end
  host.apb_read(RegIrqStatus, irq_status);
  if ((irq_status & (IrqSchedLoaded | IrqSchedError)) != IrqSchedError) begin
    sb.fail($sformatf("image with a bad %s: IRQ_STATUS 0x%08h, expected SCHED_ERROR alone", what,
                      irq_status));
  end
  host.apb_write(RegIrqStatus, IrqSchedError);
endtask

// every rule of the image check fails a load on its own, a queued job waits for a good load,
// and a load started while a decode runs waits for it
task automatic test_cover_sched_images();
  logic [127:0] good[$];
  logic [127:0] words[$];
  logic [31:0]  value;
  string        what;
  mnc_tb_job    job;
  mnc_desc_t    desc;
  longint unsigned reads;
  bring_up();
  read_image(good);

  for (int unsigned fault = 0; fault < NumImageFaults; fault++) begin
    if (fault inside {BadBg2Row, BadBg2Column}) continue;
    words = good;
    what = break_image(words, fault);
    place_image(BadSchedAddr, words);
    try_load(BadSchedAddr, value);
    expect_load_error(what, value);
  end

  // bus errors on the header and on the body
  place_image(BadSchedAddr, good);
  u_mem.inject_error(BadSchedAddr, BadSchedAddr + 15, 1, 1'b1, 1'b0, AxiRespDecErr);
  try_load(BadSchedAddr, value);
  expect_load_error("header read", value);
  u_mem.clear_errors();
  u_mem.inject_error(BadSchedAddr + 16 * 200, BadSchedAddr + 16 * 200 + 255, 1, 1'b1, 1'b0,
                     AxiRespDecErr);
  try_load(BadSchedAddr, value);
  expect_load_error("body read", value);
  u_mem.clear_errors();

  // a job pushed without a schedule is not dispatched until a load succeeds
  desc = job_at(small_bg2(16'hc500), 0);
  stage_input(desc, 0);
  reads = u_mem.ar_count;
  host.push_job(desc, 0, 1'b1, job);
  host.idle(3000);
  if (u_mem.ar_count != reads || sb.records != 0) begin
    sb.fail("a job was dispatched while no schedule was loaded");
  end
  host.sched_load(SchedAddr);
  host.drain(500_000);

  // a second start while a load runs is refused
  host.apb_write(RegSchedLoad, SchedStart);
  host.apb_write_error(RegSchedLoad, SchedStart);
  for (int unsigned poll = 0;; poll++) begin
    host.apb_read(RegSchedLoad, value);
    if (!value[0]) break;
    if (poll > 20_000) $fatal(1, "schedule load did not finish");
    host.idle(16);
  end
  if ((value & (SchedReady | SchedError)) != SchedReady) begin
    sb.fail($sformatf("reload ended with SCHED_LOAD 0x%08h", value));
  end
  host.apb_write(RegIrqStatus, IrqSchedLoaded);

  // a load started during a long decode waits for the decoder, and the job is unaffected
  desc = make_desc(ModelBg1, 64, 22 * 64, 1, e_for(3 * 22 * 64, 2), 2, 0, 0, 20, 16'hc501);
  desc = job_at(desc, 1);
  stage_input(desc, 1);
  reads = u_mem.ar_count;
  host.push_job(desc, 1, 1'b1, job);
  wait (u_mem.ar_count > reads + 4);
  host.idle(200);
  host.sched_load(SchedAddr);
  host.drain(2_000_000);
  finish_test();
endtask

// a BG2 layer row and a BG2 edge column that lie inside the BG1 ranges but outside BG2's
task automatic test_cover_sched_bg2_ranges();
  logic [127:0] good[$];
  logic [127:0] words[$];
  logic [31:0]  value;
  string        what;
  bring_up();
  read_image(good);
  for (int unsigned pass = 0; pass < 2; pass++) begin
    words = good;
    what = break_image(words, pass == 0 ? BadBg2Column : BadBg2Row);
    place_image(BadSchedAddr, words);
    try_load(BadSchedAddr, value);
    expect_load_error(what, value);
  end
  host.sched_load(SchedAddr);
  run_job(small_bg2(16'hc510), 0, 0);
  host.drain(300_000);
  finish_test();
endtask

// descriptor checks

localparam int unsigned NumCheckCases = 22;

// each case breaks one rule of a BG1 Zc 16 job, or leaves a field that the rule does not read
function automatic mnc_desc_t check_case(input mnc_desc_t base, input int unsigned index,
                                         output bit valid);
  mnc_desc_t desc;
  desc  = base;
  valid = 1'b0;
  case (index)
    0: desc.filler = desc.filler + KWidth'(1);
    1: desc.ncb = NcbWidth'(20 * 16 - 1);
    2: desc.ncb = NcbWidth'(66 * 16 + 1);
    3: begin
      desc.zc     = 9'd1;
      desc.kprime = KWidth'(22);
      desc.filler = KWidth'(0);
      desc.ncb    = NcbWidth'(66);
    end
    4: begin
      desc.zc     = 9'd416;
      desc.kprime = KWidth'(22 * 416);
      desc.filler = KWidth'(0);
      desc.ncb    = NcbWidth'(66 * 416);
    end
    5: desc.qm = 4'd5;
    6: desc.qm = 4'd7;
    7: desc.qm = 4'd15;
    8: begin
      desc.num_cb   = 8'd2;
      desc.e1_first = 8'd1;
      desc.e1       = EWidth'(0);
    end
    9: begin
      desc.num_cb   = 8'd2;
      desc.e1_first = 8'd1;
      desc.e1       = desc.e0 + EWidth'(1);
    end
    10: begin
      desc.qm = 4'd8;
      desc.e0 = EWidth'(8 * 100 + 4);
      desc.e1 = desc.e0;
    end
    11: desc.e0 = EWidth'(1);
    12: desc.num_cb = 8'd255;
    13: desc.out_addr_lo = desc.out_addr_lo + 32'd1;
    14: desc.harq_addr_lo = desc.harq_addr_lo + 32'd8;
    15: begin
      desc.op  = OpEncode;
      desc.max_iter = 6'd0;
    end
    // the sum wraps to K in the width of the fields
    16: begin
      desc.kprime = desc.kprime + KWidth'(32);
      desc.filler = KWidth'(-8);
    end
    17: begin
      desc.e1_first = desc.num_cb;
      desc.e1       = EWidth'(3);
      valid         = 1'b1;
    end
    18: begin
      desc.qm = 4'd1;
      desc.e0 = EWidth'(22 * 16 * 3 + 1);
      desc.e1 = desc.e0;
      valid   = 1'b1;
    end
    19: begin
      desc.ncb = NcbWidth'(20 * 16);
      valid    = 1'b1;
    end
    20: begin
      desc.max_iter = 6'd1;
      valid = 1'b1;
    end
    default: begin
      desc.max_iter = 6'd63;
      desc.qm       = 4'd6;
      desc.e0       = EWidth'(6 * 200);
      desc.e1       = desc.e0;
      valid         = 1'b1;
    end
  endcase
  return desc;
endfunction

// the cases of the check table that test_invalid leaves out, on BG1, each with its outcome
task automatic test_cover_checks();
  mnc_desc_t base;
  mnc_desc_t desc;
  bit        valid;
  int unsigned reads;
  int unsigned writes;
  bring_up();
  base = job_at(make_desc(ModelBg1, 16, 22 * 16 - 24, 1, e_for(3 * 22 * 16, 2), 2, 0, 0, 8,
                          16'hc600), 0);

  for (int unsigned index = 0; index < NumCheckCases; index++) begin
    // an encode descriptor is valid in the codec build, whose own checks test_codec_invalid runs
    if (index == 15 && Cfg.HasEncoder) continue;
    desc = check_case(base, index, valid);
    desc.tag = 16'(16'hc600 + index);
    if (valid) begin
      desc = job_at(desc, 1 + index % 2);
      if (index == 20) desc.in_addr_lo = desc.in_addr_lo + 32'd7;
      stage_input(desc, 0);
      host.push(desc, index % 4, 1'b1);
      host.drain(1_000_000);
    end else begin
      reads  = u_mem.ar_count;
      writes = u_mem.aw_count;
      host.push(desc, index % 4, 1'b0);
      host.drain(50_000);
      if (u_mem.ar_count != reads || u_mem.aw_count != writes) begin
        sb.fail($sformatf("check case %0d made %0d reads and %0d writes", index,
                          u_mem.ar_count - reads, u_mem.aw_count - writes));
      end
    end
  end
  finish_test();
endtask

// halt, abort and retry limits

// a job that must end with the given status, whose data are not compared
task automatic push_ending(input mnc_desc_t desc, input int unsigned queue,
                           input mnc_status_e status, output mnc_tb_job job);
  host.push_job(desc, queue, status != StatusInvalid, job);
  job.status       = status;
  job.check_fields = 1'b0;
  sb.release_data(job);
endtask

task automatic expect_halted(input bit halted);
  logic [31:0] value;
  host.apb_read(RegStatus, value);
  if (((value & StatusHalted) != 0) != halted) begin
    sb.fail($sformatf("STATUS 0x%08h, expected HALTED %0d", value, halted));
  end
endtask

// a faulted job halts dispatch of fenced and combining jobs, a fenced job waiting on the faulted
// one is aborted in flight, and the retry limit ends a job on its first watchdog trip when it is 0
task automatic test_cover_halt();
  mnc_desc_t desc;
  mnc_desc_t next;
  mnc_tb_job job;
  bring_up();

  // a read DECERR faults the first job, a fenced job behind it is aborted in flight
  host.set_ctrl(1'b0, 1'b1);
  desc = job_at(small_bg2(16'hc700), 0);
  stage_input(desc, 0);
  u_mem.inject_error(in_addr_of(desc), in_addr_of(desc) + 15, 1, 1'b1, 1'b0, AxiRespDecErr);
  push_ending(desc, 0, StatusFault, job);
  next = job_at(small_bg2(16'hc701), 1);
  next.fence = 1'b1;
  stage_input(next, 0);
  push_ending(next, 0, StatusAborted, job);
  host.set_ctrl(1'b1, 1'b1);
  host.drain(300_000);
  u_mem.clear_errors();
  expect_halted(1'b1);

  // while halted, fenced and combining jobs are aborted at dispatch and a plain job runs
  desc = job_at(small_bg2(16'hc702), 2);
  desc.fence = 1'b1;
  push_ending(desc, 1, StatusAborted, job);
  desc = job_at(small_bg2(16'hc703), 2);
  desc.harq_combine = 1'b1;
  push_ending(desc, 2, StatusAborted, job);
  run_job(small_bg2(16'hc704), 3, 0, 3);
  host.drain(300_000);
  expect_halted(1'b1);

  // a clear lets a fenced job run
  host.apb_write(RegHaltClear, 32'h1);
  expect_halted(1'b0);
  desc = job_at(small_bg2(16'hc705), 0);
  desc.fence = 1'b1;
  stage_input(desc, 0);
  host.push(desc, 0);
  host.drain(300_000);

  // retry limit 0, the first watchdog trip faults the job
  host.apb_write(RegWdogLimit, 32'd300);
  host.apb_write(RegRetryLimit, 32'd0);
  sb.wdog_limit  = 300;
  sb.retry_limit = 0;
  u_mem.set_fixed_latency(2000);
  desc = job_at(small_bg2(16'hc706), 1);
  stage_input(desc, 0);
  push_ending(desc, 0, StatusFault, job);
  host.drain(200_000);
  u_mem.set_latency(1, 128);
  host.apb_write(RegWdogLimit, 32'h0010_0000);
  host.apb_write(RegRetryLimit, 32'd2);
  sb.wdog_limit  = 32'h0010_0000;
  sb.retry_limit = 2;
  host.apb_write(RegHaltClear, 32'h1);

  // a write DECERR on the output faults a HARQ_STORE job, and the combining job queued behind it
  // is aborted
  host.set_ctrl(1'b0, 1'b1);
  desc = job_at(harq_desc(2, 0, 16'hc708), 2);
  desc.harq_store = 1'b1;
  stage_harq(desc);
  stage_input(desc, 0);
  u_mem.inject_error(harq_addr_of(desc), harq_addr_of(desc) + 4095, 1, 1'b0, 1'b1, AxiRespDecErr);
  push_ending(desc, 0, StatusFault, job);
  next = desc;
  next.tag = 16'hc709;
  next.harq_combine = 1'b1;
  next.rv = 2'd2;
  push_ending(next, 0, StatusAborted, job);
  host.set_ctrl(1'b1, 1'b1);
  host.drain(500_000);
  u_mem.clear_errors();
  host.apb_write(RegHaltClear, 32'h1);
  run_job(small_bg2(16'hc70a), 0, 0);
  host.drain(300_000);
  finish_test();
endtask

// running jobs that meet a full ring wait with their data done and post once it drains, with the
// watchdog off and slow memory
task automatic test_cover_ring_wait();
  logic [31:0] head;
  int unsigned count;
  mnc_desc_t   desc;
  bring_up();
  host.apb_write(RegWdogLimit, 32'd0);
  sb.wdog_limit = 0;
  for (int unsigned j = 0; j < Cfg.RingDepth; j++) host.push(invalid_desc(16'(16'hc800 + j)), j % 4, 1'b0);
  host.idle(500);
  u_mem.set_latency(200, 400);
  for (int unsigned j = 0; j < 3; j++) begin
    desc = make_desc(ModelBg2, 32, 10 * 32, 2, e_for(3 * 10 * 32, 2), 2, 0, 0, 8,
                     16'(16'hc810 + j));
    run_job(desc, j, 0, j);
  end
  host.idle(60_000);
  host.apb_read(RegRingHead, head);
  if ((head - 32'(host.ring_tail)) % RingPtrMod != Cfg.RingDepth) begin
    sb.fail($sformatf("ring holds %0d records while full",
                      (head - 32'(host.ring_tail)) % RingPtrMod));
  end
  host.apb_check(RegStatus, StatusBusy, StatusBusy);
  host.collect_records(count);
  u_mem.set_latency(1, 128);
  host.drain(1_000_000);
  host.apb_check(RegStatus, 32'h0, StatusBusy);
  finish_test();
endtask

// fault log entries of a tag, as unit and kind pairs
task automatic log_has(input logic [15:0] tag, input mnc_unit_e unit, input mnc_fault_e kind,
                       output bit found);
  logic [31:0] count;
  logic [31:0] entry;
  found = 1'b0;
  host.apb_read(RegLogCount, count);
  for (int unsigned i = 0; i < count[15:0] && i < Cfg.FaultLogDepth; i++) begin
    host.apb_read(RegLogEntry + 12'(4 * i), entry);
    if (entry[3:0] == kind && entry[7:4] == unit && entry[31:16] == tag) found = 1'b1;
  end
endtask

// the output writes are held until the unload watchdog passes the retry limit, and the record is
// then posted within the abort bound although the output stage never goes idle
task automatic test_cover_unload_watchdog();
  localparam int unsigned Limit = 1500;
  mnc_desc_t desc;
  mnc_tb_job job;
  bit        found;
  bring_up();
  host.apb_write(RegWdogLimit, 32'(Limit));
  host.apb_write(RegLogCount, 32'h0);
  sb.wdog_limit  = Limit;

  // one or two trips are retried under the default limit of 2, and the job still ends OK
  desc = job_at(small_bg2(16'hca00), 0);
  stage_input(desc, 0);
  u_mem.set_write_hold(1'b1);
  host.push_job(desc, 0, 1'b1, job);
  job.retries_free = 1'b1;
  wait (axi_req.aw_valid === 1'b1);
  host.idle(Limit * 3 / 2);
  u_mem.set_write_hold(1'b0);
  host.drain(200_000);
  log_has(16'hca00, UnitCrc, FaultWatchdog, found);
  if (!found) sb.fail("no CRC/WATCHDOG entry for the held output");
  if (job.record.retries == 0) sb.fail("the held output counted no retry");

  // held past a limit of 1, the job faults and posts without the output stage's idle report
  host.apb_write(RegLogCount, 32'h0);
  host.apb_write(RegRetryLimit, 32'd1);
  sb.retry_limit = 1;
  desc = job_at(small_bg2(16'hca01), 1);
  stage_input(desc, 0);
  u_mem.set_write_hold(1'b1);
  push_ending(desc, 0, StatusFault, job);
  host.drain(200_000);
  log_has(16'hca01, UnitFault, FaultRetries, found);
  if (!found) sb.fail("no FAULT/RETRIES entry for the held output");
  u_mem.set_write_hold(1'b0);
  host.idle(5000);
  expect_halted(1'b1);

  // the writes that were held land in the released range, then a reset clears the block
  apply_reset();
  load_schedule();
  host.program_config();
  host.set_ctrl(1'b1, 1'b1);
  run_job(small_bg2(16'hca02), 2, 0);
  host.drain(200_000);
  finish_test();
endtask

// decoder RAM errors that each decode meets again

bit p_toggle_on;

// Toggles the same two bits of every P RAM word every period, so that a word holds at most a
// double error and a word that the decoder has not rewritten since is restored.
task automatic toggle_p_ram(input int unsigned period);
  int unsigned words;
  int unsigned width;
  ram_size(RamP, words, width);
  while (p_toggle_on) begin
    for (int unsigned word = 0; word < words; word++) begin
      ram_flip(RamP, word, 3);
      ram_flip(RamP, word, width - 5);
    end
    repeat (period) @(negedge clk);
  end
endtask

// a decode that meets an uncorrectable P RAM word on every attempt faults after its retries, and a
// HARQ_STORE job whose write-back is under way faults on the first one
task automatic test_cover_decode_retry();
  mnc_desc_t desc;
  mnc_tb_job job;
  bit        found;
  bring_up();
  host.apb_write(RegLogCount, 32'h0);

  desc = job_at(make_desc(ModelBg1, 64, 22 * 64, 1, e_for(3 * 22 * 64, 2), 2, 0, 0, 30,
                          16'hcb00), 0);
  desc.early_term = 1'b0;
  stage_input(desc, 1);
  push_ending(desc, 0, StatusFault, job);
  p_toggle_on = 1'b1;
  fork
    toggle_p_ram(50);
  join_none
  host.drain(2_000_000);
  log_has(16'hcb00, UnitFault, FaultRetries, found);
  if (!found) sb.fail("no FAULT/RETRIES entry after the decode retries");
  host.apb_write(RegHaltClear, 32'h1);

  host.apb_write(RegLogCount, 32'h0);
  desc = job_at(harq_desc(1, 0, 16'hcb01), 1);
  desc.harq_store  = 1'b1;
  desc.max_iter    = 6'd30;
  desc.early_term  = 1'b0;
  stage_harq(desc);
  stage_input(desc, 1);
  push_ending(desc, 1, StatusFault, job);
  host.drain(2_000_000);
  p_toggle_on = 1'b0;
  host.idle(200);
  host.apb_write(RegHaltClear, 32'h1);

  run_job(small_bg2(16'hcb02), 2, 0);
  host.drain(300_000);
  finish_test();
endtask

// the same toggling in every channel-buffer bank of both slots
task automatic toggle_channel_rams(input int unsigned period);
  int unsigned words;
  int unsigned width;
  while (p_toggle_on) begin
    for (int unsigned ram = RamChannel; ram < RamSched; ram++) begin
      ram_size(ram, words, width);
      for (int unsigned word = 0; word < words; word++) begin
        ram_flip(ram, word, 2);
        ram_flip(ram, word, width - 3);
      end
    end
    repeat (period) @(negedge clk);
  end
endtask

// uncorrectable channel-buffer words met by the load, the write-back and the decoder fault a plain
// job and a HARQ_STORE job after their retries
task automatic test_cover_channel_retry();
  mnc_desc_t desc;
  mnc_tb_job job;
  bring_up();
  host.apb_write(RegRetryLimit, 32'd1);
  sb.retry_limit = 1;

  desc = job_at(make_desc(ModelBg1, 64, 22 * 64, 1, e_for(3 * 22 * 64, 2), 2, 0, 0, 8,
                          16'hcc00), 0);
  stage_input(desc, 0);
  push_ending(desc, 0, StatusFault, job);
  p_toggle_on = 1'b1;
  fork
    toggle_channel_rams(40);
  join_none
  host.drain(2_000_000);
  host.apb_write(RegHaltClear, 32'h1);

  desc = job_at(harq_desc(2, 0, 16'hcc01), 1);
  desc.harq_store   = 1'b1;
  desc.harq_combine = 1'b1;
  stage_harq(desc);
  stage_input(desc, 0);
  push_ending(desc, 1, StatusFault, job);
  host.drain(2_000_000);
  p_toggle_on = 1'b0;
  host.idle(200);
  host.apb_write(RegHaltClear, 32'h1);
  host.apb_write(RegRetryLimit, 32'd2);
  sb.retry_limit = 2;

  run_job(small_bg2(16'hcc02), 2, 0);
  host.drain(300_000);
  finish_test();
endtask

task automatic run_cover_test(input string name);
  case (name)
    "cover_sched_images": test_cover_sched_images();
    "cover_sched_bg2_ranges": test_cover_sched_bg2_ranges();
    "cover_checks":       test_cover_checks();
    "cover_halt":         test_cover_halt();
    "cover_ring_wait":    test_cover_ring_wait();
    "cover_unload_watchdog": test_cover_unload_watchdog();
    "cover_decode_retry": test_cover_decode_retry();
    "cover_channel_retry": test_cover_channel_retry();
    default:              run_cover_jc_test(name);
  endcase
endtask
