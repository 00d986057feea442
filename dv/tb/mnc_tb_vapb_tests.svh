// APB phase monitor
localparam int unsigned ApbIdle = 0;
localparam int unsigned ApbSetup = 1;
localparam int unsigned ApbFirst = 2;
localparam int unsigned ApbLater = 3;
localparam int unsigned ApbMonitorReports = 10;

bit              apb_watch;
int unsigned     apb_phase;
int unsigned     apb_last_phase;
longint unsigned apb_completed;
longint unsigned apb_edges;
longint unsigned apb_first_edge;
longint unsigned irq_change_edge;
bit              irq_armed;
bit              irq_target;
int unsigned     apb_monitor_errors;

initial begin
  apb_watch          = 1'b0;
  apb_phase          = ApbIdle;
  apb_last_phase     = ApbIdle;
  apb_completed      = 0;
  apb_edges          = 0;
  apb_first_edge     = 0;
  irq_change_edge    = 0;
  irq_armed          = 1'b0;
  irq_target         = 1'b0;
  apb_monitor_errors = 0;
end

function automatic void apb_monitor_fail(input string message);
  apb_monitor_errors++;
  if (apb_monitor_errors <= ApbMonitorReports) sb.fail(message);
endfunction

// PREADY is low in the first access cycle and high in every other cycle out of reset
always @(apb_if.cb) begin
  apb_edges++;
  if (apb_watch && rst_n === 1'b1) begin
    if (apb_if.req.psel !== 1'b1) apb_phase = ApbIdle;
    else if (apb_if.req.penable !== 1'b1) apb_phase = ApbSetup;
    else if (apb_last_phase == ApbSetup) apb_phase = ApbFirst;
    else apb_phase = ApbLater;
    if (apb_phase == ApbFirst && apb_if.cb.resp.pready !== 1'b0) begin
      apb_monitor_fail($sformatf(
                       "PREADY %b in the first access cycle at cycle %0d, address 0x%03h",
                       apb_if.cb.resp.pready,
                       cycle,
                       apb_if.req.paddr
                       ));
    end
    if (apb_phase != ApbFirst && apb_if.cb.resp.pready !== 1'b1) begin
      apb_monitor_fail($sformatf(
                       "PREADY %b in %s cycle at cycle %0d",
                       apb_if.cb.resp.pready,
                       apb_phase == ApbIdle ? "an idle" :
                                 apb_phase == ApbSetup ? "a setup" : "a later access",
                       cycle
                       ));
    end
    if (apb_phase == ApbLater && apb_last_phase != ApbFirst) begin
      apb_monitor_fail($sformatf("access phase longer than two cycles at cycle %0d", cycle));
    end
    if (apb_phase == ApbFirst) apb_first_edge = apb_edges;
    if (apb_phase == ApbLater) apb_completed++;
    apb_last_phase = apb_phase;
  end else begin
    apb_last_phase = ApbIdle;
  end
end

// The request changes only just after a falling edge, so a response change there means a path
// from the request to PRDATA or PSLVERR that does not go through a register.
always @(apb_if.resp.prdata or apb_if.resp.pslverr) begin
  if (apb_watch && rst_n === 1'b1 && clk === 1'b0) begin
    apb_monitor_fail($sformatf(
                     "PRDATA or PSLVERR changed while the clock was low at cycle %0d", cycle));
  end
end

// irq_o is sampled in mid-cycle, away from the edges
always @(negedge clk) begin
  if (irq_armed && irq === irq_target) begin
    irq_change_edge = apb_edges;
    irq_armed       = 1'b0;
  end
end

task automatic apb_watch_start(input int unsigned gap);
  host.set_noise(1'b1, gap);
  apb_last_phase = ApbIdle;
  apb_watch      = 1'b1;
endtask

task automatic apb_watch_report();
  $display("tb: APB monitor saw %0d transfers, %0d timing errors", apb_completed,
           apb_monitor_errors);
  if (apb_completed == 0) sb.fail("the APB monitor saw no transfer");
endtask

// register map expectations

localparam int unsigned NumRwRegs = 10;
localparam logic [11:0] RwAddrs[NumRwRegs] = '{
    RegCtrl,
    RegIrqEnable,
    RegIrqCoalesce,
    RegRetryLimit,
    RegWdogLimit,
    RegSchedBaseLo,
    RegSchedBaseHi,
    RegAlpha0,
    RegAlpha1,
    RegThresh
};
localparam logic [31:0] RwMasks[NumRwRegs] = '{
    32'h0000_0007,
    32'h0000_003f,
    32'hffff_001f,
    32'h0000_00ff,
    32'h00ff_ffff,
    32'hffff_ffff,
    32'h0000_00ff,
    32'hffff_ffff,
    32'hffff_ffff,
    32'h00ff_ffff
};
// descriptor bits of each staging word, the rest reserved
localparam logic [31:0] StageMasks[DescWords] = '{
    32'hffff_7fff,
    32'h0fff_ffff,
    32'h1fff_ffff,
    32'h0000_ffff,
    32'h00ff_ffff,
    32'h00ff_ffff,
    32'hffff_ffff,
    32'hffff_ffff,
    32'hffff_ffff,
    32'h00ff_ffff
};
localparam logic [11:0] RoAddrs[5] = '{RegId, RegVersion, RegCfgErr, RegQueueSeq, RegRingHead};
localparam logic [11:0] ClearAddrs[8] = '{
    RegIrqStatus,
    RegStatus,
    RegQueueStatus,
    RegEccQueue,
    RegEccRing,
    RegEccLog,
    RegTmrMismatch,
    RegLogCount
};

logic [31:0] regfile_value[logic [11:0]];
logic [31:0] regfile_mask [logic [11:0]];

function automatic bit in_ring_or_log(input logic [11:0] addr);
  return addr >= RegRingRecord && addr < RegLogEntry + 12'(4 * Cfg.FaultLogDepth);
endfunction

function automatic bit is_mapped(input logic [11:0] addr);
  if (addr[1:0] != 2'b00) return 1'b0;
  if (addr <= RegCfgErr) return 1'b1;
  if (addr == RegAlpha0 || addr == RegAlpha1 || addr == RegThresh) return 1'b1;
  if (addr >= RegEccQueue && addr <= RegTmrMismatch) return 1'b1;
  if (addr >= RegDescStage && addr <= RegDescStage + 12'(4 * (DescWords - 1))) return 1'b1;
  if (addr >= RegDescPush && addr <= RegQueueSeq) return 1'b1;
  if (addr >= RegRingHead && addr <= RegLogCount) return 1'b1;
  return in_ring_or_log(addr);
endfunction

function automatic logic [11:0] unmapped_addr();
  logic [11:0] addr;
  do addr = {10'($urandom()), 2'b00}; while (is_mapped(addr));
  return addr;
endfunction

function automatic logic [11:0] mapped_addr();
  logic [11:0] addr;
  do addr = {10'($urandom_range(12'h23c >> 2, 0)), 2'b00}; while (!is_mapped(addr));
  return addr;
endfunction

// the state after bring_up, with no job pushed
function automatic void regfile_init();
  regfile_value.delete();
  regfile_mask.delete();
  regfile_value[RegId]      = IdValue;
  regfile_value[RegVersion] = {Cfg.HasEncoder, 6'h0, 9'(Cfg.ZMax), 8'h1, 8'h0};
  foreach (ClearAddrs[i]) regfile_value[ClearAddrs[i]] = 32'h0;
  regfile_value[RegCfgErr]      = 32'h0;
  regfile_value[RegQueueSeq]    = 32'h0;
  regfile_value[RegRingHead]    = 32'h0;
  regfile_value[RegRingTail]    = 32'h0;
  regfile_value[RegHaltClear]   = 32'h0;
  regfile_value[RegDescPush]    = 32'h0;
  regfile_value[RegSchedLoad]   = SchedReady;
  regfile_value[RegCtrl]        = CtrlEnable | CtrlOverlap;
  regfile_value[RegIrqEnable]   = 32'h0;
  regfile_value[RegIrqCoalesce] = 32'h1;
  regfile_value[RegRetryLimit]  = 32'h2;
  regfile_value[RegWdogLimit]   = 32'h0010_0000;
  regfile_value[RegSchedBaseLo] = SchedAddr[31:0];
  regfile_value[RegSchedBaseHi] = 32'(SchedAddr[39:32]);
  regfile_value[RegAlpha0]      = Alpha0Reset;
  regfile_value[RegAlpha1]      = Alpha1Reset;
  regfile_value[RegThresh]      = ThreshReset;
  foreach (regfile_value[addr]) regfile_mask[addr] = 32'hffff_ffff;
  for (int unsigned w = 0; w < DescWords; w++) begin
    regfile_value[RegDescStage+12'(4*w)] = 32'h0;
    regfile_mask[RegDescStage+12'(4*w)]  = StageMasks[w];
  end
endfunction

function automatic bit thresh_ordered(input logic [31:0] value);
  return value[7:0] <= value[15:8] && value[15:8] <= value[23:16];
endfunction

// transfers with an expected end

task automatic expect_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, input bit refuse, input string what);
  logic [31:0] unused;
  bit          error;
  host.access(1'b1, addr, data, strb, unused, error);
  if (error != refuse) begin
    sb.fail($sformatf(
            "%s: write 0x%03h = 0x%08h with PSTRB %b %s, expected %s",
            what,
            addr,
            data,
            strb,
            error ? "ended with PSLVERR" : "was accepted",
            refuse ? "PSLVERR" : "no PSLVERR"
            ));
  end
endtask

task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected,
                           input logic [31:0] mask, input string what);
  logic [31:0] data;
  bit          error;
  host.access(1'b0, addr, 32'h0, 4'h0, data, error);
  if (error) sb.fail($sformatf("%s: read 0x%03h ended with PSLVERR", what, addr));
  else if ($isunknown(data) || (data & mask) != (expected & mask)) begin
    sb.fail($sformatf(
            "%s: read 0x%03h = 0x%08h, expected 0x%08h under mask 0x%08h",
            what,
            addr,
            data,
            expected,
            mask
            ));
  end
endtask

task automatic expect_read_error(input logic [11:0] addr, input string what);
  logic [31:0] data;
  bit          error;
  host.access(1'b0, addr, 32'h0, 4'h0, data, error);
  if (!error)
    sb.fail($sformatf("%s: read 0x%03h returned 0x%08h, expected PSLVERR", what, addr, data));
endtask

task automatic read_model(input logic [11:0] addr, input string what);
  if (!regfile_value.exists(addr)) $fatal(1, "no expected value for register 0x%03h", addr);
  expect_read(addr, regfile_value[addr], regfile_mask[addr], what);
endtask

function automatic logic [3:0] partial_strobe();
  return 4'($urandom_range(14, 0));
endfunction

function automatic logic [31:0] random_thresh(input bit ordered);
  logic [7:0] high;
  logic [7:0] low;
  logic [7:0] other;
  high  = 8'($urandom_range(255, 1));
  low   = 8'($urandom_range(int'(high) - 1, 0));
  other = 8'($urandom());
  if (ordered) return {8'($urandom()), high, high - 8'($urandom_range(int'(high - low), 0)), low};
  if ($urandom_range(1, 0)) return {8'($urandom()), other, low, high};
  return {8'($urandom()), low, high, 8'($urandom_range(int'(high), 0))};
endfunction

// a refused write changes nothing: the register, and the queues for a push
task automatic after_refused_write(input logic [11:0] addr, input string what);
  logic [11:0] aligned;
  aligned = {addr[11:2], 2'b00};
  if (regfile_value.exists(aligned)) read_model(aligned, {what, ", register after the refusal"});
  if (aligned == RegDescPush || aligned == RegSchedLoad || aligned == RegCtrl) begin
    read_model(RegQueueStatus, {what, ", QUEUE_STATUS after the refusal"});
    read_model(RegQueueSeq, {what, ", QUEUE_SEQ after the refusal"});
    read_model(RegSchedLoad, {what, ", SCHED_LOAD after the refusal"});
  end
endtask

// one random register operation, each write read back by the next transfer
task automatic regfile_step();
  int unsigned kind;
  logic [11:0] addr;
  logic [31:0] data;
  kind = $urandom_range(99, 0);
  if (kind < 30) begin
    int unsigned index;
    bit          refuse;
    index  = $urandom_range(NumRwRegs - 1, 0);
    addr   = RwAddrs[index];
    data   = $urandom();
    refuse = 1'b0;
    if (addr == RegThresh) begin
      data   = random_thresh($urandom_range(1, 0));
      refuse = !thresh_ordered(data);
    end
    expect_write(addr, data, 4'hf, refuse, "read-write register");
    if (!refuse) regfile_value[addr] = data & RwMasks[index];
    read_model(addr, refuse ? "THRESH after an order refusal" : "read-write register read back");
  end else if (kind < 40) begin
    int unsigned word;
    word = $urandom_range(DescWords - 1, 0);
    addr = RegDescStage + 12'(4 * word);
    data = $urandom();
    expect_write(addr, data, 4'hf, 1'b0, "staging word");
    regfile_value[addr] = data;
    read_model(addr, "staging word read back");
  end else if (kind < 50) begin
    addr = mapped_addr();
    data = (addr == RegDescPush) ?
        32'($urandom_range(3, 0)) : (addr == RegSchedLoad) ? SchedStart : $urandom();
    expect_write(addr, data, partial_strobe(), 1'b1, "partial strobe");
    after_refused_write(addr, "partial strobe");
  end else if (kind < 58) begin
    if ($urandom_range(3, 0) == 0) begin
      addr = RegRingRecord + 12'(4 * $urandom_range(4 * Cfg.RingDepth + Cfg.FaultLogDepth - 1, 0));
    end else begin
      addr = RoAddrs[$urandom_range(4, 0)];
    end
    expect_write(addr, $urandom(), 4'hf, 1'b1, "read-only register");
    after_refused_write(addr, "read-only register");
  end else if (kind < 66) begin
    addr = mapped_addr() | 12'($urandom_range(3, 1));
    if ($urandom_range(1, 0) || in_ring_or_log(addr)) begin
      data = (addr[11:2] == RegDescPush[11:2]) ?
          32'($urandom_range(3, 0)) : (addr[11:2] == RegSchedLoad[11:2]) ? SchedStart : $urandom();
      expect_write(addr, data, 4'hf, 1'b1, "unaligned address");
      after_refused_write(addr, "unaligned address");
    end else begin
      expect_read_error(addr, "unaligned address");
    end
  end else if (kind < 72) begin
    addr = unmapped_addr();
    if ($urandom_range(1, 0)) expect_write(addr, $urandom(), 4'hf, 1'b1, "unmapped address");
    else expect_read_error(addr, "unmapped address");
  end else if (kind < 84) begin
    case ($urandom_range(
        3, 0
    ))
      0: begin
        addr = ClearAddrs[$urandom_range(7, 0)];
        expect_write(addr, $urandom(), 4'hf, 1'b0, "clear register");
      end
      1: begin
        addr = RegHaltClear;
        expect_write(addr, $urandom(), 4'hf, 1'b0, "HALT_CLEAR while not halted");
      end
      2: begin
        addr = RegRingTail;
        data = 32'($urandom_range(1, 0) ? 0 : $urandom_range(31, 1));
        expect_write(addr, data, 4'hf, data != 0, "RING_TAIL with an empty ring");
      end
      default: begin
        addr = RegSchedLoad;
        expect_write(addr, $urandom() & ~SchedStart, 4'hf, 1'b0, "SCHED_LOAD without START");
      end
    endcase
    read_model(addr, "register read back after a write");
  end else begin
    do addr = mapped_addr(); while (!regfile_value.exists(addr));
    read_model(addr, "register read");
  end
  if (irq !== 1'b0) sb.fail($sformatf("irq_o %b with IRQ_STATUS clear", irq));
endtask

// Random register traffic under a noisy idle bus, back to back and then with gaps of up to four
// idle cycles, every read checked against the register map. The block then runs a job.
task automatic test_apb_regfile();
  int unsigned ops;
  ops = 200;
  void'($value$plusargs("apb_ops=%d", ops));
  bring_up();
  regfile_init();
  foreach (regfile_value[addr]) begin
    if (!in_ring_or_log(addr)) read_model(addr, "value after bring-up");
  end
  for (int unsigned gap = 0; gap <= 4; gap += 4) begin
    apb_watch_start(gap);
    for (int unsigned n = 0; n < ops; n++) regfile_step();
    host.idle(64);
    foreach (regfile_value[addr]) begin
      if (!in_ring_or_log(addr)) read_model(addr, "value after the round");
    end
  end

  // back to the settings of the scoreboard, then one job
  host.apb_write(RegSchedBaseLo, SchedAddr[31:0]);
  host.apb_write(RegSchedBaseHi, 32'(SchedAddr[39:32]));
  host.apb_write(RegIrqEnable, 32'h0);
  host.apb_write(RegIrqCoalesce, 32'h1);
  host.apb_write(RegRetryLimit, 32'h2);
  host.apb_write(RegWdogLimit, 32'h0010_0000);
  host.program_config();
  host.set_ctrl(1'b1, 1'b1);
  run_job(small_bg2(16'h5a01), 0, 0);
  host.drain(300_000);
  apb_watch_report();
  finish_test();
endtask

// write effects seen by the next transfer

function automatic logic [31:0] levels_word(input int unsigned levels[NumQueues],
                                            input bit overflow[NumQueues]);
  logic [31:0] word;
  word = '0;
  foreach (levels[q]) word[8*q+:8] = {overflow[q], 2'b00, 5'(levels[q])};
  return word;
endfunction

function automatic logic [31:0] seq_word();
  logic [31:0] word;
  foreach (sb.next_seq[q]) word[8*q+:8] = 8'(sb.next_seq[q]);
  return word;
endfunction

// DESC_PUSH, then QUEUE_STATUS and QUEUE_SEQ in the next two transfers
task automatic push_and_check(input mnc_desc_t desc, input int unsigned queue, input bit valid,
                              inout int unsigned levels[NumQueues], inout bit overflow[NumQueues],
                              input string what);
  mnc_tb_job job;
  bit        full;
  full = levels[queue] >= Cfg.QueueDepth;
  expect_write(RegDescPush, 32'(queue), 4'hf, full, what);
  if (full) overflow[queue] = 1'b1;
  else begin
    job = sb.predict(desc, queue, valid);
    job.push_cycle = cycle;
    levels[queue]++;
  end
  expect_read(RegQueueStatus, levels_word(levels, overflow), 32'hffff_ffff,
              {what, ", QUEUE_STATUS after the push"});
  expect_read(RegQueueSeq, seq_word(), 32'hffff_ffff, {what, ", QUEUE_SEQ right after the push"});
endtask

// reads the posted records, refuses tails past the head, and frees the records one at a time
task automatic collect_checking_tail();
  logic        [           31:0]       head;
  logic        [RecordWords-1:0][31:0] words;
  int unsigned                         count;
  int unsigned                         tail;
  tail = host.ring_tail;
  host.apb_read(RegRingHead, head);
  count = (int'(head[4:0]) - int'(tail) + RingPtrMod) % RingPtrMod;
  expect_read(RegRingTail, 32'(tail), 32'hffff_ffff, "RING_TAIL before the read-out");
  for (int unsigned i = 0; i < count; i++) begin
    for (int unsigned w = 0; w < RecordWords; w++) begin
      host.apb_read(RegRingRecord + 12'(16 * ((tail + i) % Cfg.RingDepth) + 4 * w), words[w]);
    end
    sb.check_record(record_of(words), cycle);
  end

  // 17 records past the tail is more than the ring can hold, whatever the head does meanwhile
  expect_write(RegRingTail, 32'((tail + Cfg.RingDepth + 1) % RingPtrMod), 4'hf, 1'b1,
               "RING_TAIL past the head");
  expect_read(RegRingTail, 32'(tail), 32'hffff_ffff, "RING_TAIL after a refused tail");
  if (count == 0) return;
  expect_write(RegRingTail, 32'((tail + 1) % RingPtrMod), partial_strobe(), 1'b1,
               "RING_TAIL with a partial strobe");
  expect_read(RegRingTail, 32'(tail), 32'hffff_ffff, "RING_TAIL after a partial strobe");
  expect_write(RegRingTail | 12'($urandom_range(3, 1)), 32'((tail + 1) % RingPtrMod), 4'hf, 1'b1,
               "RING_TAIL at an unaligned address");
  expect_read(RegRingTail, 32'(tail), 32'hffff_ffff, "RING_TAIL after an unaligned write");
  for (int unsigned i = 1; i <= count; i++) begin
    expect_write(RegRingTail, 32'((tail + i) % RingPtrMod), 4'hf, 1'b0, "RING_TAIL by one record");
    expect_read(RegRingTail, 32'((tail + i) % RingPtrMod), 32'hffff_ffff,
                "RING_TAIL right after its write");
  end
  host.ring_tail = (tail + count) % RingPtrMod;
endtask

// A write takes effect in its first access cycle, and irq_o is high while an enabled cause is
// set, so irq_o must change in the cycle after the first access cycle of the write.
task automatic write_moving_irq(input logic [11:0] addr, input logic [31:0] data, input bit level,
                                input string what);
  longint unsigned first;
  if (irq !== !level) sb.fail($sformatf("%s: irq_o %b before the write", what, irq));
  irq_target = level;
  irq_armed  = 1'b1;
  expect_write(addr, data, 4'hf, 1'b0, what);
  first = apb_first_edge;
  expect_read(RegIrqEnable, 32'h0, 32'h0, {what, ", a read to let irq_o settle"});
  if (irq_armed) begin
    irq_armed = 1'b0;
    sb.fail($sformatf("%s: irq_o %b after the write, expected %b", what, irq, level));
  end else if (irq_change_edge != first) begin
    sb.fail($sformatf(
            "%s: irq_o %b from %0d cycles after the first access cycle, expected 1",
            what,
            level,
            64'sd1 + longint'(irq_change_edge) - longint'(first)
            ));
  end
endtask

// an interrupt cause is set, refused clears keep it, and a clear is seen by the next read
task automatic clear_cause(input logic [31:0] cause, input string what);
  logic [31:0] enable;
  expect_read(RegIrqStatus, cause, cause, {what, " set"});
  if (irq !== 1'b1) sb.fail($sformatf("%s: irq_o %b with the cause set and enabled", what, irq));
  expect_write(RegIrqStatus, cause, partial_strobe(), 1'b1, {what, " clear with a partial strobe"});
  expect_read(RegIrqStatus, cause, cause, {what, " after a refused clear"});
  expect_write(RegIrqStatus | 12'($urandom_range(3, 1)), cause, 4'hf, 1'b1,
               {what, " clear, unaligned"});
  expect_read(RegIrqStatus, cause, cause, {what, " after an unaligned clear"});
  expect_write(RegIrqStatus, ~cause & 32'h3f, 4'hf, 1'b0, {what, ", other causes cleared"});
  expect_read(RegIrqStatus, cause, cause, {what, " after clearing the other causes"});
  if (irq !== 1'b1) sb.fail($sformatf("%s: irq_o %b after refused clears", what, irq));

  // masked and enabled again, then cleared
  host.apb_read(RegIrqEnable, enable);
  write_moving_irq(RegIrqEnable, enable & ~cause, 1'b0, {what, " masked"});
  write_moving_irq(RegIrqEnable, enable, 1'b1, {what, " enabled again"});
  write_moving_irq(RegIrqStatus, cause, 1'b0, {what, " cleared"});
  expect_read(RegIrqStatus, 32'h0, cause, {what, " after its clear"});
endtask

task automatic effects_round(input int unsigned round, input int unsigned gap);
  int unsigned        levels  [NumQueues];
  bit                 overflow[NumQueues];
  mnc_desc_t          desc;
  mnc_tb_job          job;
  logic        [31:0] value;
  logic        [15:0] tag;
  string              what;
  apb_watch_start(gap);
  foreach (levels[q]) begin
    levels[q]   = 0;
    overflow[q] = 1'b0;
  end
  tag = 16'(16'h5b00 + 16'h100 * round);

  // pushes with dispatch off, each seen by the next two reads
  host.set_ctrl(1'b0, 1'b1);
  host.apb_write(RegIrqStatus, 32'h3f);
  host.apb_write(RegIrqEnable, IrqFault | IrqQueueOverflow);
  desc = invalid_desc(tag);
  host.stage_desc(desc);
  for (int unsigned q = 0; q < NumQueues; q++) begin
    for (int unsigned j = 0; j <= q; j++) begin
      desc.tag = tag++;
      host.apb_write(RegDescStage, desc_word(desc, 0));
      push_and_check(desc, q, 1'b0, levels, overflow, "push");
      expect_read(RegStatus, StatusBusy, StatusBusy, "STATUS.BUSY with a queued descriptor");
    end
  end

  // two pushes in successive transfers
  expect_write(RegDescPush, 32'h2, 4'hf, 1'b0, "first of two successive pushes");
  job = sb.predict(desc, 2, 1'b0);
  job.push_cycle = cycle;
  expect_write(RegDescPush, 32'h2, 4'hf, 1'b0, "second of two successive pushes");
  job = sb.predict(desc, 2, 1'b0);
  job.push_cycle = cycle;
  levels[2] += 2;
  expect_read(RegQueueStatus, levels_word(levels, overflow), 32'hffff_ffff,
              "QUEUE_STATUS right after two pushes");
  expect_read(RegQueueSeq, seq_word(), 32'hffff_ffff, "QUEUE_SEQ right after two pushes");
  for (int unsigned w = 0; w < DescWords; w++) begin
    expect_read(RegDescStage + 12'(4 * w), desc_word(desc, w), StageMasks[w],
                "staging word after the pushes");
  end

  // refused writes that change nothing
  expect_write(RegDescPush, 32'h1, partial_strobe(), 1'b1, "DESC_PUSH with a partial strobe");
  expect_read(RegQueueStatus, levels_word(levels, overflow), 32'hffff_ffff,
              "QUEUE_STATUS after a refused push");
  expect_read(RegQueueSeq, seq_word(), 32'hffff_ffff, "QUEUE_SEQ after a refused push");
  expect_write(RegDescPush | 12'($urandom_range(3, 1)), 32'h1, 4'hf, 1'b1,
               "DESC_PUSH at an unaligned address");
  expect_read(RegQueueStatus, levels_word(levels, overflow), 32'hffff_ffff,
              "QUEUE_STATUS after an unaligned push");
  expect_read(RegQueueSeq, seq_word(), 32'hffff_ffff, "QUEUE_SEQ after an unaligned push");
  expect_write(RegQueueSeq, $urandom(), 4'hf, 1'b1, "QUEUE_SEQ write");
  expect_read(RegQueueSeq, seq_word(), 32'hffff_ffff, "QUEUE_SEQ after its write");
  expect_write(RegRingHead, 32'h5, 4'hf, 1'b1, "RING_HEAD write");
  expect_read(RegRingHead, 32'(host.ring_tail), 32'hffff_ffff, "RING_HEAD after its write");
  expect_write(RegId, $urandom(), 4'hf, 1'b1, "ID write");
  expect_read(RegId, IdValue, 32'hffff_ffff, "ID after its write");
  expect_write(RegCfgErr, 32'hffff_ffff, 4'hf, 1'b1, "CFG_ERR write");
  expect_read(RegCfgErr, 32'h0, 32'hffff_ffff, "CFG_ERR after its write");
  expect_write(RegCtrl, CtrlEnable | CtrlOverlap, partial_strobe(), 1'b1,
               "CTRL with a partial strobe");
  expect_read(RegCtrl, CtrlOverlap, 32'hffff_ffff, "CTRL after a partial strobe");
  expect_write(RegCtrl | 12'($urandom_range(3, 1)), CtrlEnable | CtrlOverlap, 4'hf, 1'b1,
               "CTRL at an unaligned address");
  expect_read(RegCtrl, CtrlOverlap, 32'hffff_ffff, "CTRL after an unaligned write");
  expect_read(RegQueueStatus, levels_word(levels, overflow), 32'hffff_ffff,
              "QUEUE_STATUS after refused CTRL writes");

  // threshold order
  expect_write(RegThresh, 32'h0040_5060, 4'hf, 1'b1, "THRESH with T0 above T1");
  expect_read(RegThresh, ThreshReset, 32'hffff_ffff, "THRESH after an order refusal");
  expect_write(RegThresh, 32'h0030_4010, 4'hf, 1'b1, "THRESH with T1 above T2");
  expect_read(RegThresh, ThreshReset, 32'hffff_ffff, "THRESH after an order refusal");
  expect_write(RegThresh, 32'h0050_5050, 4'hf, 1'b0, "THRESH with equal thresholds");
  expect_read(RegThresh, 32'h0050_5050, 32'hffff_ffff, "THRESH right after its write");
  expect_write(RegThresh, 32'h0011_2233, partial_strobe(), 1'b1, "THRESH with a partial strobe");
  expect_read(RegThresh, 32'h0050_5050, 32'hffff_ffff, "THRESH after a partial strobe");
  expect_write(RegThresh, ThreshReset, 4'hf, 1'b0, "THRESH back to reset");
  expect_read(RegThresh, ThreshReset, 32'hffff_ffff, "THRESH right after its write");

  // a full queue refuses the push and flags it
  desc.tag = tag++;
  host.apb_write(RegDescStage, desc_word(desc, 0));
  while (levels[1] < Cfg.QueueDepth) begin
    desc.tag = tag++;
    host.apb_write(RegDescStage, desc_word(desc, 0));
    push_and_check(desc, 1, 1'b0, levels, overflow, "push towards a full queue");
  end
  push_and_check(desc, 1, 1'b0, levels, overflow, "push to a full queue");
  expect_read(RegIrqStatus, IrqQueueOverflow, IrqQueueOverflow,
              "IRQ_STATUS.QUEUE_OVERFLOW right after a refused push");
  push_and_check(desc, 1, 1'b0, levels, overflow, "second push to a full queue");
  desc.tag = tag++;
  host.apb_write(RegDescStage, desc_word(desc, 0));
  push_and_check(desc, 3, 1'b0, levels, overflow, "push to another queue beside a full one");

  // overflow flags, W1C
  expect_write(RegQueueStatus, 32'h0000_8000, partial_strobe(), 1'b1,
               "QUEUE_STATUS clear with a partial strobe");
  expect_read(RegQueueStatus, levels_word(levels, overflow), 32'hffff_ffff,
              "QUEUE_STATUS after a refused clear");
  expect_write(RegQueueStatus, 32'h7f7f_7f7f, 4'hf, 1'b0, "QUEUE_STATUS write of zeros to flags");
  expect_read(RegQueueStatus, levels_word(levels, overflow), 32'hffff_ffff,
              "QUEUE_STATUS after writing its level bits");
  expect_write(RegQueueStatus, 32'h0000_8000, 4'hf, 1'b0, "QUEUE_STATUS clear");
  overflow[1] = 1'b0;
  expect_read(RegQueueStatus, levels_word(levels, overflow), 32'hffff_ffff,
              "QUEUE_STATUS right after its clear");
  clear_cause(IrqQueueOverflow, "IRQ_STATUS.QUEUE_OVERFLOW");

  // dispatch, then the ring read out with tail checks as the records come
  host.set_ctrl(1'b1, 1'b1);
  for (int unsigned poll = 0; sb.pending() != 0; poll++) begin
    if (poll > 2000) begin
      sb.fail($sformatf("%0d invalid jobs did not post", sb.pending()));
      break;
    end
    collect_checking_tail();
    host.idle(16);
  end
  foreach (levels[q]) levels[q] = 0;
  expect_read(RegQueueStatus, levels_word(levels, overflow), 32'hffff_ffff,
              "QUEUE_STATUS after the queues drained");

  // a job that faults: halt, fault cause and log, each cleared
  desc = job_at(small_bg2(tag++), 2 + round);
  stage_input(desc, 0);
  u_mem.inject_error(in_addr_of(desc), in_addr_of(desc) + 4095, 1, 1'b1, 1'b0, AxiRespDecErr);
  host.push_job(desc, 0, 1'b1, job);
  job.status = StatusFault;
  job.check_fields = 1'b0;
  sb.release_data(job);
  for (int unsigned poll = 0; sb.pending() != 0; poll++) begin
    if (poll > 5000) begin
      sb.fail("the faulting job did not post");
      break;
    end
    collect_checking_tail();
    host.idle(32);
  end
  u_mem.clear_errors();
  expect_read(RegStatus, StatusHalted, StatusHalted | StatusBusy, "STATUS after the fault");
  host.apb_read(RegLogCount, value);
  if (value[15:0] == 16'd0 || 32'(value[19:16]) != 32'(value[15:0]) % Cfg.FaultLogDepth) begin
    sb.fail($sformatf("LOG_COUNT 0x%08h after a fault logged from a cleared log", value));
  end
  expect_read(RegLogEntry, 32'(desc.tag) << 16, 32'hffff_0000, "tag of the first log entry");
  expect_write(RegLogCount, 32'h0, partial_strobe(), 1'b1, "LOG_COUNT with a partial strobe");
  expect_read(RegLogCount, value, 32'hffff_ffff, "LOG_COUNT after a partial strobe");
  expect_write(RegLogCount | 12'($urandom_range(3, 1)), 32'h0, 4'hf, 1'b1,
               "LOG_COUNT at an unaligned address");
  expect_read(RegLogCount, value, 32'hffff_ffff, "LOG_COUNT after an unaligned write");
  expect_write(RegLogCount, $urandom(), 4'hf, 1'b0, "LOG_COUNT clear");
  expect_read(RegLogCount, 32'h0, 32'hffff_ffff, "LOG_COUNT right after its clear");
  expect_write(RegHaltClear, 32'h1, partial_strobe(), 1'b1, "HALT_CLEAR with a partial strobe");
  expect_read(RegStatus, StatusHalted, StatusHalted, "STATUS.HALTED after a refused clear");
  expect_write(RegHaltClear | 12'($urandom_range(3, 1)), 32'h1, 4'hf, 1'b1,
               "HALT_CLEAR at an unaligned address");
  expect_read(RegStatus, StatusHalted, StatusHalted, "STATUS.HALTED after an unaligned clear");
  expect_write(RegHaltClear, 32'hffff_fffe, 4'hf, 1'b0, "HALT_CLEAR with CLEAR zero");
  expect_read(RegStatus, StatusHalted, StatusHalted, "STATUS.HALTED after a write of zero");
  expect_write(RegHaltClear, 32'h1, 4'hf, 1'b0, "HALT_CLEAR");
  expect_read(RegStatus, 32'h0, 32'hffff_ffff, "STATUS right after HALT_CLEAR");
  clear_cause(IrqFault, "IRQ_STATUS.FAULT");
  expect_read(RegEccQueue, 32'h0, 32'hffff_ffff, "ECC_QUEUE without upsets");
  expect_read(RegEccRing, 32'h0, 32'hffff_ffff, "ECC_RING without upsets");
  expect_read(RegEccLog, 32'h0, 32'hffff_ffff, "ECC_LOG without upsets");
  expect_read(RegTmrMismatch, 32'h0, 32'hffff_ffff, "TMR_MISMATCH without upsets");
  host.apb_write(RegIrqStatus, 32'h3f);
endtask

// Every write is followed at once by a read that must show its effect: pushes in QUEUE_STATUS and
// QUEUE_SEQ, refusals of a full queue, of read-only registers, unaligned addresses and partial
// strobes, the THRESH order, RING_TAIL, LOG_COUNT, HALT_CLEAR and interrupt clears. One round runs
// back to back and one with gaps, both under a noisy idle bus.
task automatic test_apb_effects();
  bring_up();
  effects_round(0, 0);
  effects_round(1, 3);
  check_queue_order();
  apb_watch_report();
  finish_test();
endtask

// A queue filled to its depth while two jobs run, the refused push, then the queue drained by
// dispatch while pushes go on, past sequence number 255. The records must carry the pushes'
// sequence numbers in order for each queue.
function automatic void check_queue_order();
  int last[NumQueues];
  foreach (last[q]) last[q] = -1;
  foreach (sb.posted[i]) begin
    int unsigned q;
    q = sb.posted[i].queue;
    if (last[q] >= 0 && int'(sb.posted[i].seq) != (last[q] + 1) % 256) begin
      sb.fail($sformatf(
              "queue %0d record with sequence number %0d after %0d", q, sb.posted[i].seq, last[q]));
    end
    last[q] = int'(sb.posted[i].seq);
  end
endfunction

task automatic stage_valid_job(input int unsigned slot, input logic [15:0] tag,
                               output mnc_desc_t desc);
  desc = job_at(small_bg2(tag), slot);
  stage_input(desc, 0);
  host.stage_desc(desc);
endtask

task automatic test_apb_queue_fill();
  localparam int unsigned FillQueue = 2;
  int unsigned        levels  [NumQueues];
  bit                 overflow[NumQueues];
  mnc_desc_t          desc;
  mnc_desc_t          filler;
  mnc_tb_job          job;
  logic        [31:0] value;
  logic        [15:0] tag;
  int unsigned        slot;
  int unsigned        pushes;
  int unsigned        refused;
  int unsigned        target;
  target = 300;
  void'($value$plusargs("apb_pushes=%d", target));
  bring_up();
  apb_watch_start(2);
  host.apb_write(RegIrqStatus, 32'h3f);
  host.apb_write(RegIrqEnable, IrqQueueOverflow);
  foreach (levels[q]) begin
    levels[q]   = 0;
    overflow[q] = 1'b0;
  end
  tag  = 16'h5c00;
  slot = 0;

  // two jobs dispatched whose writes are held, so both run through the fill
  u_mem.set_write_hold(1'b1);
  for (int unsigned j = 0; j < 2; j++) begin
    stage_valid_job(slot, tag, desc);
    slot++;
    tag++;
    host.apb_write(RegDescPush, 32'h0);
    job = sb.predict(desc, 0, 1'b1);
    job.push_cycle = cycle;
  end
  for (int unsigned poll = 0;; poll++) begin
    host.apb_read(RegQueueStatus, value);
    if (value == 32'h0) break;
    if (poll > 1000)
      $fatal(1, "the two first jobs were not dispatched: QUEUE_STATUS 0x%08h", value);
    host.idle(8);
  end
  host.set_ctrl(1'b0, 1'b1);

  // fill, with a job that runs at every fourth entry
  filler = invalid_desc(tag);
  for (int unsigned j = 0; j < Cfg.QueueDepth; j++) begin
    if (j % 4 == 1) begin
      stage_valid_job(slot, tag, desc);
      slot++;
      tag++;
      push_and_check(desc, FillQueue, 1'b1, levels, overflow, "fill");
      host.stage_desc(filler);
    end else begin
      filler.tag = tag++;
      host.apb_write(RegDescStage, desc_word(filler, 0));
      push_and_check(filler, FillQueue, 1'b0, levels, overflow, "fill");
    end
  end
  expect_read(RegStatus, StatusBusy, StatusBusy | StatusHalted, "STATUS while the jobs run");
  expect_read(RegRingHead, 32'h0, 32'hffff_ffff, "RING_HEAD while the first jobs hold");
  filler.tag = tag++;
  host.apb_write(RegDescStage, desc_word(filler, 0));
  push_and_check(filler, FillQueue, 1'b0, levels, overflow, "push to the full queue");
  expect_read(RegIrqStatus, IrqQueueOverflow, IrqQueueOverflow,
              "IRQ_STATUS.QUEUE_OVERFLOW after the refused push");
  if (irq !== 1'b1) sb.fail("no interrupt after the refused push");
  push_and_check(filler, 3, 1'b0, levels, overflow, "push to another queue");
  host.apb_write(RegQueueStatus, 32'h8080_8080);
  host.apb_write(RegIrqStatus, IrqQueueOverflow);
  overflow[FillQueue] = 1'b0;
  expect_read(RegQueueStatus, levels_word(levels, overflow), 32'hffff_ffff,
              "QUEUE_STATUS after the flags were cleared");

  // drain while pushing on; the queue is refilled whenever the ring is left full
  u_mem.set_write_hold(1'b0);
  host.set_ctrl(1'b1, 1'b1);
  pushes  = 0;
  refused = 0;
  while (pushes < target) begin
    int unsigned        level;
    bit                 error;
    logic        [31:0] unused;
    host.apb_read(RegQueueStatus, value);
    level = 32'(value[8*FillQueue+:5]);
    if (value[8*FillQueue+7]) sb.fail("OVERFLOW set without a refused push");
    if (pushes % 100 == 50) begin
      stage_valid_job(slot, tag, desc);
      slot++;
      tag++;
    end else begin
      if (pushes % 100 == 51) host.stage_desc(filler);
      filler.tag = tag++;
      desc = filler;
      host.apb_write(RegDescStage, desc_word(filler, 0));
    end
    host.access(1'b1, RegDescPush, 32'(FillQueue), 4'hf, unused, error);
    if (error) begin
      refused++;
      if (level < Cfg.QueueDepth) begin
        sb.fail($sformatf("push refused after QUEUE_STATUS showed %0d entries", level));
      end
      expect_read(RegQueueStatus, 32'h80 << (8 * FillQueue), 32'h80 << (8 * FillQueue),
                  "OVERFLOW right after a refused push");
      expect_read(RegQueueSeq, seq_word(), 32'hffff_ffff, "QUEUE_SEQ after a refused push");
      host.apb_write(RegQueueStatus, 32'h80 << (8 * FillQueue));
      host.apb_write(RegIrqStatus, IrqQueueOverflow);
    end else begin
      job = sb.predict(desc, FillQueue, pushes % 100 == 50);
      job.push_cycle = cycle;
      pushes++;
      expect_read(RegQueueSeq, seq_word(), 32'hffff_ffff, "QUEUE_SEQ right after a push");
    end
    if (error || pushes % 40 == 0) begin
      int unsigned count;
      host.collect_records(count);
    end
  end
  host.drain(2_000_000);
  check_queue_order();
  $display("tb: %0d pushes to queue %0d after the fill, %0d refused, %0d records", pushes,
           FillQueue, refused, sb.records);
  if (refused == 0) sb.fail("no push met a full queue while the queue drained");
  apb_watch_report();
  finish_test();
endtask
