// aborts that meet waiting commands

task automatic set_limits(input int unsigned wdog_limit, input int unsigned retry_limit);
  host.apb_write(RegWdogLimit, 32'(wdog_limit));
  host.apb_write(RegRetryLimit, 32'(retry_limit));
  sb.wdog_limit  = wdog_limit;
  sb.retry_limit = retry_limit;
endtask

task automatic expect_log(input logic [15:0] tag, input mnc_unit_e unit, input mnc_fault_e kind,
                          input string what);
  bit found;
  log_has(tag, unit, kind, found);
  if (!found) sb.fail($sformatf("no %s log entry for tag 0x%04h", what, tag));
endtask

// The first trip of a stage faults a job with a retry limit of 0 while a later block of the same
// job waits with its command presented to a stage (+stage=load, decode, wb or unload), so the
// abort withdraws that command. In the unload round a second job behind is charged the unload
// trips once the faulted job no longer runs.
task automatic test_cover_withdraw();
  mnc_desc_t desc;
  mnc_desc_t next;
  mnc_tb_job job;
  mnc_tb_job behind;
  string     stage;
  if (!$value$plusargs("stage=%s", stage)) stage = "load";
  bring_up();
  host.apb_write(RegLogCount, 32'h0);

  case (stage)
    // the input reads answer after 2000 cycles
    "load": begin
      set_limits(300, 0);
      u_mem.set_fixed_latency(2000);
      desc = job_at(make_desc(ModelBg2, 16, 160, 3, 480, 2, 0, 0, 8, 16'hcd00), 0);
      stage_input(desc, 0);
      push_ending(desc, 0, StatusFault, job);
      host.drain(200_000);
      u_mem.set_latency(1, 128);
      expect_log(desc.tag, UnitRatrec, FaultWatchdog, "RATREC/WATCHDOG");
    end

    // 30 iterations of a BG1 block against a limit of 2000 cycles
    "decode": begin
      set_limits(2000, 0);
      desc = job_at(make_desc(ModelBg1, 64, 22 * 64, 2, e_for(3 * 22 * 64, 2), 2, 0, 0, 30,
                              16'hcd01), 0);
      desc.early_term = 1'b0;
      stage_input(desc, 1);
      push_ending(desc, 0, StatusFault, job);
      host.drain(500_000);
      expect_log(desc.tag, UnitDec, FaultWatchdog, "DEC/WATCHDOG");
    end

    // every write held, so the HARQ write-back stalls
    "wb": begin
      set_limits(1500, 0);
      desc = job_at(harq_desc(3, 0, 16'hcd02), 0);
      desc.harq_store = 1'b1;
      stage_harq(desc);
      stage_input(desc, 0);
      u_mem.set_write_hold(1'b1);
      push_ending(desc, 0, StatusFault, job);
      host.drain(200_000);
    end

    "unload": begin
      set_limits(1500, 0);
      desc = job_at(make_desc(ModelBg2, 16, 160, 2, 480, 2, 0, 0, 8, 16'hcd03), 0);
      stage_input(desc, 0);
      next = job_at(small_bg2(16'hcd04), 1);
      stage_input(next, 0);
      u_mem.set_write_hold(1'b1);
      push_ending(desc, 0, StatusFault, job);
      push_ending(next, 0, StatusFault, behind);
      host.drain(200_000);
      expect_log(next.tag, UnitCrc, FaultWatchdog, "CRC/WATCHDOG");
      expect_log(next.tag, UnitFault, FaultRetries, "FAULT/RETRIES");
    end

    default: $fatal(1, "unknown stage %s", stage);
  endcase
  expect_log(desc.tag, UnitFault, FaultRetries, "FAULT/RETRIES");
  expect_halted(1'b1);

  // held writes land in the released ranges, then a reset clears the output stage
  if (stage inside {"wb", "unload"}) begin
    u_mem.set_write_hold(1'b0);
    host.idle(5000);
    apply_reset();
    load_schedule();
    host.program_config();
    host.set_ctrl(1'b1, 1'b1);
    set_limits(32'h0010_0000, 2);
  end else begin
    host.apb_write(RegHaltClear, 32'h1);
    set_limits(32'h0010_0000, 2);
  end
  run_job(small_bg2(16'hcd05), 2, 0);
  host.drain(300_000);
  finish_test();
endtask

// hard-decision buffer words that each check pass meets again

task automatic toggle_hd_ram(input int unsigned period);
  int unsigned words;
  int unsigned width;
  ram_size(RamHardDecision, words, width);
  while (p_toggle_on) begin
    for (int unsigned word = 0; word < words; word++) begin
      ram_flip(RamHardDecision, word, 4);
      ram_flip(RamHardDecision, word, 5);
      ram_flip(RamHardDecision, word, width / 2 + 4);
      ram_flip(RamHardDecision, word, width / 2 + 5);
    end
    repeat (period) @(negedge clk);
  end
endtask

// Uncorrectable words in the check pass ask for a new decode, so a job retries every block until
// its limit faults it. A later job runs clean once the toggling stops.
task automatic test_cover_hd_retry();
  mnc_desc_t desc;
  mnc_tb_job job;
  bring_up();
  host.apb_write(RegLogCount, 32'h0);
  set_limits(32'h0010_0000, 1);

  desc = job_at(make_desc(ModelBg2, 256, 10 * 256 - 24, 1, 2 * 10 * 256, 2, 0, 0, 8, 16'hce00), 0);
  stage_input(desc, 0);
  push_ending(desc, 0, StatusFault, job);
  p_toggle_on = 1'b1;
  fork
    toggle_hd_ram(30);
  join_none
  host.drain(1_000_000);
  p_toggle_on = 1'b0;
  host.idle(200);
  expect_log(16'hce00, UnitCrc, FaultEccUncorr, "CRC/ECC_UNCORR");
  expect_log(16'hce00, UnitFault, FaultRetries, "FAULT/RETRIES");
  if (job.record.uncorrectable == 0) sb.fail("the record counts no uncorrectable error");
  expect_halted(1'b1);
  host.apb_write(RegHaltClear, 32'h1);

  set_limits(32'h0010_0000, 2);
  run_job(small_bg2(16'hce01), 1, 0);
  host.drain(300_000);
  finish_test();
endtask

// An encode job is the oldest job while every write is held, so the unload trips of a decode job
// behind it are charged past it. Both end OK once the writes go out.
task automatic test_cover_unload_encode();
  localparam int unsigned Limit = 1500;
  mnc_desc_t desc;
  mnc_tb_job encode;
  mnc_tb_job decode;
  require_codec_build();
  bring_up();
  host.apb_write(RegLogCount, 32'h0);
  set_limits(Limit, 7);
  u_mem.set_write_hold(1'b1);
  push_encode(load_codec_case("bg1_z384_c8"), 0, 16'hcf00, 0, encode);
  encode.retries_free = 1'b1;
  desc = job_at(small_bg2(16'hcf01), 2);
  stage_input(desc, 0);
  host.push_job(desc, 1, 1'b1, decode);
  decode.retries_free = 1'b1;

  wait (u_dut.unload_cmd_valid === 1'b1);
  host.idle(Limit * 5 / 2);
  if (encode.seen != 0) sb.fail("the encode job ended while its writes were held");
  u_mem.set_write_hold(1'b0);
  host.drain(1_000_000);
  expect_log(16'hcf01, UnitCrc, FaultWatchdog, "CRC/WATCHDOG");
  if (decode.record.retries == 0) sb.fail("the held decode output counted no retry");
  set_limits(32'h0010_0000, 2);
  finish_test();
endtask

// schedule RAM words with two bad bits

// the record as the model's, with the uncorrectable reads and retries of one bad word
function automatic void check_upset_record(input mnc_tb_job job, input int unsigned retries);
  if (job.record.status != StatusOk) sb.fail($sformatf("status %s, expected OK", job.record.status.name()));
  if (job.model != null && record_differences(job, job.record) != "")
    sb.fail($sformatf("the record differs from the model in:%s", record_differences(job, job.record)));
  if (job.record.uncorrectable == 0) sb.fail("the record counts no uncorrectable error");
  if (retries != 0 && job.record.retries != 8'(retries))
    sb.fail($sformatf("retries %0d, expected %0d", job.record.retries, retries));
endfunction

// waits until the scrubber reads a given word
task automatic wait_scrub_at(input int unsigned word, input longint unsigned limit);
  longint unsigned start;
  start = cycle;
  while (!(u_dut.u_sched.scrub_grant === 1'b1 && int'(u_dut.u_sched.scrub_addr_q) == word)) begin
    @(negedge clk);
    if (cycle - start > limit) $fatal(1, "the scrubber did not read word %0d", word);
  end
endtask

// A double-bit error in a schedule word fails the stream or scrub read that meets it and makes
// the image reload, which restores the word (+place=table, idle or encode). In the table round
// the stream's first table read of a BG2 job meets it, in the idle round the scrubber with no job
// running, and in the encode round the scrubber while only an encode pass is open, whose job is
// charged and retries the pass.
task automatic test_cover_sched_ram();
  localparam int unsigned Bg2Table = Cfg.SchedWords - mnc_sched_pkg::TableWords;
  mnc_desc_t              desc;
  mnc_tb_job              job;
  string                  place;
  int unsigned            words;
  int unsigned            width;
  int unsigned            word;
  logic [MaxTmrWidth-1:0] saved;
  logic [31:0]            value;
  if (!$value$plusargs("place=%s", place)) place = "table";
  bring_up();
  host.apb_write(RegLogCount, 32'h0);
  host.apb_write(RegIrqStatus, IrqSchedLoaded);
  ram_size(RamSched, words, width);

  case (place)
    // the scrubber has just passed word 0, so the stream reads the table word first
    "table": begin
      word = Bg2Table;
      wait_scrub_at(0, 20_000);
      saved = ram_word(RamSched, word);
      ram_flip(RamSched, word, 6);
      ram_flip(RamSched, word, width - 6);
      desc = job_at(small_bg2(16'hd000), 0);
      stage_input(desc, 0);
      host.push_job(desc, 0, 1'b1, job);
      job.check_fields = 1'b0;
      host.drain(300_000);
      check_upset_record(job, 1);
      expect_log(desc.tag, UnitSched, FaultSchedErr, "SCHED/SCHED_ERR");
    end

    "idle": begin
      word = 3;
      wait_scrub_at(0, 20_000);
      saved = ram_word(RamSched, word);
      ram_flip(RamSched, word, 6);
      ram_flip(RamSched, word, width - 6);
      wait_scrub_at(word, 2000);
      host.idle(20);
    end

    // the word after the scrubber's next one, flipped once the pass is open
    "encode": begin
      require_codec_build();
      push_encode(load_codec_case("bg1_z384_c8"), 0, 16'hd001, 0, job);
      job.check_fields = 1'b0;
      wait (u_dut.u_sched.enc_active === 1'b1);
      @(negedge clk);
      word = int'(u_dut.u_sched.scrub_addr_q) + 1;
      saved = ram_word(RamSched, word);
      ram_flip(RamSched, word, 6);
      ram_flip(RamSched, word, width - 6);
      host.drain(1_000_000);
      check_upset_record(job, 0);
      if (job.record.retries == 0) sb.fail("the encode job retried no pass");
      expect_log(16'hd001, UnitSched, FaultSchedErr, "SCHED/SCHED_ERR");
    end

    default: $fatal(1, "unknown place %s", place);
  endcase

  // the reload restores the word and raises SCHED_LOADED
  for (int unsigned poll = 0;; poll++) begin
    host.apb_read(RegSchedLoad, value);
    if ((value & (SchedReady | SchedError)) == SchedReady && !value[0]) break;
    if (poll > 2000) $fatal(1, "the schedule did not reload, SCHED_LOAD 0x%08h", value);
    host.idle(16);
  end
  host.apb_check(RegIrqStatus, IrqSchedLoaded, IrqSchedLoaded);
  if (ram_word(RamSched, word) !== saved)
    sb.fail($sformatf("schedule word %0d still differs from the image after the reload", word));

  run_job(small_bg2(16'hd002), 1, 0);
  host.drain(300_000);
  finish_test();
endtask

task automatic run_cover_jc_test(input string name);
  case (name)
    "cover_withdraw": test_cover_withdraw();
    "cover_hd_retry": test_cover_hd_retry();
    "cover_unload_encode": test_cover_unload_encode();
    "cover_sched_ram": test_cover_sched_ram();
    default:          run_cover_close_test(name);
  endcase
endtask
