logic [MaxFlopWidth-1:0] poison_value;

// flops that the liveness probe can make unknown, only those of the classes that use it

`define MNC_TB_POISON(path) \
  if (name == `"path`") begin \
    poison_value = MaxFlopWidth'(path); \
    known = !$isunknown(poison_value[bit_index]); \
    if (poison) begin \
      poison_value[bit_index] = 1'bx; \
      force path = type(path)'(poison_value); \
      release path; \
    end \
    found = 1'b1; \
  end

`define MNC_TB_POISON_TMR(path) \
  `MNC_TB_POISON(path.u_copy0.value_q) \
  `MNC_TB_POISON(path.u_copy1.value_q) \
  `MNC_TB_POISON(path.u_copy2.value_q)

`define MNC_TB_POISON_SKID(path) \
  `MNC_TB_POISON(path.live_q) \
  `MNC_TB_POISON(path.main_copy_q) \
  `MNC_TB_POISON(path.main_par_q) \
  `MNC_TB_POISON(path.main_q) \
  `MNC_TB_POISON(path.spare_copy_q) \
  `MNC_TB_POISON(path.spare_par_q) \
  `MNC_TB_POISON(path.spare_q) \
  `MNC_TB_POISON_TMR(path.u_valid)

`define MNC_TB_POISON_STREAM(path) \
  `MNC_TB_POISON(path.acc_data_q) \
  `MNC_TB_POISON(path.acc_mask_q) \
  `MNC_TB_POISON(path.active_q) \
  `MNC_TB_POISON(path.cnt_q) \
  `MNC_TB_POISON(path.m_q) \
  `MNC_TB_POISON(path.pcount_q) \
  `MNC_TB_POISON(path.pend_q) \
  `MNC_TB_POISON(path.pop_q) \
  `MNC_TB_POISON(path.state_q) \
  `MNC_TB_POISON(path.taken_q) \
  `MNC_TB_POISON(path.u_beats.storage_q[0]) \
  `MNC_TB_POISON(path.u_beats.storage_q[1]) \
  `MNC_TB_POISON_TMR(path.u_beats.u_ptr) \
  `MNC_TB_POISON(path.u_run.pos_q) \
  `MNC_TB_POISON(path.u_run.queue_par_q) \
  `MNC_TB_POISON(path.u_run.queue_q) \
  `MNC_TB_POISON_TMR(path.u_run.u_ctl) \
  `MNC_TB_POISON(path.u_run.u_pos_shadow.value_q) \
  `MNC_TB_POISON(path.u_shadow.value_q) \
  `MNC_TB_POISON(path.used_q) \
  `MNC_TB_POISON(path.vals_q)

// reads one flop bit by name and, when poison is set, makes it unknown until its next write
task automatic flop_poison(input string name, input int unsigned bit_index, input bit poison,
                           output bit found, output bit known);
  found = 1'b0;
  known = 1'b0;
`ifndef MNC_TB_CODEC
`ifndef MNC_TB_NO_FLOP_TABLE
  `MNC_TB_POISON_SKID(u_dut.u_ratrec.u_llr_skid)
  `MNC_TB_POISON_SKID(u_dut.u_ratrec.u_harq_skid)
  `MNC_TB_POISON_SKID(u_dut.u_ratrec.u_wb_skid)
  `MNC_TB_POISON(u_dut.u_ratrec.split_q)
  `MNC_TB_POISON_TMR(u_dut.u_ratrec.u_split_valid)
  `MNC_TB_POISON_STREAM(u_dut.u_ratrec.u_engines.g_stream[0].u_stream)
  `MNC_TB_POISON_STREAM(u_dut.u_ratrec.u_engines.g_stream[1].u_stream)
  `MNC_TB_POISON_STREAM(u_dut.u_ratrec.u_engines.g_stream[2].u_stream)
  `MNC_TB_POISON_STREAM(u_dut.u_ratrec.u_engines.g_stream[3].u_stream)
  `MNC_TB_POISON_STREAM(u_dut.u_ratrec.u_engines.g_stream[4].u_stream)
  `MNC_TB_POISON_STREAM(u_dut.u_ratrec.u_engines.g_stream[5].u_stream)
  `MNC_TB_POISON_STREAM(u_dut.u_ratrec.u_engines.g_stream[6].u_stream)
  `MNC_TB_POISON_STREAM(u_dut.u_ratrec.u_engines.g_stream[7].u_stream)
  `MNC_TB_POISON(u_dut.u_ratrec.u_engines.err_q)
  `MNC_TB_POISON(u_dut.u_ratrec.u_engines.grant_en_q)
  `MNC_TB_POISON(u_dut.u_ratrec.u_engines.u_grant.storage_q[0])
  `MNC_TB_POISON(u_dut.u_ratrec.u_engines.u_grant.storage_q[1])
  `MNC_TB_POISON_TMR(u_dut.u_ratrec.u_engines.u_grant.u_ptr)
`endif
`endif
endtask

`undef MNC_TB_POISON
`undef MNC_TB_POISON_TMR
`undef MNC_TB_POISON_SKID
`undef MNC_TB_POISON_STREAM

// X at the outputs of rate recovery, and a running hash of its input handshakes since reset,
// kept only in the tests that use the probe
bit              live_probe_on;
bit              xwatch_on;
int unsigned     xwatch_lanes;
longint unsigned xwatch_cycle;
string           xwatch_what;
bit              xwatch_reads[$];
longint unsigned ratrec_input_hash;

initial begin
  live_probe_on = 1'b0;
  xwatch_on = 1'b0;
  xwatch_lanes = 0;
  xwatch_what = "";
  ratrec_input_hash = 0;
end

function automatic bit lanes_unknown(input logic [Cfg.ZMax-1:0][Cfg.ChWidth-1:0] data,
                                     input int unsigned lanes);
  for (int unsigned l = 0; l < lanes && l < Cfg.ZMax; l++) if ($isunknown(data[l])) return 1'b1;
  return 1'b0;
endfunction

always @(negedge clk) begin
  if (live_probe_on && !rst_n) begin
    ratrec_input_hash = 0;
    xwatch_reads.delete();
  end else if (live_probe_on) begin
    logic [23:0] handshakes;
    handshakes = {
      u_dut.u_ratrec.load_cmd_valid_i === 1'b1, u_dut.u_ratrec.load_cmd_ready_o === 1'b1,
      u_dut.u_ratrec.load_done_valid_o === 1'b1, u_dut.u_ratrec.load_done_ready_i === 1'b1,
      u_dut.u_ratrec.wb_cmd_valid_i === 1'b1, u_dut.u_ratrec.wb_cmd_ready_o === 1'b1,
      u_dut.u_ratrec.wb_done_valid_o === 1'b1, u_dut.u_ratrec.wb_done_ready_i === 1'b1,
      u_dut.u_ratrec.llr_req_valid_o === 1'b1, u_dut.u_ratrec.llr_req_ready_i === 1'b1,
      u_dut.u_ratrec.llr_data_valid_i === 1'b1, u_dut.u_ratrec.llr_data_ready_o === 1'b1,
      u_dut.u_ratrec.harq_req_valid_o === 1'b1, u_dut.u_ratrec.harq_req_ready_i === 1'b1,
      u_dut.u_ratrec.harq_data_valid_i === 1'b1, u_dut.u_ratrec.harq_data_ready_o === 1'b1,
      u_dut.u_ratrec.wb_req_valid_o === 1'b1, u_dut.u_ratrec.wb_req_ready_i === 1'b1,
      u_dut.u_ratrec.wb_data_valid_o === 1'b1, u_dut.u_ratrec.wb_data_ready_i === 1'b1,
      u_dut.u_ratrec.wb_resp_valid_i === 1'b1, u_dut.u_ratrec.wb_resp_ready_o === 1'b1,
      u_dut.u_ratrec.ch_rd_en_i === 1'b1, u_dut.u_ratrec.abort_job_i !== 2'b00
    };
    ratrec_input_hash = (ratrec_input_hash ^ 64'(handshakes)) * 64'h0000_0100_0000_01b3;

    xwatch_reads.push_back(u_dut.u_ratrec.ch_rd_en_i === 1'b1);
    if (xwatch_reads.size() > ChReadLatency + 1) void'(xwatch_reads.pop_front());
    if (xwatch_on && xwatch_what == "") begin
      if ($isunknown(u_dut.u_ratrec.load_done_valid_o) ||
          (u_dut.u_ratrec.load_done_valid_o === 1'b1 && $isunknown(u_dut.u_ratrec.load_done_o)))
        xwatch_what = "load_done";
      else if ($isunknown(u_dut.u_ratrec.wb_done_valid_o) ||
               (u_dut.u_ratrec.wb_done_valid_o === 1'b1 && $isunknown(u_dut.u_ratrec.wb_done_o)))
        xwatch_what = "wb_done";
      else if ($isunknown(u_dut.u_ratrec.wb_data_valid_o) ||
               (u_dut.u_ratrec.wb_data_valid_o === 1'b1 && $isunknown(u_dut.u_ratrec.wb_data_o)))
        xwatch_what = "wb_data";
      else if ($isunknown(u_dut.u_ratrec.err_o)) xwatch_what = "err";
      else if ($isunknown({u_dut.u_ratrec.llr_data_ready_o, u_dut.u_ratrec.harq_data_ready_o,
                           u_dut.u_ratrec.llr_req_valid_o, u_dut.u_ratrec.harq_req_valid_o,
                           u_dut.u_ratrec.wb_req_valid_o, u_dut.u_ratrec.wb_resp_ready_o,
                           u_dut.u_ratrec.load_cmd_ready_o, u_dut.u_ratrec.wb_cmd_ready_o,
                           u_dut.u_ratrec.idle_job_o}))
        xwatch_what = "handshake";
      else if (xwatch_reads.size() > ChReadLatency && xwatch_reads[0] &&
               ($isunknown(u_dut.u_ratrec.ch_rd_err_o) ||
                lanes_unknown(u_dut.u_ratrec.ch_rd_data_o, xwatch_lanes)))
        xwatch_what = "channel read";
      if (xwatch_what != "") xwatch_cycle = cycle;
    end
  end
end

// true in the cycles of the clean run in which rate recovery took an LLR or HARQ beat or sent a
// write-back beat within the last window cycles
longint unsigned last_beat_cycle;

function automatic bit beat_recent(input int unsigned window, input string streams);
  if ((has_prefix("llr", streams) &&
       u_dut.u_ratrec.llr_data_valid_i === 1'b1 && u_dut.u_ratrec.llr_data_ready_o === 1'b1) ||
      (has_prefix("harq", streams) &&
       u_dut.u_ratrec.harq_data_valid_i === 1'b1 && u_dut.u_ratrec.harq_data_ready_o === 1'b1) ||
      (has_prefix("wb", streams) &&
       u_dut.u_ratrec.wb_data_valid_o === 1'b1 && u_dut.u_ratrec.wb_data_ready_i === 1'b1)) begin
    last_beat_cycle = cycle;
  end
  return last_beat_cycle != 0 && cycle - last_beat_cycle <= 64'(window);
endfunction

// waits for the record of a job, or gives up after bound cycles
task automatic await_record(input mnc_tb_job job, input longint unsigned bound, output bit got,
                            output bit lost, output mnc_record_t rec);
  got  = 1'b0;
  lost = 1'b0;
  while (!got && cycle - job.push_cycle < bound) begin
    host.idle(32);
    take_record(got, lost, rec);
  end
endtask

// Class runs for data that live a few cycles. A probe run first makes a known bit of the class
// unknown. The bit is live when an X reaches an output of rate recovery or a channel-buffer
// write, or when the probe's job ends other than clean. A live bit is then flipped in a second
// run, which must end flagged. Both runs start from reset with the same job and a memory of fixed
// latency, in-order responses and no backpressure, and the hash of the unit's input handshakes
// at the upset must equal the probe's, or the pair is drawn again. Dead bits are drawn again.
task automatic test_upset_class_live(input upset_class_t upset_class, input int unsigned upsets,
                                     input int unsigned wdog);
  mnc_desc_t       desc;
  mnc_tb_job       job;
  mnc_record_t     rec;
  longint unsigned busy[$];
  longint unsigned duration;
  longint unsigned bound;
  upset_counts_t   last_counts;
  bit              got;
  bit              lost;
  int unsigned     landed;
  int unsigned     flagged_count;
  int unsigned     failures;
  int unsigned     dead;
  int unsigned     unknown_draws;
  int unsigned     diverged;
  int unsigned     probe_x;
  int unsigned     window;
  string           streams;
  string           prefix;

  // the beats that time the upsets, and optionally a narrower set of the class's flops
  // slice data leave within two cycles of their beat, engine data stay longer
  live_probe_on = 1'b1;
  window = upset_class.key == "ratrec_slices" ? 2 : 8;
  streams = "llr,harq,wb";
  prefix = "";
  void'($value$plusargs("live_window=%d", window));
  void'($value$plusargs("live_streams=%s", streams));
  if ($value$plusargs("upset_prefix=%s", prefix)) select_places("", prefix, "", "", upset_class.name);
  u_mem.set_fixed_latency(24);
  u_mem.set_backpressure(100, 100);
  u_mem.interleave = 1'b0;
  u_mem.in_order = 1'b1;

  // the job once without an upset, with no X at the unit's outputs
  seu_bring_up(wdog);
  read_upset_counts(last_counts);
  desc = job_at(upset_job(upset_class.job_kind, 16'h6000), 0);
  stage_input(desc, 0);
  if (desc.harq_combine) stage_harq(desc);
  save_job_input(desc);
  xwatch_lanes = int'(desc.zc);
  xwatch_what = "";
  xwatch_on = 1'b1;
  last_beat_cycle = 0;
  clear_writes();
  host.push_job(desc, 0, 1'b1, job);
  while (ring_write_cycles.size() == 0 && cycle - job.push_cycle < 2_000_000) begin
    if (beat_recent(window, streams)) busy.push_back(cycle - job.push_cycle);
    @(negedge clk);
  end
  host.drain(2_000_000);
  watch_writes = 1'b0;
  xwatch_on = 1'b0;
  if (ring_write_cycles.size() == 0) $fatal(1, "the job without an upset posted no record");
  if (xwatch_what != "") begin
    $fatal(1, "the job without an upset shows X at the rate-recovery %s at cycle %0d",
           xwatch_what, xwatch_cycle);
  end
  duration = ring_write_cycles[0] - job.push_cycle;
  $display("upset_class: job kind %0d takes %0d cycles without an upset, %0d cycles near a beat",
           upset_class.job_kind, duration, busy.size());
  if (busy.size() == 0) $fatal(1, "rate recovery took no beat of the job");
  sb.jobs.delete();
  sb.posted.delete();

  $assertoff(0, u_dut);
  bound = 2 * (64'(desc.num_cb) + 1) * 64'(8 + 7 * sb.retry_limit) * 64'(wdog) + 8;
  landed        = 0;
  flagged_count = 0;
  failures      = 0;
  dead          = 0;
  unknown_draws = 0;
  diverged      = 0;
  probe_x       = 0;
  for (int unsigned n = 0; landed < upsets; n++) begin
    upset_t          upset;
    upset_outcome_e  outcome;
    longint unsigned offset;
    longint unsigned probe_hash;
    bit              found;
    bit              known;
    bit              flagged;
    bit              retried;
    bit              good;
    string           detail;
    string           live_at;

    if (n >= 48 * upsets) begin
      sb.fail($sformatf("%0d probes gave only %0d live upsets (%0d dead, %0d on unknown bits, %0d diverged)",
                        n, landed, dead, unknown_draws, diverged));
      break;
    end
    offset = busy[$urandom_range(busy.size() - 1, 0)];
    desc.tag = 16'(16'h6100 + n);

    // probe: a known bit of the class made X, live when an X reaches the unit's outputs or the
    // job ends other than clean
    seu_bring_up(wdog);
    read_upset_counts(last_counts);
    restore_job_input();
    u_mem.clear_written();
    clear_writes();
    push_quiet(desc, 0, job);
    while (cycle - job.push_cycle < offset) @(negedge clk);
    known = 1'b0;
    for (int unsigned attempt = 0; attempt < 1000 && !known; attempt++) begin
      upset = draw_upset(draw_place());
      flop_poison(upset_places[upset.place].name, upset.bit_index, 1'b0, found, known);
      if (!found) $fatal(1, "no liveness probe for flop %s", upset_places[upset.place].name);
    end
    if (!known) begin
      unknown_draws++;
      $display("upset_class %0d: no known bit in 1000 draws at %0d cycles after the push", n,
               offset);
      sb.jobs.delete();
      sb.posted.delete();
      continue;
    end
    probe_hash  = ratrec_input_hash;
    upset.cycle = cycle;
    xwatch_what = "";
    xwatch_on   = 1'b1;
    flop_poison(upset_places[upset.place].name, upset.bit_index, 1'b1, found, known);
    got  = 1'b0;
    lost = 1'b0;
    while (xwatch_what == "" && !got && cycle - job.push_cycle < 4 * duration) begin
      host.idle(8);
      take_record(got, lost, rec);
    end
    xwatch_on = 1'b0;
    watch_writes = 1'b0;
    live_at = xwatch_what;
    if (live_at != "") begin
      live_at = {"X at the ", live_at};
    end else begin
      job.seen = 1;
      judge_upset(job, got, lost, rec, 4 * duration, last_counts, outcome, flagged, detail);
      if (outcome != UpsetCorrect || flagged) begin
        live_at = {"probe ", outcome.name(), flagged ? " and counted" : ""};
      end
    end
    sb.jobs.delete();
    sb.posted.delete();
    if (live_at == "") begin
      dead++;
      $display("upset_class %0d: %s, the probe changed nothing, drawn again", n,
               upset_text(upset));
      continue;
    end

    // the same upset as a flip, from the same state
    seu_bring_up(wdog);
    read_upset_counts(last_counts);
    restore_job_input();
    u_mem.clear_written();
    clear_writes();
    push_quiet(desc, 0, job);
    while (cycle - job.push_cycle < offset) @(negedge clk);
    if (ratrec_input_hash != probe_hash) begin
      diverged++;
      $display("upset_class %0d: the run diverged from its probe before %0d cycles, drawn again",
               n, offset);
      await_record(job, bound, got, lost, rec);
      watch_writes = 1'b0;
      sb.jobs.delete();
      sb.posted.delete();
      continue;
    end
    upset.cycle = cycle;
    apply_upset(upset);
    await_record(job, bound, got, lost, rec);
    watch_writes = 1'b0;
    job.seen = 1;
    if (!upset.held) sb.fail($sformatf("the injector did not reach %s", upset_text(upset)));
    judge_upset(job, got, lost, rec, bound, last_counts, outcome, flagged, detail);
    retried = got && !lost && rec.retries != job.model.record.retries;
    good = outcome inside {UpsetCorrect, UpsetFlagged} && (flagged || retried);
    landed++;
    if (has_prefix(live_at, "X at")) probe_x++;
    if (flagged || retried) flagged_count++;
    if (!good) failures++;
    $display("upset_class %0d: %s, %0d cycles after the push, live (%s): %s%s, %s, expected flagged",
             n, upset_text(upset), upset.cycle - job.push_cycle, live_at, outcome.name(),
             flagged ? " and counted" : "", detail);
    if (!good) begin
      sb.fail($sformatf("%s: live %s ended %s%s, expected flagged", upset_class.name,
                        upset_text(upset), outcome.name(), flagged ? " and counted" : ""));
    end
    if (got && rec.status inside {StatusFault, StatusDescLost}) begin
      host.apb_write(RegHaltClear, 32'h1);
      host.apb_write(RegIrqStatus, 32'h3f);
    end
    sb.jobs.delete();
    sb.posted.delete();
  end

  $display("upset_class: %s, %0d live upsets (%0d shown by an X at the outputs), %0d flagged, %0d not as expected, %0d dead draws, %0d draws found no known bit, %0d runs diverged from their probe",
           upset_class.name, landed, probe_x, flagged_count, failures, dead, unknown_draws,
           diverged);
endtask

// X written into a channel-buffer bank
for (genvar slot = 0; slot < 2; slot++) begin : g_xwatch_slot
  for (genvar bank = 0; bank < ChannelBanks; bank++) begin : g_xwatch_bank
    always @(negedge clk) begin
      if (xwatch_on && xwatch_what == "" &&
          u_dut.u_ratrec.u_buf.g_slot[slot].g_bank[bank].u_ram.wr_en_i === 1'b1 &&
          $isunknown(u_dut.u_ratrec.u_buf.g_slot[slot].g_bank[bank].u_ram.wr_data_i)) begin
        xwatch_what  = $sformatf("channel-buffer write of slot %0d bank %0d", slot, bank);
        xwatch_cycle = cycle;
      end
    end
  end
end
