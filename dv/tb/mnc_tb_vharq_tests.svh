// write-back activity on the ports of rate recovery

bit              wb_watch_busy = 1'b0;
bit              wb_watch_started = 1'b0;
mnc_blk_cmd_t    wb_watch_cmd;
int unsigned     wb_watch_beats;
bit              load_watch_busy = 1'b0;
mnc_blk_cmd_t    load_watch_cmd;
logic [1:0]      abort_watch_now;
logic [1:0]      abort_watch_prev = '0;

int unsigned     wb_meet_same;
int unsigned     wb_meet_other;
int unsigned     wb_meet_load_same;
int unsigned     wb_meet_load_other;
int unsigned     wb_commands;
int unsigned     wb_data_held;
int unsigned     w_stalled;
int unsigned     aw_stalled;
int unsigned     b_waited;
int unsigned     abort_in_wb;
mnc_blk_cmd_t    abort_wb_cmd;
int unsigned     abort_wb_beats;

function automatic void clear_wb_watch();
  wb_meet_same       = 0;
  wb_meet_other      = 0;
  wb_meet_load_same  = 0;
  wb_meet_load_other = 0;
  wb_commands        = 0;
  wb_data_held       = 0;
  w_stalled          = 0;
  aw_stalled         = 0;
  b_waited           = 0;
  abort_in_wb        = 0;
  abort_wb_beats     = 0;
endfunction

// Sampled at the falling edge, so a handshake seen here happens at the next rising edge. A
// write-back counts as reading its slot from its command to its last data beat.
task automatic watch_wb();
  forever begin
    @(negedge clk);
    if (!rst_n) begin
      wb_watch_busy    = 1'b0;
      load_watch_busy  = 1'b0;
      abort_watch_prev = '0;
      continue;
    end
    abort_watch_now = u_dut.u_ratrec.abort_job_i;

    if (wb_watch_busy) begin
      if (u_dut.u_ratrec.ch_rd_en_i === 1'b1) begin
        if (u_dut.u_ratrec.ch_rd_slot_i == wb_watch_cmd.slot) wb_meet_same++;
        else wb_meet_other++;
      end
      if (load_watch_busy && load_watch_cmd.slot == wb_watch_cmd.slot) wb_meet_load_same++;
      if (load_watch_busy && load_watch_cmd.slot != wb_watch_cmd.slot) wb_meet_load_other++;
      if (u_dut.u_ratrec.wb_data_valid_o === 1'b1 && u_dut.u_ratrec.wb_data_ready_i !== 1'b1)
        wb_data_held++;
      if (abort_watch_now[wb_watch_cmd.job] && !abort_watch_prev[wb_watch_cmd.job]) begin
        abort_in_wb++;
        abort_wb_cmd   = wb_watch_cmd;
        abort_wb_beats = wb_watch_beats;
      end
    end
    if (axi_req.w_valid === 1'b1 && axi_resp.w_ready !== 1'b1) w_stalled++;
    if (axi_req.aw_valid === 1'b1 && axi_resp.aw_ready !== 1'b1) aw_stalled++;
    if (u_mem.b_q.size() != 0 && axi_resp.b_valid !== 1'b1) b_waited++;

    // handshakes of the coming edge, the last beat before a new command
    if (u_dut.u_ratrec.wb_data_valid_o === 1'b1 && u_dut.u_ratrec.wb_data_ready_i === 1'b1) begin
      wb_watch_beats++;
      if (u_dut.u_ratrec.wb_data_o.last === 1'b1) wb_watch_busy = 1'b0;
    end
    if (u_dut.u_ratrec.wb_cmd_valid_i === 1'b1 && u_dut.u_ratrec.wb_cmd_ready_o === 1'b1) begin
      wb_commands++;
      wb_watch_cmd   = u_dut.u_ratrec.wb_cmd_i;
      wb_watch_busy  = !abort_watch_now[wb_watch_cmd.job];
      wb_watch_beats = 0;
    end
    if (u_dut.u_ratrec.load_done_valid_o === 1'b1 && u_dut.u_ratrec.load_done_ready_i === 1'b1)
      load_watch_busy = 1'b0;
    if (load_watch_busy && abort_watch_now[load_watch_cmd.job]) load_watch_busy = 1'b0;
    if (u_dut.u_ratrec.load_cmd_valid_i === 1'b1 && u_dut.u_ratrec.load_cmd_ready_o === 1'b1) begin
      load_watch_cmd  = u_dut.u_ratrec.load_cmd_i;
      load_watch_busy = !abort_watch_now[load_watch_cmd.job];
    end
    abort_watch_prev = abort_watch_now;
  end
endtask

// The watch runs only in the tests of this file, because a process of its own in the testbench
// would move the random draws of every other test.
task automatic start_wb_watch();
  clear_wb_watch();
  if (wb_watch_started) return;
  wb_watch_started = 1'b1;
  fork
    watch_wb();
  join_none
endtask

function automatic void report_wb_watch(input string test, input string phase);
  $display(
      "%s: %s, %0d write-back commands, decoder reads of the same slot in %0d cycles and of the other slot in %0d, loads of the same slot in %0d and of the other slot in %0d, beats held %0d, W stalled %0d, AW stalled %0d, B waited %0d",
      test, phase, wb_commands, wb_meet_same, wb_meet_other, wb_meet_load_same,
      wb_meet_load_other, wb_data_held, w_stalled, aw_stalled, b_waited);
endfunction

function automatic void require_meets(input string test, input string phase, input bit same_half);
  if (wb_commands == 0) sb.fail($sformatf("%s: %s made no write-back command", test, phase));
  if (wb_meet_same == 0)
    sb.fail($sformatf("%s: %s, no decoder read of the slot being written back", test, phase));
  if (wb_meet_other == 0)
    sb.fail($sformatf("%s: %s, no decoder read of the other slot during a write-back", test,
                      phase));
  if (same_half && wb_meet_load_same == 0)
    sb.fail($sformatf("%s: %s, no load of the other half during a write-back", test, phase));
endfunction

// a store job of K' = K - F with E bits, Ncb 0 for N
function automatic mnc_desc_t store_desc(input bit bg, input int unsigned zc,
                                         input int unsigned filler, input int unsigned num_cb,
                                         input int unsigned e_bits, input int unsigned qm,
                                         input int unsigned rv, input int unsigned ncb,
                                         input int unsigned max_iter, input logic [15:0] tag);
  mnc_desc_t desc;
  desc = make_desc(bg, zc, bg_k(bg, zc) - filler, num_cb, e_for(e_bits, qm), qm, rv, ncb, max_iter,
                   tag);
  desc.crc16 = num_cb == 1 && bg_k(bg, zc) - filler < 64;
  desc.harq_store = 1'b1;
  return desc;
endfunction

// the same blocks at another redundancy version, combined onto the regions of the earlier job
function automatic mnc_desc_t combine_desc(input mnc_desc_t onto, input int unsigned slot,
                                           input int unsigned rv, input int unsigned e_bits,
                                           input bit store, input logic [15:0] tag);
  mnc_desc_t desc;
  desc = job_at(onto, slot);
  set_addresses(desc, in_addr_of(desc), out_addr_of(desc), harq_addr_of(onto));
  desc.rv = 2'(rv);
  desc.e0 = EWidth'(e_for(e_bits, int'(onto.qm)));
  desc.e1 = desc.e0;
  desc.harq_combine = 1'b1;
  desc.harq_store = store;
  desc.tag = tag;
  return desc;
endfunction

task automatic push_staged(input mnc_desc_t desc, input int unsigned kind);
  stage_input(desc, kind);
  host.push(desc);
endtask

// Store jobs under overlap whose write-backs run while the decoder reads the slot being written
// back and the other slot: BG1 Zc 384 (C = 4, random LLRs) and BG1 Zc 208 (C = 3, Ncb 12345, repetition)
// at full width, then BG1 Zc 192 (C = 4) and BG2 Zc 176 (C = 5, Ncb 7001) in dual-block mode,
// where the other half of the slot also loads during a write-back
task automatic test_harq_wb_overlap();
  mnc_desc_t desc;
  bring_up(1'b1);
  start_wb_watch();
  desc = job_at(store_desc(ModelBg1, 384, 96, 4, 24000, 2, 0, 0, 4, 16'h7a00), 0);
  push_staged(desc, 1);
  desc = job_at(store_desc(ModelBg1, 208, 48, 3, 13200, 6, 2, 12345, 6, 16'h7a01), 1);
  push_staged(desc, 0);
  host.drain(4_000_000);
  report_wb_watch("harq_wb_overlap", "full width");
  require_meets("harq_wb_overlap", "full width", 1'b0);

  clear_wb_watch();
  host.set_ctrl(1'b1, 1'b1, 1'b1);
  desc = job_at(store_desc(ModelBg1, 192, 0, 4, 10000, 4, 0, 0, 4, 16'h7a02), 2);
  desc.dual_allowed = 1'b1;
  push_staged(desc, 1);
  desc = job_at(store_desc(ModelBg2, 176, 56, 5, 6000, 8, 3, 7001, 5, 16'h7a03), 3);
  desc.dual_allowed = 1'b1;
  push_staged(desc, 0);
  host.drain(4_000_000);
  report_wb_watch("harq_wb_overlap", "dual");
  require_meets("harq_wb_overlap", "dual", 1'b1);
  finish_test();
endtask

// one row of the region length table
typedef struct {
  bit          bg;
  int unsigned zc;
  int unsigned filler;
  int unsigned num_cb;
  int unsigned e_bits;
  int unsigned qm;
  int unsigned rv;
  int unsigned ncb;
  bit          dual;
} wb_shape_t;

localparam int unsigned NumWbShapes = 22;

// Ncb is N where the column is 0. Most Ncb are not multiples of 16, and the rows with dual set
// allow pairs, which the rows above 192 must ignore.
function automatic wb_shape_t wb_shape(input int unsigned row);
  case (row)
    0:  return '{ModelBg2, 2, 4, 1, 150, 2, 1, 0, 1'b0};
    1:  return '{ModelBg1, 3, 10, 1, 170, 1, 0, 131, 1'b0};
    2:  return '{ModelBg2, 5, 0, 2, 230, 4, 2, 0, 1'b1};
    3:  return '{ModelBg1, 7, 20, 3, 400, 6, 3, 0, 1'b1};
    4:  return '{ModelBg2, 9, 11, 1, 300, 8, 2, 100, 1'b0};
    5:  return '{ModelBg2, 11, 30, 2, 260, 2, 2, 88, 1'b1};
    6:  return '{ModelBg2, 13, 7, 1, 700, 8, 0, 301, 1'b0};
    7:  return '{ModelBg1, 15, 0, 2, 800, 2, 1, 0, 1'b0};
    8:  return '{ModelBg2, 26, 37, 2, 1000, 6, 2, 0, 1'b1};
    9:  return '{ModelBg1, 36, 40, 1, 2000, 4, 3, 1999, 1'b0};
    10: return '{ModelBg2, 52, 24, 3, 1800, 1, 0, 0, 1'b1};
    11: return '{ModelBg1, 60, 0, 1, 3000, 8, 2, 2777, 1'b0};
    12: return '{ModelBg2, 88, 16, 2, 3000, 2, 0, 0, 1'b0};
    13: return '{ModelBg1, 104, 64, 2, 5000, 6, 1, 6001, 1'b1};
    14: return '{ModelBg2, 120, 30, 1, 4000, 4, 3, 0, 1'b0};
    15: return '{ModelBg1, 144, 100, 2, 7000, 8, 0, 7777, 1'b1};
    16: return '{ModelBg2, 176, 56, 3, 6000, 2, 2, 6667, 1'b1};
    17: return '{ModelBg1, 192, 0, 2, 9000, 4, 3, 0, 1'b1};
    18: return '{ModelBg2, 208, 80, 2, 8000, 6, 1, 9001, 1'b1};
    19: return '{ModelBg1, 240, 24, 1, 12000, 8, 2, 13003, 1'b0};
    20: return '{ModelBg2, 352, 0, 1, 12000, 2, 3, 0, 1'b0};
    default: return '{ModelBg1, 384, 200, 2, 20000, 1, 0, 19999, 1'b1};
  endcase
endfunction

// rows of the short run, each with a column that ends inside a bank word
function automatic bit quick_row(input int unsigned row);
  return row inside {5, 8, 11};
endfunction

// HARQ_STORE over the region length table: Zc from 2 to 384, every Qm and rv, fillers, limited
// Ncb, repetition and dual halves, two decode iterations, alternately noisy codewords and random
// LLRs, spread over three queues so that none fills. Rows above ZMax are left out. With
// +wb_quick only three rows run, under a stalled write channel.
task automatic test_harq_wb_lengths();
  mnc_desc_t   desc;
  int unsigned jobs;
  bit          quick;
  quick = $test$plusargs("wb_quick");
  bring_up(1'b1, 1'b1);
  if (quick) begin
    u_mem.set_write_backpressure(50, 40, 50);
    u_mem.set_write_stalls(1, 20);
  end
  start_wb_watch();
  jobs = 0;
  for (int unsigned row = 0; row < NumWbShapes; row++) begin
    wb_shape_t shape;
    shape = wb_shape(row);
    if (shape.zc > Cfg.ZMax || (quick && !quick_row(row))) continue;
    desc = store_desc(shape.bg, shape.zc, shape.filler, shape.num_cb, shape.e_bits, shape.qm,
                      shape.rv, shape.ncb, 2, 16'(16'h7b00 + row));
    desc.dual_allowed = shape.dual;
    desc = job_at(desc, row);
    stage_input(desc, row % 2);
    host.push(desc, row % 3);
    jobs++;
  end
  host.drain(6_000_000);
  report_wb_watch("harq_wb_lengths", $sformatf("%0d jobs", jobs));
  if (quick && wb_data_held == 0) sb.fail("harq_wb_lengths: no write-back beat was held off");
  finish_test();
endtask

// Write-backs with the AXI write channel stalled at random: AW ready 35 %, W ready 25 %, B
// valid 30 % and stalls of up to 80 cycles on each, with overlap, at full width (BG1 Zc 384,
// BG1 Zc 52 with Ncb 2345) and in dual mode (BG2 Zc 96, BG2 Zc 7), and an rv3 job that combines
// onto the Zc 96 regions and stores the sum, pushed behind the job that writes them
task automatic test_harq_wb_stall();
  mnc_desc_t desc;
  mnc_desc_t paired;
  bring_up(1'b1, 1'b1);
  u_mem.set_write_backpressure(35, 25, 30);
  u_mem.set_write_stalls(2, 80);
  start_wb_watch();
  desc = job_at(store_desc(ModelBg1, 384, 0, 3, 20000, 8, 2, 0, 3, 16'h7c00), 0);
  push_staged(desc, 1);
  paired = job_at(store_desc(ModelBg2, 96, 20, 4, 3000, 2, 0, 0, 4, 16'h7c01), 1);
  paired.dual_allowed = 1'b1;
  push_staged(paired, 0);
  desc = combine_desc(paired, 2, 3, 2600, 1'b1, 16'h7c02);
  push_staged(desc, 1);
  desc = job_at(store_desc(ModelBg1, 52, 40, 2, 2400, 6, 0, 2345, 4, 16'h7c03), 3);
  push_staged(desc, 0);
  desc = job_at(store_desc(ModelBg2, 7, 10, 3, 200, 4, 2, 0, 4, 16'h7c04), 4);
  desc.dual_allowed = 1'b1;
  push_staged(desc, 0);
  host.drain(6_000_000);
  report_wb_watch("harq_wb_stall", "stalled writes");
  if (wb_data_held == 0) sb.fail("harq_wb_stall: no write-back beat was held off");
  if (w_stalled == 0 || aw_stalled == 0 || b_waited == 0)
    sb.fail("harq_wb_stall: the write channel was not stalled on AW, W and B");
  if (wb_meet_same == 0)
    sb.fail("harq_wb_stall: no decoder read of the slot being written back");
  finish_test();
endtask

// Store, then combine and store, then combine onto the sum, each job pushed behind the one whose
// regions it reads: BG1 Zc 144 (C = 2, F 44) with repetition and LLRs near saturation at full
// width, and BG2 Zc 120 (C = 3, F 30, Ncb 5003) in dual mode with random LLRs. The combined
// regions and the outputs must equal the model.
task automatic test_harq_wb_combine();
  mnc_desc_t first;
  mnc_desc_t sum;
  mnc_desc_t desc;
  bring_up(1'b1, 1'b1);
  start_wb_watch();
  first = job_at(store_desc(ModelBg1, 144, 44, 2, 14000, 4, 0, 0, 4, 16'h7d00), 0);
  stage_zero_codeword(in_addr_of(first), total_e(first), 26, 5);
  host.push(first);
  sum = combine_desc(first, 1, 2, 12000, 1'b1, 16'h7d01);
  push_staged(sum, 1);
  desc = combine_desc(sum, 2, 3, 9000, 1'b0, 16'h7d02);
  stage_zero_codeword(in_addr_of(desc), total_e(desc), 20, 8);
  host.push(desc);

  first = job_at(store_desc(ModelBg2, 120, 30, 3, 4000, 2, 0, 5003, 4, 16'h7d03), 3);
  first.dual_allowed = 1'b1;
  push_staged(first, 1);
  sum = combine_desc(first, 4, 1, 3000, 1'b1, 16'h7d04);
  push_staged(sum, 1);
  desc = combine_desc(sum, 5, 2, 3600, 1'b0, 16'h7d05);
  push_staged(desc, 0);
  host.drain(6_000_000);
  report_wb_watch("harq_wb_combine", "store and combine");
  foreach (sb.posted[i]) $display("harq_wb_combine: %s", record_text(sb.posted[i].model.record));
  finish_test();
endtask

// the regions of a faulted store job below its HARQ_INCOMPLETE, against the model
function automatic void check_regions_below(input mnc_tb_job job, input int unsigned limit);
  int unsigned     wrong;
  longint unsigned stride;
  stride = harq_stride(int'(job.desc.ncb));
  wrong  = 0;
  for (int unsigned r = 0; r < limit && r < int'(job.desc.num_cb); r++) begin
    for (int unsigned k = 0; k < int'(job.desc.ncb); k++) begin
      longint unsigned addr;
      addr = harq_addr_of(job.desc) + 64'(r) * stride + 64'(k);
      if (u_mem.read_byte(addr) != job.model.harq_out[addr]) wrong++;
    end
  end
  if (wrong != 0)
    sb.fail($sformatf("tag %h: %0d bytes wrong below the incomplete region", job.desc.tag, wrong));
endfunction

// A faulted store job must name the block being written back at the abort as incomplete, or an
// earlier one, and the abort must have come after the first beat and before the last of that
// block's region
function automatic void check_abort_window(input mnc_tb_job job);
  int unsigned beats;
  beats = (int'(job.desc.ncb) + 15) / 16;
  $display("harq_wb_abort: %s, abort during the write-back of cb %0d after %0d of %0d beats",
           job.seen != 0 ? record_text(job.record) : $sformatf("tag %h without a record",
           job.desc.tag), abort_wb_cmd.cb, abort_wb_beats, beats);
  if (abort_in_wb != 1) begin
    sb.fail($sformatf("tag %h: %0d aborts met a write-back, expected one", job.desc.tag,
                      abort_in_wb));
    return;
  end
  if (abort_wb_beats == 0 || abort_wb_beats >= beats)
    sb.fail($sformatf("tag %h: the abort came after %0d of %0d beats, not inside the region",
                      job.desc.tag, abort_wb_beats, beats));
  if (job.seen == 0) return;
  if (int'(job.record.harq_incomplete) > int'(abort_wb_cmd.cb))
    sb.fail($sformatf("tag %h: HARQ_INCOMPLETE %0d above cb %0d, whose write-back was aborted",
                      job.desc.tag, job.record.harq_incomplete, abort_wb_cmd.cb));
  check_regions_below(job, int'(job.record.harq_incomplete));
endfunction

// Aborts in the middle of a write-back, then new jobs on the same regions. Round 0: a BG1 Zc 384
// store job (C = 3) faults on a DECERR in the middle of block 1's LLRs while block 0 is written
// back; a store job on the same regions is queued behind it, and after HALT_CLEAR an rv2 job
// combines onto that job's regions and stores the sum. Round 1, dual mode: a BG2 Zc 48 store job
// (C = 4) faults on two SLVERRs of the last burst of region 0 while region 1 is written back
// under a slow write channel, and the same follow-up jobs run at full width and in dual mode.
task automatic test_harq_wb_abort();
  mnc_desc_t       desc;
  mnc_desc_t       behind;
  mnc_tb_job       faulted;
  longint unsigned block_e;
  bring_up(1'b1, 1'b1);

  for (int unsigned round = 0; round < 2; round++) begin
    start_wb_watch();
    if (round == 0) begin
      desc = job_at(store_desc(ModelBg1, 384, 0, 3, 16000, 2, 0, 0, 4, 16'h7e00), 0);
      block_e = 64'(desc.e0);
      stage_input(desc, 0);
      u_mem.inject_error(in_addr_of(desc) + block_e + block_e / 2,
                         in_addr_of(desc) + block_e + block_e / 2 + 15, 1, 1'b1, 1'b0,
                         AxiRespDecErr);
      behind = job_at(store_desc(ModelBg1, 384, 0, 2, 14000, 4, 1, 0, 3, 16'h7e01), 1);
    end else begin
      desc = job_at(store_desc(ModelBg2, 48, 0, 4, 2400, 4, 0, 0, 3, 16'h7e10), 4);
      desc.dual_allowed = 1'b1;
      stage_input(desc, 0);
      u_mem.set_write_backpressure(-1, 30, -1);
      u_mem.inject_error(harq_addr_of(desc) + harq_stride(int'(desc.ncb)) - 16,
                         harq_addr_of(desc) + harq_stride(int'(desc.ncb)) - 1, 2, 1'b0, 1'b1,
                         AxiRespSlvErr);
      behind = job_at(store_desc(ModelBg2, 48, 0, 2, 2000, 2, 2, 0, 3, 16'h7e11), 5);
    end
    set_addresses(behind, in_addr_of(behind), out_addr_of(behind), harq_addr_of(desc));
    stage_input(behind, 1);

    host.push_job(desc, 0, 1'b1, faulted);
    faulted.status = StatusFault;
    faulted.check_fields = 1'b0;
    sb.release_data(faulted);
    host.push(behind);
    host.drain(4_000_000);
    u_mem.set_write_backpressure(-1, -1, -1);
    report_wb_watch("harq_wb_abort", $sformatf("round %0d, cycle %0d", round, cycle));
    check_abort_window(faulted);
    if (u_mem.errors_pending() != 0) sb.fail("an injected bus error was never taken");
    u_mem.clear_errors();

    // the halt ends, and a combining job reads the regions written behind the fault
    host.apb_check(RegStatus, StatusHalted, StatusHalted);
    host.apb_write(RegHaltClear, 32'h1);
    host.apb_write(RegIrqStatus, IrqFault);
    desc = combine_desc(behind, 2 + 4 * round, 2 + round, int'(behind.e0) + 600, 1'b1,
                        16'(16'h7e02 + 16 * round));
    desc.dual_allowed = round == 1;
    push_staged(desc, 1);
    host.drain(4_000_000);
    $display("harq_wb_abort: round %0d done at cycle %0d", round, cycle);
  end
  finish_test();
endtask
