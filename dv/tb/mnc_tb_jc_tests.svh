// two long jobs hold both job contexts while a queue 3 entry and then a queue 0 entry are pushed,
// and the queue 0 entry must be dispatched first once a context frees
task automatic test_priority_late();
  mnc_desc_t desc;
  int        low_at;
  int        high_at;
  bring_up();

  for (int unsigned j = 0; j < 2; j++) begin
    desc = make_desc(ModelBg1, 44, 22 * 44 - 16, 2, 2 * 22 * 44 + 6, 2, 0, 0, 8, 16'(16'hb100 + j));
    run_job(desc, j, j, 1);
  end
  if (sb.pending() != 2 || sb.records != 0) begin
    sb.fail("the two long jobs ended before the late pushes");
  end
  run_job(small_bg2(16'hb3), 2, 0, 3);
  run_job(small_bg2(16'hb0), 3, 1, 0);
  if (sb.records != 0) begin
    sb.fail("a record was posted before the late pushes were both done");
  end
  host.drain(2_000_000);

  low_at  = -1;
  high_at = -1;
  foreach (sb.posted[i]) begin
    if (sb.posted[i].desc.tag == 16'hb3) low_at = i;
    if (sb.posted[i].desc.tag == 16'hb0) high_at = i;
  end
  if (low_at < 0 || high_at < 0 || high_at > low_at) begin
    sb.fail($sformatf("queue 0 record at %0d, queue 3 record at %0d, expected queue 0 first",
                      high_at, low_at));
  end
  finish_test();
endtask

// a job faults on a bus error while the output stage is held busy for it, and the record must
// still be posted within the abort bound, with a FAULT/WATCHDOG entry in the fault log
task automatic test_abort_idle();
  localparam int unsigned Limit = 1000;
  mnc_desc_t       desc;
  mnc_tb_job       job;
  logic [31:0]     count;
  logic [31:0]     entry;
  bit              logged;
  longint unsigned abort_cycle;
  longint unsigned post_cycle;
  bring_up();
  host.apb_write(RegWdogLimit, 32'(Limit));
  host.apb_write(RegLogCount, 32'h0);
  sb.wdog_limit = Limit;
  desc = job_at(small_bg2(16'hb700), 0);
  stage_input(desc, 0);
  u_mem.inject_error(in_addr_of(desc), in_addr_of(desc) + 15, 2, 1'b1, 1'b0, AxiRespSlvErr);

  abort_cycle = 0;
  post_cycle  = 0;
  fork
    begin
      wait (u_dut.abort_job[0] === 1'b1);
      abort_cycle = cycle;
      force u_dut.idle_crc = 2'b00;
      wait (u_dut.record_valid === 1'b1);
      post_cycle = cycle;
      release u_dut.idle_crc;
    end
  join_none

  host.push_job(desc, 0, 1'b1, job);
  job.status       = StatusFault;
  job.check_fields = 1'b0;
  sb.release_data(job);
  host.drain(500_000);
  u_mem.clear_errors();

  if (abort_cycle == 0 || post_cycle == 0) begin
    sb.fail("the job was not aborted, or its record was not posted");
  end else if (post_cycle - abort_cycle > 8 + Limit) begin
    sb.fail($sformatf("record posted %0d cycles after the abort, bound %0d",
                      post_cycle - abort_cycle, 8 + Limit));
  end
  host.apb_read(RegLogCount, count);
  logged = 1'b0;
  for (int unsigned i = 0; i < count[15:0] && i < Cfg.FaultLogDepth; i++) begin
    host.apb_read(RegLogEntry + 12'(4 * i), entry);
    if (entry[3:0] == FaultWatchdog && entry[7:4] == UnitFault && entry[31:16] == 16'hb700) begin
      logged = 1'b1;
    end
  end
  if (!logged) sb.fail("no FAULT/WATCHDOG entry for the unit that stayed busy");
  finish_test();
endtask
