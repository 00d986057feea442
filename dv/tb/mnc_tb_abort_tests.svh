// idle report of one unit held low, forced on the net into job control rather than on the unit's
// port, because a released port variable keeps the forced value until the unit next writes it
task automatic hold_idle(input string unit, input bit hold);
  case (unit)
    "dma":
    if (hold) force u_dut.idle_dma = '0;
    else release u_dut.idle_dma;
    "ratrec":
    if (hold) force u_dut.idle_ratrec = '0;
    else release u_dut.idle_ratrec;
    "dec":
    if (hold) force u_dut.idle_dec = '0;
    else release u_dut.idle_dec;
    default: $fatal(1, "no idle report of unit %s, expected dma, ratrec or dec", unit);
  endcase
endtask

function automatic logic [1:0] unit_idle(input string unit);
  case (unit)
    "dma":    return u_dut.u_dma.idle_job_o;
    "ratrec": return u_dut.u_ratrec.idle_job_o;
    "dec":    return u_dut.u_dec.idle_job_o;
    default:  return 'x;
  endcase
endfunction

// The wait for idle after an abort, with the idle report of the DMA, rate recovery or the decoder
// (+idle_unit=dma, ratrec or dec) held low instead of the output stage's. A job faults on two read
// SLVERRs of its input. In round 0 the report stays low until the record, which must come 7 + L
// to 8 + L cycles after abort_job rises, with the RATREC/SLVERR entry of the fault and a
// FAULT/WATCHDOG entry. In round 1 it is released after 200 cycles, and the record must follow
// the release within the bound, with the RATREC/SLVERR entry and without the FAULT/WATCHDOG one.
// Round 2 repeats round 0 with a BG1 job of three blocks and HARQ_STORE whose third block faults
// while the second decodes and writes back under write responses 300 cycles late, and the unit
// must report work of the job at the abort. WDOG_LIMIT L is 4,000, above the decode time of a
// block. After each round the units must report idle, the halt is cleared and a clean job must
// equal the model.
task automatic test_abort_idle_unit();
  localparam int unsigned Limit = 4000;
  localparam int unsigned Hold = 200;
  localparam int unsigned BlockE = 1936;
  string           unit;
  mnc_desc_t       desc;
  mnc_tb_job       job;
  logic [31:0]     count;
  logic [31:0]     entry;
  bit              held;
  bit              fault_logged;
  bit              idle_logged;
  bit              seen_low;
  int unsigned     fault_cb;
  // static, because a Verilator build stops at its start on a null pointer where a wait
  // reads an automatic variable that a fork shares
  static longint unsigned abort_cycle;
  longint unsigned release_cycle;
  longint unsigned post_cycle;
  longint unsigned idle_cycle;
  longint unsigned own_cycle;
  logic [1:0]      aborted;
  logic [1:0]      own_idle;
  if (!$value$plusargs("idle_unit=%s", unit)) $fatal(1, "abort_idle_unit needs +idle_unit=NAME");
  bring_up();
  host.apb_write(RegWdogLimit, 32'(Limit));
  sb.wdog_limit = Limit;

  for (int unsigned round = 0; round < 3; round++) begin
    held = round != 1;
    host.apb_write(RegLogCount, 32'h0);
    if (round < 2) begin
      desc = job_at(small_bg2(16'(16'hb720 + 2 * round)), 2 * round);
      fault_cb = 0;
      stage_input(desc, 0);
    end else begin
      desc = job_at(make_desc(ModelBg1, 44, 22 * 44 - 16, 3, BlockE, 2, 0, 0, 8, 16'hb724), 4);
      desc.harq_store = 1'b1;
      fault_cb = 2;
      stage_input(desc, 1);
      u_mem.set_write_response_delay(300);
    end
    u_mem.inject_error(in_addr_of(desc) + 64'(fault_cb * BlockE * (round / 2)),
                       in_addr_of(desc) + 64'(fault_cb * BlockE * (round / 2)) + 15, 2, 1'b1, 1'b0,
                       AxiRespSlvErr);
    abort_cycle   = 0;
    release_cycle = 0;
    post_cycle    = 0;
    seen_low      = 1'b0;
    own_cycle     = 0;
    fork
      begin
        wait (u_dut.u_fault.abort_job_o !== '0 && !$isunknown(u_dut.u_fault.abort_job_o));
        abort_cycle = cycle;
        aborted = u_dut.u_fault.abort_job_o;
        own_idle = unit_idle(unit);
        hold_idle(unit, 1'b1);
        if (held) wait (u_dut.u_fault.record_valid_o === 1'b1);
        else repeat (Hold) @(negedge clk);
        release_cycle = cycle;
        hold_idle(unit, 1'b0);
      end
      begin
        wait (abort_cycle != 0);
        while (u_dut.u_fault.record_valid_o !== 1'b1) begin
          @(negedge clk);
          if ((u_dut.u_fault.idle_job_i & aborted) === 2'b00) seen_low = 1'b1;
        end
        post_cycle = cycle;
      end
      begin
        wait (abort_cycle != 0);
        while ((unit_idle(unit) & aborted) !== aborted) @(negedge clk);
        own_cycle = cycle;
      end
    join_none

    host.push_job(desc, 0, 1'b1, job);
    job.status       = StatusFault;
    job.check_fields = 1'b0;
    sb.release_data(job);
    host.drain(500_000);
    u_mem.clear_errors();
    u_mem.set_write_response_delay(0);

    // every unit idle again for the aborted job
    idle_cycle = cycle;
    while ((u_dut.u_fault.idle_job_i & aborted) !== aborted && cycle - idle_cycle < 100_000)
      @(negedge clk);
    if ((u_dut.u_fault.idle_job_i & aborted) !== aborted)
      sb.fail($sformatf("round %0d: the units never reported idle for the aborted job", round));
    $display("%s round %0d: %s idle %b at the abort of job %b, abort at %0d, own report idle at %0d, released at %0d, record at %0d, %s",
             run_name, round, unit, own_idle, aborted, abort_cycle, own_cycle, release_cycle,
             post_cycle, record_text(job.record));

    // the fault's own entry and the abort time-out entry
    fault_logged = 1'b0;
    idle_logged  = 1'b0;
    host.apb_read(RegLogCount, count);
    for (int unsigned i = 0; i < count[15:0] && i < Cfg.FaultLogDepth; i++) begin
      host.apb_read(RegLogEntry + 12'(4 * i), entry);
      $display("%s: log %0d kind %0d unit %0d cb %0d tag %h", run_name, i, entry[3:0], entry[7:4],
               entry[15:8], entry[31:16]);
      if (entry[31:16] != desc.tag) continue;
      if (entry[3:0] == FaultSlvErr && entry[7:4] == UnitRatrec && entry[15:8] == 8'(fault_cb))
        fault_logged = 1'b1;
      if (entry[3:0] == FaultWatchdog && entry[7:4] == UnitFault && entry[15:8] == CbNone)
        idle_logged = 1'b1;
    end

    if (abort_cycle == 0 || post_cycle == 0) begin
      sb.fail($sformatf("round %0d: the job was not aborted, or its record was not posted", round));
    end else if (held) begin
      if (post_cycle - abort_cycle > 8 + Limit || post_cycle - abort_cycle + 1 < 7 + Limit)
        sb.fail($sformatf("round %0d, %s held: record %0d cycles after the abort, expected %0d to %0d",
                          round, unit, post_cycle - abort_cycle, 7 + Limit, 8 + Limit));
      if (!idle_logged) sb.fail($sformatf("round %0d, %s held: no FAULT/WATCHDOG entry", round, unit));
    end else begin
      if (post_cycle < release_cycle || post_cycle - abort_cycle >= 7 + Limit)
        sb.fail($sformatf("%s released: record %0d cycles after the abort, released after %0d",
                          unit, post_cycle - abort_cycle, release_cycle - abort_cycle));
      if (idle_logged)
        sb.fail($sformatf("%s released within the bound: a FAULT/WATCHDOG entry", unit));
    end
    if (abort_cycle != 0 && !seen_low)
      sb.fail($sformatf("round %0d: job control never saw the idle report low", round));
    if (round == 2 && abort_cycle != 0 && (own_idle & aborted) !== 2'b00)
      sb.fail($sformatf("round 2: the %s reported no work of the job at the abort", unit));
    if (!fault_logged)
      sb.fail($sformatf("round %0d: no RATREC/SLVERR entry for block %0d", round, fault_cb));

    // a clean job after the halt is cleared
    host.apb_write(RegHaltClear, 32'h1);
    host.apb_check(RegStatus, 32'h0, StatusHalted);
    desc = job_at(small_bg2(16'(16'hb721 + 2 * round)), 2 * round + 1);
    stage_input(desc, 0);
    host.push(desc);
    host.drain(300_000);
  end
  finish_test();
endtask

// pushes into a full queue around its dispatches

bit              push_watch = 1'b0;
int unsigned     push_level;
bit              push_read_last;
bit              push_refusals   [$];
longint unsigned push_first      [$];
longint unsigned full_pop_cycles [$];

// Models the answer of every DESC_PUSH from its first access cycle. A push is refused when the
// queue is full at the start of that cycle, and in the cycle after a dispatch read the slot of
// the read entry still counts.
always @(posedge clk) begin
  bit pop;
  bit first;
  bit refuse;
  if (push_watch) begin
    pop = u_dut.u_regs.desc_req_i === 1'b1;
    first = apb_if.req.psel === 1'b1 && apb_if.req.penable === 1'b1 &&
        apb_if.req.pwrite === 1'b1 && apb_if.req.paddr == RegDescPush &&
        apb_if.resp.pready !== 1'b1;
    if (pop && push_level == Cfg.QueueDepth) full_pop_cycles.push_back(cycle);
    if (first) begin
      refuse = push_level + 32'(push_read_last) >= Cfg.QueueDepth;
      push_refusals.push_back(refuse);
      push_first.push_back(cycle);
      if (!refuse) push_level++;
    end
    if (pop) begin
      if (push_level == 0) sb.fail($sformatf("dispatch request at cycle %0d with no entry", cycle));
      else push_level--;
    end
    push_read_last = pop;
  end
end

// Fills one queue to its depth with dispatch off, turns dispatch on, and after a delay pushes
// into the queue with every APB transfer, or every second one with the tag rewritten in between.
// Every push answer must follow the full rule above, and every accepted push must post exactly
// one INVALID record, in sequence order, with its tag. The delays move the pushes across every
// cycle around the dispatch reads, and each offset from -2 to 3 cycles of a read of a full queue
// must be met by at least one push. No queue read may count a corrected or uncorrectable error.
task automatic test_queue_full_dispatch();
  localparam int unsigned Bursts[2] = '{16, 10};
  mnc_desc_t       desc;
  mnc_tb_job       job;
  logic [31:0]     rdata;
  logic [31:0]     value;
  bit              error;
  bit              refuse;
  bit              any_refused;
  int unsigned     queue;
  int unsigned     next_tag;
  int unsigned     pushed;
  int unsigned     refused;
  int unsigned     offset_pushes  [-2:3];
  int unsigned     offset_refused [-2:3];
  longint unsigned first;
  longint unsigned burst_first    [$];
  bit              burst_refused  [$];
  int              last_seq       [NumQueues];
  bring_up();
  foreach (offset_pushes[d]) begin
    offset_pushes[d]  = 0;
    offset_refused[d] = 0;
  end
  next_tag = 16'he000;
  pushed   = 0;
  refused  = 0;

  for (int unsigned mode = 0; mode < 2; mode++) begin
    for (int unsigned delay = 0; delay < 6; delay++) begin
      queue = (6 * mode + delay) % NumQueues;

      // fill with dispatch off, one tag per entry
      host.set_ctrl(1'b0, 1'b1);
      desc = invalid_desc(16'(next_tag));
      host.stage_desc(desc);
      for (int unsigned j = 0; j < Cfg.QueueDepth; j++) begin
        desc.tag = 16'(next_tag++);
        host.apb_write(RegDescStage, desc_word(desc, 0));
        host.apb_write(RegDescPush, 32'(queue));
        job = sb.predict(desc, queue, 1'b0);
        job.push_cycle = cycle;
      end
      host.apb_check(RegQueueStatus, 32'(Cfg.QueueDepth) << (8 * queue), 32'hffff_ffff);

      // dispatch on, then the pushes
      push_level     = Cfg.QueueDepth;
      push_read_last = 1'b0;
      push_refusals.delete();
      push_first.delete();
      full_pop_cycles.delete();
      burst_first.delete();
      burst_refused.delete();
      push_watch = 1'b1;
      host.set_ctrl(1'b1, 1'b1);
      host.idle(delay);
      any_refused = 1'b0;
      for (int unsigned i = 0; i < Bursts[mode]; i++) begin
        if (mode == 1 || i == 0) begin
          desc.tag = 16'(next_tag++);
          host.apb_write(RegDescStage, desc_word(desc, 0));
        end
        host.access(1'b1, RegDescPush, 32'(queue), 4'hf, rdata, error);
        if (push_refusals.size() == 0) $fatal(1, "a DESC_PUSH access was not seen by the model");
        refuse = push_refusals.pop_front();
        first  = push_first.pop_front();
        burst_first.push_back(first);
        burst_refused.push_back(error);
        if (error != refuse) begin
          sb.fail($sformatf("queue %0d push with first access cycle %0d %s, expected %s", queue,
                            first, error ? "refused" : "accepted", refuse ? "refused" : "accepted"));
        end
        if (error) begin
          any_refused = 1'b1;
          refused++;
        end else begin
          job = sb.predict(desc, queue, 1'b0);
          job.push_cycle = cycle;
          pushed++;
        end
      end
      host.idle(4);
      push_watch = 1'b0;

      // push offsets from the reads of a full queue
      foreach (full_pop_cycles[p]) begin
        foreach (burst_first[i]) begin
          longint signed d;
          d = longint'(burst_first[i]) - longint'(full_pop_cycles[p]);
          if (d >= -2 && d <= 3) begin
            offset_pushes[int'(d)]++;
            if (burst_refused[i]) offset_refused[int'(d)]++;
          end
        end
      end
      $display("%s: mode %0d delay %0d queue %0d, reads of the full queue at %p, pushes at %p, refused %p",
               run_name, mode, delay, queue, full_pop_cycles, burst_first, burst_refused);

      // overflow flags, sequence numbers, then every record
      host.apb_read(RegQueueStatus, value);
      if (value[8*queue+7] != any_refused)
        sb.fail($sformatf("QUEUE_STATUS 0x%08h, OVERFLOW of queue %0d expected %0d", value, queue,
                          any_refused));
      host.apb_check(RegIrqStatus, any_refused ? IrqQueueOverflow : 32'h0, IrqQueueOverflow);
      host.apb_write(RegQueueStatus, 32'h80 << (8 * queue));
      host.apb_write(RegIrqStatus, IrqQueueOverflow);
      host.apb_read(RegQueueSeq, value);
      if (value[8*queue+:8] != 8'(sb.next_seq[queue]))
        sb.fail($sformatf("QUEUE_SEQ of queue %0d is %0d after the pushes, expected %0d", queue,
                          value[8*queue+:8], sb.next_seq[queue]));
      host.drain(200_000);
      host.apb_check(RegQueueStatus, 32'h0, 32'h9f9f_9f9f);
    end
  end

  // records of each queue in sequence order, none missing
  foreach (last_seq[q]) last_seq[q] = -1;
  foreach (sb.posted[i]) begin
    int q;
    q = int'(sb.posted[i].queue);
    if (last_seq[q] >= 0 && int'(sb.posted[i].seq) != (last_seq[q] + 1) % 256)
      sb.fail($sformatf("queue %0d posted seq %0d after seq %0d", q, sb.posted[i].seq, last_seq[q]));
    last_seq[q] = int'(sb.posted[i].seq);
  end

  $display("%s: %0d pushes accepted, %0d refused during dispatch", run_name, pushed, refused);
  for (int d = -2; d <= 3; d++) begin
    $display("%s: offset %0d from a read of a full queue, %0d pushes, %0d refused", run_name, d,
             offset_pushes[d], offset_refused[d]);
    if (offset_pushes[d] == 0)
      sb.fail($sformatf("no push at offset %0d from a read of a full queue", d));
  end
  host.apb_check(RegEccQueue, 32'h0);
  finish_test();
endtask
