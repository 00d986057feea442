// schedule words that fail while the encoder stream reads them

// two bits of one schedule RAM word, which its SECDED code detects but cannot correct
function automatic void sched_double(input int unsigned word);
  int unsigned words;
  int unsigned width;
  ram_size(RamSched, words, width);
  ram_flip(RamSched, word, 3);
  ram_flip(RamSched, word, width - 4);
endfunction

// the BG1 edge count of the image header, two edges to a RAM word
function automatic int unsigned bg1_edge_words();
  logic [127:0] words[$];
  read_image(words);
  return int'(words[0][95:80]);
endfunction

task automatic expect_sched_ready();
  logic [31:0] value;
  for (int unsigned poll = 0;; poll++) begin
    host.apb_read(RegSchedLoad, value);
    if (!value[0]) break;
    if (poll > 20_000) $fatal(1, "the schedule reload did not finish");
    host.idle(16);
  end
  if ((value & (SchedReady | SchedError)) != SchedReady) begin
    sb.fail($sformatf("SCHED_LOAD 0x%08h after the reload, expected READY alone", value));
  end
endtask

// An encode pass meets BG1 edge words that fail their check. The encoder answers the err edge
// with a retry, the image is read again, and the job ends OK with the stream that py3gpp gave.
task automatic test_cover_enc_sched();
  mnc_tb_job   job;
  int unsigned bg1_edges;
  bit          found;
  require_codec_build();
  bring_up();
  host.apb_write(RegLogCount, 32'h0);
  bg1_edges = bg1_edge_words();

  push_encode(load_codec_case("bg1_z64_smoke"), 0, 16'hd100, 0, job);
  job.retries_free = 1'b1;
  job.check_fields = 1'b0;
  wait (u_dut.enc_sched_edge_valid === 1'b1);
  @(negedge clk);
  for (int unsigned word = 0; word < bg1_edges / 2; word++) sched_double(word);
  $display("cover_enc_sched: %0d BG1 edge words flipped at cycle %0d", bg1_edges / 2, cycle);
  host.drain(500_000);

  $display("cover_enc_sched: %s", record_text(job.record));
  if (job.record.retries == 0) sb.fail("the encode job counted no retry");
  if (job.record.uncorrectable == 0) sb.fail("the encode record counts no uncorrectable error");
  log_holds(16'hd100, FaultSchedErr, UnitEnc, found);
  if (!found) sb.fail("no ENC/SCHED_ERR log entry for the encode job");
  expect_sched_ready();

  // a decode on the reloaded image
  run_job(small_bg2(16'hd101), 1, 0);
  host.drain(300_000);
  finish_test();
endtask

// channel-buffer words that fail under the decoder

// two bits of every word of one channel-buffer slot
function automatic void channel_slot_double(input int unsigned slot);
  int unsigned words;
  int unsigned width;
  for (int unsigned bank = 0; bank < ChannelBanks; bank++) begin
    ram_size(RamChannel + slot * ChannelBanks + bank, words, width);
    for (int unsigned word = 0; word < words; word++) begin
      ram_flip(RamChannel + slot * ChannelBanks + bank, word, 1);
      ram_flip(RamChannel + slot * ChannelBanks + bank, word, width - 2);
    end
  end
endfunction

// waits for the decode command and breaks the slot that it names, before the decoder reads it
task automatic break_decode_slot(output int unsigned slot);
  wait (u_dut.dec_cmd_valid === 1'b1);
  @(negedge clk);
  slot = int'(u_dut.dec_cmd.slot);
  channel_slot_double(slot);
endtask

// The decoder reads uncorrectable words of a loaded slot. The slot is loaded again and decoded
// once more, and the block ends as the model predicts with one retry. A HARQ_STORE job whose
// write-back is still waiting for its responses faults instead, because a reload would race it.
task automatic test_cover_dec_channel();
  mnc_desc_t   desc;
  mnc_tb_job   job;
  int unsigned slot;
  bit          found;
  bring_up();
  host.apb_write(RegLogCount, 32'h0);

  desc = job_at(small_bg2(16'hd300), 0);
  stage_input(desc, 0);
  host.push_job(desc, 0, 1'b1, job);
  job.retries_free = 1'b1;
  job.check_fields = 1'b0;
  break_decode_slot(slot);
  $display("cover_dec_channel: slot %0d broken at cycle %0d", slot, cycle);
  host.drain(300_000);
  $display("cover_dec_channel: %s", record_text(job.record));
  if (record_differences(job, job.record) != "")
    sb.fail($sformatf("the record differs from the model in:%s", record_differences(job, job.record)));
  if (job.record.retries != 1) sb.fail($sformatf("retries %0d, expected 1", job.record.retries));
  if (job.record.uncorrectable == 0) sb.fail("the record counts no uncorrectable error");
  log_holds(desc.tag, FaultEccUncorr, UnitDec, found);
  if (!found) sb.fail("no DEC/ECC_UNCORR log entry for the job");
  expect_halted(1'b0);

  // the write responses come late, so the write-back is still open at the decode's end
  host.apb_write(RegLogCount, 32'h0);
  desc = job_at(harq_desc(1, 0, 16'hd301), 1);
  desc.harq_store = 1'b1;
  stage_harq(desc);
  stage_input(desc, 0);
  u_mem.set_write_response_delay(3000);
  push_ending(desc, 0, StatusFault, job);
  break_decode_slot(slot);
  host.drain(300_000);
  u_mem.set_write_response_delay(0);
  $display("cover_dec_channel: %s", record_text(job.record));
  if (job.record.harq_incomplete != 0)
    sb.fail($sformatf("HARQ_INCOMPLETE %0d, expected 0", job.record.harq_incomplete));
  log_holds(desc.tag, FaultEccUncorr, UnitDec, found);
  if (!found) sb.fail("no DEC/ECC_UNCORR log entry for the store job");
  expect_halted(1'b1);
  host.apb_write(RegHaltClear, 32'h1);

  run_job(small_bg2(16'hd302), 2, 0);
  host.drain(300_000);
  finish_test();
endtask

// Dual-block jobs whose pairs take E0 twice, E0 and E1, and E1 twice, so that the input address
// of every pair is the sum of two block sizes of each kind.
task automatic test_cover_dual_sizes();
  mnc_desc_t desc;
  bring_up(1'b1, 1'b1);
  desc = make_desc(ModelBg2, 16, 160, 6, 480, 2, 0, 0, 8, 16'hd400);
  desc.dual_allowed = 1'b1;
  desc.e1_first     = 8'd3;
  desc.e1           = EWidth'(600);
  run_job(desc, 0, 0);
  desc = make_desc(ModelBg2, 32, 10 * 32 - 24, 4, 3 * 10 * 32 + 12, 4, 2, 0, 8, 16'hd401);
  desc.dual_allowed = 1'b1;
  desc.e1_first     = 8'd1;
  desc.e1           = EWidth'(3 * 10 * 32 - 8);
  run_job(desc, 1, 0, 1);
  host.drain(1_000_000);
  finish_test();
endtask

// encoder RAM words that fail while an encode job reads them

bit close_toggle_on;

// two bits of every word of the RAMs from first to last, again every period
task automatic toggle_rams(input int unsigned first, input int unsigned last, input bit split,
                           input int unsigned period);
  int unsigned words;
  int unsigned width;
  while (close_toggle_on) begin
    for (int unsigned ram = first; ram <= last; ram++) begin
      ram_size(ram, words, width);
      for (int unsigned word = 0; word < words; word++) begin
        ram_flip(ram, word, 2);
        ram_flip(ram, word, split ? width - 3 : 3);
      end
    end
    repeat (period) @(negedge clk);
  end
endtask

// The transport-block buffer of the CRC attach stage, the encoder's column buffers and the rate
// matcher's packed banks are each kept uncorrectable while an encode job runs, and every such job
// must end with FAULT and halt. Bits far apart in a column buffer word fall into separate check
// words, so the last job ends OK with its stream and CORRECTED saturated at 255.
task automatic test_cover_enc_rams();
  mnc_tb_job   job;
  int unsigned first[4];
  int unsigned last[4];
  string       what[4];
  require_codec_build();
  bring_up();
  set_limits(32'h0010_0000, 1);
  first = '{RamAttach, RamEncBuffer, RamPacked, RamEncBuffer};
  last  = '{RamAttach, RamEncBuffer + 1, RamPacked + 1, RamEncBuffer + 1};
  what  = '{"transport block buffer", "column buffers", "packed banks", "column buffers, split bits"};

  for (int unsigned target = 0; target < 4; target++) begin
    host.apb_write(RegLogCount, 32'h0);
    push_encode(load_codec_case("bg2_z56_c2"), target, 16'(16'hd500 + target), 0, job);
    job.check_fields = 1'b0;
    if (target < 3) begin
      job.status = StatusFault;
      sb.release_data(job);
    end
    close_toggle_on = 1'b1;
    fork
      toggle_rams(first[target], last[target], target == 3, 3);
    join_none
    host.drain(500_000);
    close_toggle_on = 1'b0;
    host.idle(100);
    $display("cover_enc_rams: %s, %s", what[target], record_text(job.record));
    if (target < 3) begin
      if (job.record.uncorrectable == 0)
        sb.fail($sformatf("%s: the record counts no uncorrectable error", what[target]));
      expect_halted(1'b1);
      host.apb_write(RegHaltClear, 32'h1);
    end else if (job.record.corrected != 8'd255 || job.record.uncorrectable != 0) begin
      sb.fail($sformatf("%s: CORRECTED %0d and UNCORRECTABLE %0d, expected 255 and 0", what[target],
                        job.record.corrected, job.record.uncorrectable));
    end
  end

  set_limits(32'h0010_0000, 2);
  push_encode(load_codec_case("bg2_z56_c2"), 4, 16'hd504, 0, job);
  run_job(small_bg2(16'hd505), 5, 0);
  host.drain(500_000);
  finish_test();
endtask

// load trips of a block in the newer slot

// whether the fault log holds an entry of the tag, unit, kind and block
task automatic log_has_block(input logic [15:0] tag, input mnc_unit_e unit, input mnc_fault_e kind,
                             input int unsigned cb, output bit found);
  logic [31:0] count;
  logic [31:0] entry;
  found = 1'b0;
  host.apb_read(RegLogCount, count);
  for (int unsigned i = 0; i < count[15:0] && i < Cfg.FaultLogDepth; i++) begin
    host.apb_read(RegLogEntry + 12'(4 * i), entry);
    if (entry[31:16] == tag && entry[7:4] == unit && entry[3:0] == kind && entry[15:8] == 8'(cb))
      found = 1'b1;
  end
endtask

// Every read answers after 4,000 cycles against a WDOG_LIMIT of 3,000, and block 0 decodes 30
// iterations, so the load of block 1 trips while block 0 still holds the older slot. The trip is
// charged to block 1, and the job ends as the model predicts once the retries are counted.
task automatic test_cover_load_trip();
  mnc_desc_t desc;
  mnc_tb_job job;
  bit        found;
  bring_up();
  host.apb_write(RegLogCount, 32'h0);
  set_limits(3000, 7);
  u_mem.set_fixed_latency(4000);
  desc = job_at(make_desc(ModelBg1, 64, 22 * 64, 2, e_for(3 * 22 * 64, 2), 2, 0, 0, 30,
                          16'hd600), 0);
  desc.early_term = 1'b0;
  stage_input(desc, 0);
  host.push_job(desc, 0, 1'b1, job);
  job.retries_free = 1'b1;
  host.drain(500_000);
  u_mem.set_latency(1, 128);
  $display("cover_load_trip: %s", record_text(job.record));
  if (job.record.retries == 0) sb.fail("the slow loads counted no retry");
  log_has_block(desc.tag, UnitRatrec, FaultWatchdog, 1, found);
  if (!found) sb.fail("no RATREC/WATCHDOG log entry for block 1");
  set_limits(32'h0010_0000, 2);
  finish_test();
endtask

task automatic run_cover_close_test(input string name);
  case (name)
    "cover_enc_sched":   test_cover_enc_sched();
    "cover_dec_channel": test_cover_dec_channel();
    "cover_dual_sizes":  test_cover_dual_sizes();
    "cover_enc_rams":    test_cover_enc_rams();
    "cover_load_trip":   test_cover_load_trip();
    default:             $fatal(1, "unknown test %s", name);
  endcase
endtask
