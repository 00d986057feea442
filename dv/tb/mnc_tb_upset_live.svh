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

`define MNC_TB_POISON_OUT(path) \
  `MNC_TB_POISON(path.g_plain_data.storage_q) \
  `MNC_TB_POISON_TMR(path.u_ptr)

`define MNC_TB_POISON_RESIDUE(path, client) \
  `MNC_TB_POISON(path.residue_q[client]) \
  `MNC_TB_POISON(path.residue_par_q[client]) \
  `MNC_TB_POISON(path.residue_check_q[client])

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
  `MNC_TB_POISON(u_dut.u_ratrec.split_copy_q)
  `MNC_TB_POISON(u_dut.u_ratrec.split_mismatch_q)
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
  `MNC_TB_POISON_OUT(u_dut.u_dma.u_rd.u_deliver.g_out[0].u_out)
  `MNC_TB_POISON_OUT(u_dut.u_dma.u_rd.u_deliver.g_out[1].u_out)
  `MNC_TB_POISON_OUT(u_dut.u_dma.u_rd.u_deliver.g_out[2].u_out)
  `MNC_TB_POISON_OUT(u_dut.u_dma.u_rd.u_deliver.g_out[3].u_out)
  `MNC_TB_POISON_OUT(u_dut.u_dma.u_wr.u_wout)
  `MNC_TB_POISON_RESIDUE(u_dut.u_dma.u_rd.u_deliver, 0)
  `MNC_TB_POISON_RESIDUE(u_dut.u_dma.u_rd.u_deliver, 1)
  `MNC_TB_POISON_RESIDUE(u_dut.u_dma.u_rd.u_deliver, 2)
  `MNC_TB_POISON_RESIDUE(u_dut.u_dma.u_rd.u_deliver, 3)
  `MNC_TB_POISON(u_dut.u_dma.u_rd.u_deliver.mem_word_q)
  `MNC_TB_POISON_TMR(u_dut.u_dma.u_rd.u_deliver.u_arb.u_last)
  `MNC_TB_POISON_TMR(u_dut.u_dma.u_rd.u_deliver.u_check)
  `MNC_TB_POISON_TMR(u_dut.u_dma.u_rd.u_deliver.u_late)
  `MNC_TB_POISON_TMR(u_dut.u_dma.u_rd.u_deliver.u_verify)
  `MNC_TB_POISON_TMR(u_dut.u_dma.u_rd.u_deliver.u_clients)
  `MNC_TB_POISON_TMR(u_dut.u_dma.u_rd.u_deliver.u_queue)
`endif
`endif
endtask

`undef MNC_TB_POISON
`undef MNC_TB_POISON_TMR
`undef MNC_TB_POISON_SKID
`undef MNC_TB_POISON_STREAM
`undef MNC_TB_POISON_OUT
`undef MNC_TB_POISON_RESIDUE

// X at the outputs of the unit under test (rate recovery or the DMA), and a running hash of its
// handshakes since reset, kept only in the tests that use the probe
bit              live_probe_on;
string           live_unit;
bit              xwatch_on;
int unsigned     xwatch_lanes;
longint unsigned xwatch_cycle;
string           xwatch_what;
bit              xwatch_reads[$];
longint unsigned live_input_hash;

initial begin
  live_probe_on = 1'b0;
  live_unit = "ratrec";
  xwatch_on = 1'b0;
  xwatch_lanes = 0;
  xwatch_what = "";
  live_input_hash = 0;
end

function automatic bit lanes_unknown(input logic [Cfg.ZMax-1:0][Cfg.ChWidth-1:0] data,
                                     input int unsigned lanes);
  for (int unsigned l = 0; l < lanes && l < Cfg.ZMax; l++) if ($isunknown(data[l])) return 1'b1;
  return 1'b0;
endfunction

function automatic bit dma_read_data_unknown();
  for (int unsigned c = 0; c < $bits(u_dut.u_dma.rd_data_valid_o); c++) begin
    if (u_dut.u_dma.rd_data_valid_o[c] === 1'b1 && $isunknown(u_dut.u_dma.rd_data_o[c]))
      return 1'b1;
  end
  return 1'b0;
endfunction

always @(negedge clk) begin
  if (live_probe_on && !rst_n) begin
    live_input_hash = 0;
    xwatch_reads.delete();
  end else if (live_probe_on && live_unit == "dma") begin
    bit [63:0] handshakes;
    handshakes = 64'({
      u_dut.u_dma.rd_req_valid_i, u_dut.u_dma.rd_req_ready_o,
      u_dut.u_dma.rd_data_valid_o, u_dut.u_dma.rd_data_ready_i,
      u_dut.u_dma.wr_req_valid_i, u_dut.u_dma.wr_req_ready_o,
      u_dut.u_dma.wr_data_valid_i, u_dut.u_dma.wr_data_ready_o,
      u_dut.u_dma.wr_resp_valid_o, u_dut.u_dma.wr_resp_ready_i,
      axi_req.ar_valid, axi_req.aw_valid, axi_req.w_valid, axi_req.r_ready, axi_req.b_ready,
      axi_resp.ar_ready, axi_resp.aw_ready, axi_resp.w_ready, axi_resp.r_valid, axi_resp.b_valid,
      u_dut.u_dma.abort_job_i
    });
    live_input_hash = (live_input_hash ^ handshakes) * 64'h0000_0100_0000_01b3;

    if (xwatch_on && xwatch_what == "") begin
      if ($isunknown(u_dut.u_dma.rd_data_valid_o)) xwatch_what = "read data valid";
      else if (dma_read_data_unknown()) xwatch_what = "read data";
      else if (axi_req.w_valid === 1'b1 && $isunknown(axi_req.w)) xwatch_what = "W beat";
      else if ($isunknown(u_dut.u_dma.err_o.valid) ||
               (u_dut.u_dma.err_o.valid === 1'b1 && $isunknown(u_dut.u_dma.err_o)))
        xwatch_what = "error event";
      else if ($isunknown({u_dut.u_dma.rd_req_ready_o, u_dut.u_dma.wr_req_ready_o,
                           u_dut.u_dma.wr_data_ready_o, u_dut.u_dma.wr_resp_valid_o,
                           u_dut.u_dma.idle_job_o, axi_req.ar_valid, axi_req.aw_valid,
                           axi_req.w_valid, axi_req.r_ready, axi_req.b_ready}))
        xwatch_what = "handshake";
      if (xwatch_what != "") xwatch_cycle = cycle;
    end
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
    live_input_hash = (live_input_hash ^ 64'(handshakes)) * 64'h0000_0100_0000_01b3;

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

// true in the cycles of the clean run in which rate recovery took an LLR or HARQ beat, sent a
// write-back beat, the DMA presented a read beat to a client or a W beat on AXI, within the last
// window cycles
longint unsigned last_beat_cycle;

function automatic bit beat_recent(input int unsigned window, input string streams);
  if ((has_prefix("llr", streams) &&
       u_dut.u_ratrec.llr_data_valid_i === 1'b1 && u_dut.u_ratrec.llr_data_ready_o === 1'b1) ||
      (has_prefix("harq", streams) &&
       u_dut.u_ratrec.harq_data_valid_i === 1'b1 && u_dut.u_ratrec.harq_data_ready_o === 1'b1) ||
      (has_prefix("wb", streams) &&
       u_dut.u_ratrec.wb_data_valid_o === 1'b1 && u_dut.u_ratrec.wb_data_ready_i === 1'b1) ||
      (has_prefix("dma", streams) && |u_dut.u_dma.rd_data_valid_o === 1'b1) ||
      (has_prefix("axi_w", streams) && axi_req.w_valid === 1'b1)) begin
    last_beat_cycle = cycle;
  end
  return last_beat_cycle != 0 && cycle - last_beat_cycle <= 64'(window);
endfunction

// true for a copy of a voted register
function automatic bit voted_copy(input string name);
  for (int i = 0; i + 7 <= name.len(); i++) if (name.substr(i, i + 6) == ".u_copy") return 1'b1;
  return 1'b0;
endfunction

// true for the entries of a DMA client output queue while its client sees no valid beat, which
// means that the queue is empty and every entry is written again before it is read
function automatic bit empty_output_queue(input string name);
  for (int unsigned c = 0; c < $bits(u_dut.u_dma.rd_data_valid_o); c++) begin
    if (name == $sformatf("u_dut.u_dma.u_rd.u_deliver.g_out[%0d].u_out.g_plain_data.storage_q", c))
      return u_dut.u_dma.rd_data_valid_o[c] !== 1'b1;
  end
  return 1'b0;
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
// unknown. The bit is live when an X reaches an output of the unit (rate recovery or the DMA) or
// a channel-buffer write, or when the probe's job ends other than clean. A live bit is then
// flipped in a second run. In rate recovery that run must end flagged. In the DMA read delivery
// it must end correct or flagged, and an upset in a word under SECDED (output queue entries and
// the realign residue) must also be counted or retried. In the W output queue it must end correct
// or flagged and counted, with more write bursts than the clean run or a retry. Both runs start from reset with the same
// job and a memory of fixed latency, in-order responses and no backpressure, and the hash of the
// unit's handshakes at the upset must equal the probe's, or the pair is drawn again. Dead bits
// are drawn again.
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
  int unsigned     outvoted_draws;
  int unsigned     window;
  string           streams;
  string           prefix;
  string           counted_words;
  int unsigned     aw_start;
  int unsigned     clean_bursts;
  int unsigned     bursts;

  // the beats that time the upsets, and optionally a narrower set of the class's flops
  // slice data leave within two cycles of their beat, engine data stay longer
  live_probe_on = 1'b1;
  live_unit = upset_class.unit == "dma" ? "dma" : "ratrec";
  window = upset_class.key == "ratrec_slices" ? 2 : live_unit == "dma" ? 0 : 8;
  streams = upset_class.key == "dma_wout" ? "axi_w" : live_unit == "dma" ? "dma" : "llr,harq,wb";
  prefix = "";
  void'($value$plusargs("live_window=%d", window));
  void'($value$plusargs("live_streams=%s", streams));
  if ($value$plusargs("upset_prefix=%s", prefix)) select_places("", prefix, "", "", upset_class.name);
  u_mem.set_fixed_latency(24);
  u_mem.set_backpressure(100, 100);
  u_mem.interleave = 1'b0;
  u_mem.in_order = 1'b1;

  // DMA words under SECDED, whose live upsets must be counted
  counted_words = "";
  for (int unsigned c = 0; c < 4; c++) begin
    string base;
    base = "u_dut.u_dma.u_rd.u_deliver.";
    counted_words = {counted_words, $sformatf("%sg_out[%0d].u_out.g_plain_data.,", base, c),
                     $sformatf("%sresidue_q[%0d],%sresidue_par_q[%0d],%sresidue_check_q[%0d],",
                               base, c, base, c, base, c)};
  end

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
  aw_start = u_mem.aw_count;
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
    $fatal(1, "the job without an upset shows X at the %s %s at cycle %0d", live_unit,
           xwatch_what, xwatch_cycle);
  end
  duration = ring_write_cycles[0] - job.push_cycle;
  clean_bursts = u_mem.aw_count - aw_start;
  $display("upset_class: job kind %0d takes %0d cycles and %0d write bursts without an upset, %0d cycles near a beat",
           upset_class.job_kind, duration, clean_bursts, busy.size());
  if (busy.size() == 0) $fatal(1, "the %s took no beat of the job", live_unit);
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
  outvoted_draws = 0;
  for (int unsigned n = 0; landed < upsets; n++) begin
    upset_t          upset;
    upset_outcome_e  outcome;
    upset_end_e      ending;
    longint unsigned offset;
    longint unsigned probe_hash;
    bit              found;
    bit              known;
    bit              flagged;
    bit              retried;
    bit              good;
    string           detail;
    string           live_at;
    string           expected;
    int unsigned     outvoted;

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
      if (live_unit == "dma" && empty_output_queue(upset_places[upset.place].name)) known = 1'b0;
    end
    if (!known) begin
      unknown_draws++;
      $display("upset_class %0d: no known bit to probe in 1000 draws at %0d cycles after the push",
               n, offset);
      sb.jobs.delete();
      sb.posted.delete();
      continue;
    end
    probe_hash  = live_input_hash;
    upset.cycle = cycle;
    xwatch_what = "";
    xwatch_on   = 1'b1;
    flop_poison(upset_places[upset.place].name, upset.bit_index, 1'b1, found, known);
    got  = 1'b0;
    lost = 1'b0;

    // An X in one voted copy of the DMA is gone once the copy reloads from the vote, so that
    // probe ends early when the copy reads known at three checks and no X reached the outputs.
    outvoted = 0;
    while (xwatch_what == "" && !got && cycle - job.push_cycle < 4 * duration && outvoted < 3)
    begin
      host.idle(8);
      take_record(got, lost, rec);
      if (live_unit == "dma" && voted_copy(upset_places[upset.place].name)) begin
        flop_poison(upset_places[upset.place].name, upset.bit_index, 1'b0, found, known);
        outvoted = known ? outvoted + 1 : 0;
      end
    end
    xwatch_on = 1'b0;
    watch_writes = 1'b0;
    live_at = xwatch_what;
    if (live_at != "") begin
      live_at = {"X at the ", live_at};
    end else if (outvoted >= 3) begin
      outvoted_draws++;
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
      $display("upset_class %0d: %s, %s, drawn again", n, upset_text(upset),
               outvoted >= 3 ? "outvoted, the copy known again and no X at the outputs" :
                               "the probe changed nothing");
      continue;
    end

    // the same upset as a flip, from the same state
    seu_bring_up(wdog);
    read_upset_counts(last_counts);
    restore_job_input();
    u_mem.clear_written();
    clear_writes();
    aw_start = u_mem.aw_count;
    push_quiet(desc, 0, job);
    while (cycle - job.push_cycle < offset) @(negedge clk);
    if (live_input_hash != probe_hash) begin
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
    judge_job(job, got, lost, rec, bound, last_counts, ending, flagged, detail);
    retried = got && !lost && rec.retries != job.model.record.retries;
    // a flagged, retried run stands when the same job then runs clean
    if (ending == EndRetried) begin
      bit clean;
      clear_fault(got, lost, rec);
      sb.jobs.delete();
      sb.posted.delete();
      rerun_job(desc, 16'(16'h6a00 + n), bound, clean);
      settle_end(ending, clean, detail);
    end
    outcome = outcome_of(ending);
    detail = {end_text(ending), ", ", detail};
    bursts = u_mem.aw_count - aw_start;
    good = outcome inside {UpsetCorrect, UpsetFlagged};
    if (live_unit != "dma") begin
      good &= flagged || retried;
      expected = "flagged and retried, or correct and counted";
    end else if (upset_class.key == "dma_wout") begin
      good &= flagged && (bursts > clean_bursts || retried);
      expected = "counted, with the burst sent again or the block retried";
    end else if (has_prefix(upset_places[upset.place].name, counted_words)) begin
      good &= flagged || retried;
      expected = "correct and counted, or flagged and retried";
    end else begin
      expected = "correct, or flagged and retried";
    end
    landed++;
    if (has_prefix(live_at, "X at")) probe_x++;
    if (flagged || retried) flagged_count++;
    if (!good) failures++;
    $display("upset_class %0d: %s, %0d cycles after the push, live (%s): %s%s, %s, %0d write bursts, expected %s",
             n, upset_text(upset), upset.cycle - job.push_cycle, live_at, outcome.name(),
             flagged ? " and counted" : "", detail, bursts, expected);
    if (!good) begin
      sb.fail($sformatf("%s: live %s ended %s%s, expected %s", upset_class.name,
                        upset_text(upset), outcome.name(), flagged ? " and counted" : "",
                        expected));
    end
    if (got && rec.status inside {StatusFault, StatusDescLost}) begin
      host.apb_write(RegHaltClear, 32'h1);
      host.apb_write(RegIrqStatus, 32'h3f);
    end
    sb.jobs.delete();
    sb.posted.delete();
  end

  $display("upset_class: %s, %0d live upsets (%0d shown by an X at the outputs), %0d flagged or counted, %0d not as expected, %0d dead draws (%0d of them outvoted), %0d draws found no known bit, %0d runs diverged from their probe",
           upset_class.name, landed, probe_x, flagged_count, failures, dead, outvoted_draws,
           unknown_draws, diverged);
  if (live_unit == "dma" && landed != 0 && flagged_count == 0)
    sb.fail($sformatf("no live upset in %s was counted or flagged", upset_class.name));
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
