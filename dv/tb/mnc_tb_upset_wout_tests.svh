// write bursts whose W beats are still to come, by AW address, oldest first, and the AW
// handshakes of each address since the test last cleared them
longint unsigned w_burst_addrs[$];
int unsigned     w_burst_sends[longint unsigned];

always @(posedge clk) begin
  if (!rst_n) begin
    w_burst_addrs.delete();
  end else begin
    if (axi_req.w_valid === 1'b1 && axi_resp.w_ready === 1'b1 && axi_req.w.last === 1'b1 &&
        w_burst_addrs.size() != 0) begin
      void'(w_burst_addrs.pop_front());
    end
    if (axi_req.aw_valid === 1'b1 && axi_resp.aw_ready === 1'b1) begin
      longint unsigned addr;
      addr = longint'(axi_req.aw.addr);
      w_burst_addrs.push_back(addr);
      w_burst_sends[addr] = w_burst_sends.exists(addr) ? w_burst_sends[addr] + 1 : 1;
    end
  end
end

// True while a W beat of a burst into [low, high] is presented and was not held at the last edge.
// A flip of a held head beat would change WDATA during its handshake, a known weakness that the
// memory model reports as a protocol error, so such cycles are left out.
// With again set, only a beat of a burst sent for the second time counts.
function automatic bit harq_beat_presented(input longint unsigned low, input longint unsigned high,
                                           input bit again);
  return axi_req.w_valid === 1'b1 && u_mem.w_stall_q !== 1'b1 && w_burst_addrs.size() != 0 &&
         w_burst_addrs[0] >= low && w_burst_addrs[0] <= high &&
         (!again || w_burst_sends[w_burst_addrs[0]] >= 2);
endfunction

// The offset in the queue storage of the presented beat's data, found by its value. False when
// the data is found at no offset or at more than one.
function automatic bit presented_data_at(input int unsigned width, output int unsigned offset);
  logic [4095:0] stored;
  int unsigned   found;
  stored = 4096'(u_dut.u_dma.u_wr.u_wout.g_plain_data.storage_q);
  found  = 0;
  offset = 0;
  for (int unsigned k = 0; k + $bits(axi_req.w.data) <= width; k++) begin
    if (stored[k+:$bits(axi_req.w.data)] === axi_req.w.data) begin
      found++;
      offset = k;
    end
  end
  return found == 1;
endfunction

// one combine job of the campaign's kind 2 in a slot, fresh input and HARQ bytes, judged clean
// when output, HARQ bytes and record equal the model
task automatic wout_clean_job(input int unsigned n, input int unsigned slot,
                              input longint unsigned bound, output bit clean,
                              output string detail);
  mnc_desc_t   desc;
  mnc_tb_job   job;
  mnc_record_t rec;
  bit          got;
  bit          lost;
  int unsigned wrong;
  int unsigned stray;
  string       differences;

  desc = job_at(upset_job(2, 16'(16'h9800 + n)), slot);
  stage_input(desc, 0);
  stage_harq(desc);
  u_mem.clear_written();
  push_quiet(desc, 0, job);
  await_record(job, bound, got, lost, rec);
  job.seen = 1;
  clean = 1'b0;
  if (!got) begin
    detail = $sformatf("no record within %0d cycles", bound);
  end else if (lost) begin
    detail = "record lost";
  end else begin
    compare_output(job, wrong, stray);
    differences = record_differences(job, rec);
    clean = wrong == 0 && stray == 0 && differences == "";
    detail = $sformatf("%s, %0d output or HARQ bytes wrong, %0d stray bytes, differs in:%s%s",
                       record_text(rec), wrong, stray, differences,
                       rec.corrected != 0 || rec.uncorrectable != 0 ||
                       32'(rec.retries) != 32'(job.model.record.retries) ?
                       ", counts an error or retry" : "");
  end
  clear_fault(got, lost, rec);
  host.apb_write(RegIrqStatus, 32'h3f);
  sb.jobs.delete();
  sb.posted.delete();
endtask

// Upsets of the DMA W output queue data while the HARQ write-back of a combine job is on AXI.
// Each run of the job takes one flip of a bit of the queue storage, at a cycle drawn from those
// of the upset-free run in which a HARQ W beat is presented, and is judged by the campaign rule.
// The first runs flip bit 92, whose flip in the codec flop campaign on an earlier RTL left the
// next combine job wrong. Later bits are drawn over the whole storage, and in every second run
// over the data bits of the presented beat where its value is found once, because most entries
// hold no beat to be sent. A clean combine job in another slot follows every run and must equal
// the model. A wrong end or follow-up is printed as a case, and the block is then reset and the
// clean job run once more.
//
// With +wout_slverr the first HARQ write burst of every run, the upset-free one included, takes
// one SLVERR, and the flip is aimed at a beat of the burst sent again. The DMA then ends the
// request with an error, so the job may end with FAULT, as the campaign's job on the earlier RTL
// did, and only its clean follow-up must equal the model.
task automatic test_upset_wout_harq();
  localparam string Queue = "u_dut.u_dma.u_wr.u_wout.g_plain_data.storage_q";
  localparam int unsigned CampaignBit = 92;
  localparam int unsigned CampaignRuns = 4;
  int unsigned     upsets;
  int unsigned     wdog;
  int              place;
  bit              slverr;
  longint unsigned busy[$];
  longint unsigned duration;
  longint unsigned bound;
  longint unsigned harq_low;
  longint unsigned harq_high;
  mnc_desc_t       desc;
  mnc_tb_job       job;
  upset_counts_t   last_counts;
  int unsigned     aw_start;
  int unsigned     clean_bursts;
  int unsigned     landed;
  int unsigned     unknown_bits;
  int unsigned     counted;
  int unsigned     resent;
  int unsigned     head_hits;
  int unsigned     faulted;
  int unsigned     failures;
  int unsigned     lasting;
  int unsigned     ends[upset_end_e];

  upsets = 24;
  void'($value$plusargs("upsets=%d", upsets));
  slverr = $test$plusargs("wout_slverr");
  wdog = 8192;
  init_upset_places();
  place = find_upset_place(Queue);
  if (place < 0) $fatal(1, "no flop place %s in the generated list", Queue);
  for (int e = EndCorrect; e <= EndHang; e++) ends[upset_end_e'(e)] = 0;
  seu_bring_up(wdog);
  read_upset_counts(last_counts);

  // the job once without an upset, with the cycles in which a HARQ W beat is presented
  desc = job_at(upset_job(2, 16'h9000), 0);
  stage_input(desc, 0);
  stage_harq(desc);
  save_job_input(desc);
  harq_low = harq_addr_of(desc);
  harq_high = store_end(desc);
  clear_writes();
  aw_start = u_mem.aw_count;
  w_burst_sends.delete();
  if (slverr) u_mem.inject_error(harq_low, harq_high, 1, 1'b0, 1'b1, AxiRespSlvErr);
  host.push_job(desc, 0, 1'b1, job);
  while (ring_write_cycles.size() == 0 && cycle - job.push_cycle < 2_000_000) begin
    if (harq_beat_presented(harq_low, harq_high, slverr)) busy.push_back(cycle - job.push_cycle);
    @(negedge clk);
  end
  host.drain(2_000_000);
  watch_writes = 1'b0;
  if (ring_write_cycles.size() == 0) $fatal(1, "the job without an upset posted no record");
  duration = ring_write_cycles[0] - job.push_cycle;
  clean_bursts = u_mem.aw_count - aw_start;
  $display("upset_wout_harq: HARQ region 0x%0h to 0x%0h%s, the job takes %0d cycles and %0d write bursts without an upset, a HARQ W beat%s is presented in %0d",
           harq_low, harq_high, slverr ? " with one SLVERR" : "", duration, clean_bursts,
           slverr ? " of the burst sent again" : "", busy.size());
  if (busy.size() == 0) $fatal(1, "no HARQ W beat was presented");
  sb.jobs.delete();
  sb.posted.delete();
  read_upset_counts(last_counts);

  $assertoff(0, u_dut);
  bound = 2 * (64'(desc.num_cb) + 1) * 64'(8 + 7 * sb.retry_limit) * 64'(wdog) + 8;
  landed       = 0;
  unknown_bits = 0;
  counted      = 0;
  resent       = 0;
  head_hits    = 0;
  faulted      = 0;
  failures     = 0;
  lasting      = 0;
  for (int unsigned n = 0; landed < upsets; n++) begin
    mnc_record_t     rec;
    upset_t          upset;
    upset_end_e      ending;
    bit              got;
    bit              lost;
    bit              flagged;
    bit              retried;
    bit              clean;
    bit              good;
    bit              late;
    bit              head;
    bit              aimed;
    bit              campaign;
    // static, because a Verilator build stops at its start on a null pointer where a wait
    // reads an automatic variable that a fork shares
    static bit       injected;
    longint unsigned offset;
    longint unsigned burst;
    int unsigned     bursts;
    string           detail;
    string           follow;
    string           stimulus;

    if (n >= 4 * upsets) begin
      sb.fail($sformatf("%0d runs gave only %0d upsets on known bits during a HARQ W beat", n,
                        landed));
      break;
    end
    campaign = !slverr && landed < CampaignRuns;
    upset.place     = place;
    upset.index     = upset_places[place].first;
    upset.copy      = 0;
    upset.word      = 0;
    upset.bit_index = campaign ? CampaignBit :
        $urandom_range(int'(upset_places[place].bits) - 1, 0);
    upset.held      = 1'b1;
    upset.known     = 1'b1;
    offset = slverr ? 64'($urandom_range(busy.size() - 1, 0)) :
        busy[$urandom_range(busy.size() - 1, 0)];
    restore_job_input();
    desc.tag = 16'(16'h9100 + n);
    u_mem.clear_written();
    u_mem.faults.delete();
    clear_writes();
    aw_start = u_mem.aw_count;
    w_burst_sends.delete();
    if (slverr) u_mem.inject_error(harq_low, harq_high, 1, 1'b0, 1'b1, AxiRespSlvErr);

    // the drawn cycle, or the next one with a HARQ W beat presented, before the record
    injected = 1'b0;
    late = 1'b0;
    head = 1'b0;
    aimed = 1'b0;
    burst = 0;
    push_quiet(desc, 0, job);
    fork
      begin
        logic [$bits(axi_req.w)-1:0] presented;
        // The burst sent again lasts a few cycles, whose timing moves with the memory's
        // latency, so after a SLVERR the offset counts its beats instead of cycles.
        if (slverr) begin
          for (longint unsigned beat = 0; beat < offset && ring_write_cycles.size() == 0;) begin
            if (harq_beat_presented(harq_low, harq_high, 1'b1)) beat++;
            @(negedge clk);
          end
        end else begin
          while (cycle - job.push_cycle < offset && ring_write_cycles.size() == 0) @(negedge clk);
        end
        while (!harq_beat_presented(harq_low, harq_high, slverr) &&
               ring_write_cycles.size() == 0) begin
          @(negedge clk);
        end
        if (ring_write_cycles.size() != 0) begin
          late = 1'b1;
        end else begin
          presented = axi_req.w;
          burst = w_burst_addrs[0];
          if (!campaign && (slverr || n % 2 == 1)) begin
            int unsigned offset_found;
            if (presented_data_at(int'(upset_places[place].bits), offset_found)) begin
              upset.bit_index = offset_found + $urandom_range($bits(axi_req.w.data) - 1, 0);
              aimed = 1'b1;
            end
          end
          upset.cycle = cycle;
          apply_upset(upset);
          @(posedge clk);
          head = axi_req.w !== presented;
        end
        injected = 1'b1;
      end
    join_none
    await_record(job, bound, got, lost, rec);
    wait (injected);
    watch_writes = 1'b0;
    job.seen = 1;
    bursts = u_mem.aw_count - aw_start;
    if (!late && !upset.held) sb.fail($sformatf("the injector did not reach %s", upset_text(upset)));
    judge_job(job, got, lost, rec, bound, last_counts, ending, flagged, detail);
    retried = got && !lost && rec.retries != job.model.record.retries;
    stimulus = late ? "no HARQ W beat before the record" :
        $sformatf("%s, %0d cycles after the push, W beat of the burst at 0x%0h%s%s%s",
                  upset_text(upset), upset.cycle - job.push_cycle, burst,
                  slverr ? " sent again after its SLVERR" : "",
                  aimed ? ", aimed at the presented beat's data" : "",
                  head ? ", the presented beat changed" : "");

    // a run whose flip found an unknown bit or no beat is drawn again, unless it went wrong
    if ((late || !upset.known) && ending inside {EndCorrect, EndRetried}) begin
      if (!upset.known) unknown_bits++;
      $display("upset_wout_harq %0d: %s, %s, drawn again", n, stimulus, end_text(ending));
      clear_fault(got, lost, rec);
      host.apb_write(RegIrqStatus, 32'h3f);
      read_upset_counts(last_counts);
      sb.jobs.delete();
      sb.posted.delete();
      continue;
    end
    landed++;
    if (got && !lost && rec.status == StatusFault) faulted++;
    clear_fault(got, lost, rec);
    host.apb_write(RegIrqStatus, 32'h3f);
    sb.jobs.delete();
    sb.posted.delete();

    // the clean follow-up job
    wout_clean_job(n, 1, bound, clean, follow);
    read_upset_counts(last_counts);
    if (ending == EndRetried) settle_end(ending, clean, detail);
    ends[ending]++;

    // A counted flip spoilt a beat, so its burst must have gone out again or the block was
    // retried, as the DMA chapter requires. After a SLVERR the request may end with an error,
    // which faults the job without a retry.
    good = clean && (ending inside {EndCorrect, EndRetried} || (slverr && ending == EndNoRetry));
    if (flagged) counted++;
    if (bursts > clean_bursts) resent++;
    if (head) head_hits++;
    if (!slverr && flagged && bursts <= clean_bursts && !retried) good = 1'b0;
    $display("upset_wout_harq %0d: %s: %s%s, %s, %0d write bursts against %0d; follow-up %s, %s",
             n, stimulus, end_text(ending), flagged ? " and counted" : "", detail, bursts,
             clean_bursts, clean ? "correct" : "WRONG", follow);
    if (!good) begin
      bit    again;
      string again_detail;
      string after_reset;
      failures++;
      if (!clean) lasting++;

      // the case, and whether a reset clears the fault
      seu_bring_up(wdog);
      read_upset_counts(last_counts);
      again = 1'b1;
      again_detail = "not run";
      if (!clean) wout_clean_job(n + 1000, 1, bound, again, again_detail);
      read_upset_counts(last_counts);
      after_reset = clean ? "not needed" : again ? "correct" : {"wrong, ", again_detail};
      $display("upset_wout_harq: CASE %0d: stimulus: combine job tag %h (BG2 Zc 20, C = 2, rv2, Qm 4, HARQ combine and store) from slot 0, %s; expected: %s with %0d output and HARQ bytes as the model, then a clean job of the same kind from slot 1 equal to the model; seen: %s%s, %s, %0d write bursts against %0d; follow-up %s; after a reset the clean job is %s",
               n, desc.tag, stimulus, record_text(job.model.record),
               job.model.out_bytes.size() + job.model.harq_out.size(), end_text(ending),
               flagged ? " and counted" : "", detail, bursts, clean_bursts, follow,
               after_reset);
      sb.fail($sformatf("%s: %s, follow-up %s", stimulus, end_text(ending),
                        clean ? "correct" : "wrong"));
    end else if (ending != EndCorrect) begin
      seu_bring_up(wdog);
      read_upset_counts(last_counts);
    end
  end

  print_ends(ends);
  $display("upset_wout_harq: %0d upsets, %0d counted, %0d with a burst sent again, %0d changed the presented beat, %0d jobs ended FAULT, %0d not as required, %0d wrong follow-up jobs, %0d drawn again on unknown bits",
           landed, counted, resent, head_hits, faulted, failures, lasting, unknown_bits);
  if (landed != 0 && counted == 0) sb.fail("no upset met a beat of the W output queue");
  if (slverr && faulted == 0) sb.fail("no upset after a SLVERR ended its request with an error");
  $asserton(0, u_dut);
endtask


// Runs of a job whose single upset the upset judge must class as flagged and retried. Under
// RETRY_LIMIT 0 one flip of the output stage's buffer input register, which costs one decode
// again, ends the job with FAULT and one retry. The follow-up then runs as in the class tests
// (rerun_job) and as in the campaign (probe_job), and must leave the end flagged and retried. A
// third run plants a write DECERR on the follow-up's output in the memory model, and the judge
// must then call the end a lasting fault.
task automatic test_upset_judge_retried();
  localparam string Input = "u_dut.u_crc.u_hd_buf.wr_bits_q";
  int unsigned     bits[3];
  int unsigned     wdog;
  mnc_desc_t       desc;
  mnc_tb_job       job;
  upset_counts_t   last_counts;
  longint unsigned bound;

  bits = '{0, 17, 5};
  wdog = 8192;
  seu_bring_up(wdog);
  init_upset_places();
  host.apb_write(RegRetryLimit, 32'd0);
  sb.retry_limit = 0;

  // the job once without an upset
  desc = job_at(upset_job(1, 16'h9a00), 0);
  stage_input(desc, 0);
  save_job_input(desc);
  host.push_job(desc, 0, 1'b1, job);
  host.drain(2_000_000);
  check_memory();
  read_upset_counts(last_counts);
  sb.jobs.delete();
  sb.posted.delete();
  if (job.model.record.retries != 0) $fatal(1, "the model predicts retries for the job");

  $assertoff(0, u_dut);
  bound = 2 * (64'(desc.num_cb) + 1) * 64'(8 + 7 * 2) * 64'(wdog) + 8;
  for (int unsigned run = 0; run < 3; run++) begin
    mnc_record_t rec;
    upset_end_e  ending;
    upset_end_e  expected;
    bit          got;
    bit          lost;
    bit          flagged;
    bit          clean;
    bit          logged;
    // static, because a Verilator build stops at its start on a null pointer where a wait
    // reads an automatic variable that a fork shares
    static bit   injected;
    string       detail;
    string       path;

    restore_job_input();
    desc.tag = 16'(16'h9a10 + run);
    u_mem.clear_written();
    push_quiet(desc, 0, job);
    injected = 1'b0;
    fork
      begin
        logic [1023:0] previous_write;
        while (u_dut.u_crc.u_hd_buf.u_ram.wr_en_i !== 1'b1 && cycle - job.push_cycle < bound)
          @(negedge clk);
        if (u_dut.u_crc.u_hd_buf.u_ram.wr_en_i === 1'b1) begin
          previous_write = 1024'(u_dut.u_crc.u_hd_buf.u_ram.wr_data_i);
          flip_flop_now(Input, bits[run]);
          @(posedge clk);
          if (1024'(u_dut.u_crc.u_hd_buf.u_ram.wr_data_i) === previous_write) begin
            sb.fail($sformatf("a flip of wr_bits_q bit %0d did not change the buffer write",
                              bits[run]));
          end
        end else begin
          sb.fail("no hard-decision buffer write seen");
        end
        injected = 1'b1;
      end
    join_none
    await_record(job, bound, got, lost, rec);
    wait (injected);
    job.seen = 1;
    judge_job(job, got, lost, rec, bound, last_counts, ending, flagged, detail);
    log_has(desc.tag, UnitFault, FaultRetries, logged);
    $display("judge_retried %0d: wr_bits_q bit %0d at the first buffer write: %s%s, %s, FAULT/RETRIES %s",
             run, bits[run], end_text(ending), flagged ? " and counted" : "", detail,
             logged ? "logged" : "not logged");
    if (ending != EndRetried) begin
      sb.fail($sformatf("run %0d ended %s (%s), expected flagged and retried", run,
                        end_text(ending), detail));
    end
    if (!got || lost || rec.status != StatusFault || rec.retries == 0 || !logged) begin
      sb.fail($sformatf("run %0d: expected FAULT with RETRIES and a FAULT/RETRIES log entry",
                        run));
    end
    clear_fault(got, lost, rec);
    sb.jobs.delete();
    sb.posted.delete();

    // the follow-up of the class tests, of the campaign, and one made wrong by the memory
    case (run)
      0: begin
        path = "rerun_job";
        rerun_job(desc, 16'h9a20, bound, clean);
        expected = EndRetried;
      end
      1: begin
        path = "probe_job";
        probe_job(1, 16'h0a21, wdog, bound, clean);
        expected = EndRetried;
      end
      default: begin
        path = "rerun_job with a write DECERR planted on its output";
        u_mem.inject_error(out_addr_of(desc), out_addr_of(desc) + 15, 1, 1'b0, 1'b1,
                           AxiRespDecErr);
        rerun_job(desc, 16'h9a22, bound, clean);
        expected = EndLasting;
      end
    endcase
    settle_end(ending, clean, detail);
    $display("judge_retried %0d: follow-up by %s %s: %s", run, path, clean ? "correct" : "wrong",
             end_text(ending));
    if (ending != expected) begin
      sb.fail($sformatf("run %0d: follow-up by %s gave %s, expected %s", run, path,
                        end_text(ending), end_text(expected)));
    end
    host.apb_write(RegHaltClear, 32'h1);
    host.apb_write(RegIrqStatus, 32'h3f);
    host.apb_write(RegLogCount, 32'h0);
    read_upset_counts(last_counts);
  end
  $asserton(0, u_dut);
endtask
