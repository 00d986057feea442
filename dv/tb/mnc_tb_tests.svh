// job builders

function automatic mnc_desc_t job_at(input mnc_desc_t desc, input int unsigned slot);
  mnc_desc_t placed;
  placed = desc;
  set_addresses(placed, InAddr + 64'(slot) * JobStride, OutAddr + 64'(slot) * JobStride,
                HarqAddr + 64'(slot) * JobStride);
  return placed;
endfunction

function automatic longint unsigned in_addr_of(input mnc_desc_t desc);
  return mnc_model_job::addr_of(desc.in_addr_hi, desc.in_addr_lo);
endfunction

function automatic longint unsigned harq_addr_of(input mnc_desc_t desc);
  return mnc_model_job::addr_of(desc.harq_addr_hi, desc.harq_addr_lo);
endfunction

// E rounded down to a multiple of Qm
function automatic int unsigned e_for(input int unsigned bits, input int unsigned qm);
  return (bits / qm) * qm;
endfunction

// kind 0 noisy zero codeword, 1 random LLRs
function automatic void stage_input(input mnc_desc_t desc, input int unsigned kind);
  if (kind == 0) stage_zero_codeword(in_addr_of(desc), total_e(desc), 6, 9);
  else stage_random_llrs(in_addr_of(desc), total_e(desc), 40);
endfunction

// one job of a test: place, stage, push
task automatic run_job(input mnc_desc_t desc, input int unsigned slot, input int unsigned kind,
                       input int unsigned queue = 0);
  mnc_desc_t placed;
  placed = job_at(desc, slot);
  stage_input(placed, kind);
  host.push(placed, queue);
endtask

function automatic mnc_desc_t small_bg2(input logic [15:0] tag);
  return make_desc(ModelBg2, 16, 160, 1, 480, 2, 0, 0, 8, tag);
endfunction

// tests

task automatic test_smoke();
  mnc_desc_t desc;
  bring_up();
  desc = small_bg2(16'h5301);
  run_job(desc, 0, 0);
  host.drain(200_000);
  if (u_mem.ar_count == 0 || u_mem.aw_count == 0) begin
    sb.fail($sformatf("smoke job made %0d reads and %0d writes", u_mem.ar_count, u_mem.aw_count));
  end
  finish_test();
endtask

// BG1 and BG2 at Zc 2, a small odd size, 52 and 384
task automatic test_lift_sizes();
  int unsigned sizes[4] = '{2, 15, 52, 384};
  mnc_desc_t   desc;
  int unsigned slot;
  bring_up();
  slot = 0;
  for (int bg = 0; bg < 2; bg++) begin
    foreach (sizes[i]) begin
      int unsigned zc;
      int unsigned k;
      int unsigned kprime;
      zc = sizes[i];
      k = bg_k(bg[0], zc);
      kprime = k;
      desc = make_desc(bg[0], zc, kprime, 1, e_for(2 * k + 4 * zc, 2), 2, 0, 0, 8,
                       16'(16'h1000 + slot));
      desc.crc16 = kprime < 64;
      run_job(desc, slot, 0);
      slot++;
      desc.tag = 16'(16'h1000 + slot);
      run_job(desc, slot, 1);
      slot++;
    end
  end
  host.drain(4_000_000);
  finish_test();
endtask

// K' < K, so every block carries fillers
task automatic test_fillers();
  mnc_desc_t desc;
  bring_up();
  desc = make_desc(ModelBg1, 52, 22 * 52 - 100, 1, 3000, 2, 0, 0, 8, 16'h2001);
  run_job(desc, 0, 0);
  desc = make_desc(ModelBg2, 26, 10 * 26 - 37, 1, 1200, 4, 1, 0, 8, 16'h2002);
  run_job(desc, 1, 0);
  desc = make_desc(ModelBg2, 26, 10 * 26 - 37, 1, 800, 4, 0, 0, 8, 16'h2003);
  run_job(desc, 2, 1);
  host.drain(1_000_000);
  finish_test();
endtask

// Ncb below N with rv3, so selection wraps at Ncb
task automatic test_ncb_rv3();
  mnc_desc_t   desc;
  int unsigned zc;
  int unsigned ncb;
  bring_up();
  zc   = 32;
  ncb  = 22 * zc - 2 * zc + 7 * zc + 5;
  desc = make_desc(ModelBg1, zc, 22 * zc - 40, 1, e_for(ncb - 100, 6), 6, 3, ncb, 8, 16'h3001);
  run_job(desc, 0, 0);
  desc.tag = 16'h3002;
  run_job(desc, 1, 1);
  zc   = 40;
  ncb  = 10 * zc - 2 * zc + 3 * zc;
  desc = make_desc(ModelBg2, zc, 10 * zc - 12, 1, e_for(ncb - 20, 4), 4, 3, ncb, 8, 16'h3003);
  run_job(desc, 2, 0);
  host.drain(1_000_000);
  finish_test();
endtask

// E > Ncb - F, so positions receive more than one value
task automatic test_repetition();
  mnc_desc_t   desc;
  int unsigned zc;
  int unsigned ncb;
  bring_up();
  zc   = 12;
  ncb  = 10 * zc;
  desc = make_desc(ModelBg2, zc, 10 * zc - 8, 1, e_for(3 * ncb + 7, 2), 2, 2, ncb, 8, 16'h4001);
  run_job(desc, 0, 0);
  desc.tag = 16'h4002;
  run_job(desc, 1, 1);
  // values near saturation make the order of the additions visible
  desc = job_at(desc, 2);
  desc.tag = 16'h4003;
  stage_bytes(in_addr_of(desc), total_e(desc), 100);
  for (longint unsigned i = 0; i < total_e(desc); i += 3) poke(in_addr_of(desc) + i, 8'h9c);
  host.push(desc);
  host.drain(1_000_000);
  finish_test();
endtask

// C = 1 with CRC24A and CRC16
task automatic test_crc_single();
  mnc_desc_t desc;
  bring_up();
  desc = make_desc(ModelBg2, 64, 10 * 64, 1, 1600, 2, 0, 0, 8, 16'h5001);
  run_job(desc, 0, 0);
  desc.crc16 = 1'b1;
  desc.tag   = 16'h5002;
  run_job(desc, 1, 0);
  desc.tag = 16'h5003;
  run_job(desc, 2, 1);
  desc.crc16 = 1'b0;
  desc.tag   = 16'h5004;
  run_job(desc, 3, 1);
  host.drain(1_000_000);
  finish_test();
endtask

// C > 1 with E0 and E1 and a block start at an odd byte
task automatic test_multi_cb();
  mnc_desc_t   desc;
  int unsigned offset;
  offset = 3;
  void'($value$plusargs("in_offset=%d", offset));
  bring_up();
  desc = make_desc(ModelBg1, 44, 22 * 44 - 16, 4, 2 * 22 * 44 + 6, 2, 0, 0, 8, 16'h6001);
  desc.e1 = EWidth'(2 * 22 * 44 + 10);
  desc.e1_first = 8'd2;
  desc = job_at(desc, 0);
  desc.in_addr_lo = desc.in_addr_lo + 32'(offset);
  stage_input(desc, 0);
  host.push(desc);
  desc = make_desc(ModelBg2, 20, 10 * 20, 3, 3 * 10 * 20, 6, 3, 0, 8, 16'h6002);
  desc.e1_first = 8'd1;
  desc.e1 = EWidth'(3 * 10 * 20 + 6);
  run_job(desc, 1, 1);
  host.drain(2_000_000);
  finish_test();
endtask

// back-to-back jobs with overlap on, then off
task automatic test_back_to_back();
  mnc_desc_t desc;
  for (int overlap = 1; overlap >= 0; overlap--) begin
    bring_up(overlap[0]);
    u_mem.clear_written();
    sb.exp_written.delete();
    for (int unsigned j = 0; j < 6; j++) begin
      desc = make_desc(
          j[0] ? ModelBg2 : ModelBg1,
          j[0] ? 36 : 24,
          0,
          2,
          0,
          2,
          j[0] ? 3 : 0,
          0,
          6,
          16'(32'h7000 + 16 * overlap + j)
      );
      desc.kprime = KWidth'(bg_k(desc.bg, int'(desc.zc)) - 8);
      desc.filler = KWidth'(8);
      desc.e0 = EWidth'(e_for(3 * bg_n(desc.bg, int'(desc.zc)) / 4, 2));
      desc.e1 = desc.e0;
      run_job(desc, j, (j % 3 == 2) ? 1 : 0);
    end
    host.drain(3_000_000);
    finish_test();
  end
endtask

// queues dispatch by strict priority, queue 0 first
task automatic test_priority();
  mnc_desc_t desc;
  bring_up();
  host.set_ctrl(1'b0, 1'b1);
  for (int q = 3; q >= 0; q--) begin
    for (int unsigned j = 0; j < 2; j++) begin
      desc = small_bg2(16'(32'h8000 + 16 * q + j));
      run_job(desc, 2 * q + j, j, q);
    end
  end
  host.set_ctrl(1'b1, 1'b1);
  host.drain(2_000_000);

  // the entry presented while dispatch was off goes first, then strict priority
  foreach (sb.posted[i]) begin
    if (i > 1 && sb.posted[i].queue < sb.posted[i-1].queue) begin
      sb.fail($sformatf(
              "queue %0d job posted after a queue %0d job", sb.posted[i].queue, sb.posted[i-1].queue
              ));
    end
  end
  finish_test();
endtask

// an invalid descriptor completes at once, so it fills queues and the ring cheaply
function automatic mnc_desc_t invalid_desc(input logic [15:0] tag);
  mnc_desc_t desc;
  desc = small_bg2(tag);
  desc.qm = 4'd3;
  return desc;
endfunction

task automatic test_queue_full();
  logic [31:0] value;
  bring_up();
  host.set_ctrl(1'b0, 1'b1);
  for (int unsigned j = 0; j < Cfg.QueueDepth; j++)
    host.push(invalid_desc(16'(16'h9000 + j)), 1, 1'b0);
  host.apb_check(RegQueueStatus, 32'(Cfg.QueueDepth) << 8, 32'h0000_ff00);
  host.apb_read(RegQueueSeq, value);
  host.apb_write_error(RegDescPush, 32'h1);
  host.apb_check(RegQueueStatus, 32'h0000_8000 | (32'(Cfg.QueueDepth) << 8), 32'h0000_ff00);
  host.apb_check(RegIrqStatus, IrqQueueOverflow, IrqQueueOverflow);
  host.apb_check(RegQueueSeq, value);
  // other queues still take pushes
  host.push(invalid_desc(16'h9100), 2, 1'b0);
  host.apb_write(RegQueueStatus, 32'h0000_8000);
  host.apb_write(RegIrqStatus, IrqQueueOverflow);
  host.set_ctrl(1'b1, 1'b1);
  host.drain(200_000);
  host.apb_check(RegQueueStatus, 32'h0, 32'h8f8f_8f8f);
  finish_test();
endtask

// the ring holds 16 records, posting waits and nothing is lost
task automatic test_ring_full();
  logic [31:0] head;
  int unsigned count;
  bring_up();
  for (int unsigned j = 0; j < 24; j++) host.push(invalid_desc(16'(16'ha000 + j)), j % 4, 1'b0);
  host.idle(2000);
  host.apb_read(RegRingHead, head);
  if ((head - 32'(host.ring_tail)) % RingPtrMod != Cfg.RingDepth) begin
    sb.fail($sformatf(
            "ring holds %0d records, expected %0d while full",
            (head - 32'(host.ring_tail)) % RingPtrMod,
            Cfg.RingDepth
            ));
  end
  host.apb_write_error(RegRingTail, 32'((host.ring_tail + Cfg.RingDepth + 1) % RingPtrMod));
  host.collect_records(count);
  host.drain(200_000);
  finish_test();
endtask

// Every word of a record is read with its setup cycle in the cycle the record is posted, and
// the read returns the new record.
task automatic test_ring_read_post();
  logic [31:0] head;
  logic [31:0] data;
  logic [31:0] again;
  bit          error;
  bit          met;
  int unsigned index;
  int unsigned count;
  bring_up();
  for (int unsigned w = 0; w < RecordWords; w++) begin
    host.apb_read(RegRingHead, head);
    index = int'(head) % Cfg.RingDepth;
    host.push(invalid_desc(16'(16'hb000 + w)), 0, 1'b0);
    met = 1'b0;
    for (int unsigned wait_cycles = 0; wait_cycles < 2000; wait_cycles++) begin
      if (u_dut.u_regs.u_ring.posted_o === 1'b1) begin
        met = 1'b1;
        break;
      end
      @(negedge clk);
    end
    if (!met) begin
      sb.fail("no record posted within 2000 cycles of a push");
      break;
    end
    host.access(1'b0, RegRingRecord + 12'(16 * index + 4 * w), 32'h0, 4'h0, data, error);
    if (u_dut.u_regs.u_ring.forward !== 1'b1) begin
      sb.fail($sformatf("ring read of word %0d did not meet the post of its record", w));
    end
    host.apb_read(RegRingRecord + 12'(16 * index + 4 * w), again);
    if (error || data !== again) begin
      sb.fail($sformatf("ring word %0d read in its post cycle: 0x%08h%s, from the RAM 0x%08h", w,
                        data, error ? " with PSLVERR" : "", again));
    end
    host.collect_records(count);
  end
  host.apb_check(RegEccRing, 32'h0);
  host.drain(200_000);
  finish_test();
endtask

// one descriptor per validation rule, each INVALID with no memory access
localparam int unsigned NumRules = 22;

function automatic mnc_desc_t break_rule(input mnc_desc_t base, input int unsigned rule);
  mnc_desc_t bad;
  bad = base;
  case (rule)
    0: begin
      bad.zc = 9'd17;
      bad.filler = KWidth'(10 * 17 - int'(bad.kprime));
    end
    1: bad.zc = 9'd0;
    2: bad.zc = 9'd385;
    3: bad.op = OpEncode;
    4: bad.filler = KWidth'(1);
    5: bad.kprime = KWidth'(22 * 16);
    6: bad.ncb = NcbWidth'(10 * 16 - 2 * 16 - 1);
    7: bad.ncb = NcbWidth'(50 * 16 + 1);
    8: bad.ncb = NcbWidth'(0);
    9: bad.qm = 4'd3;
    10: bad.qm = 4'd0;
    11: bad.qm = 4'd10;
    12: begin
      bad.e0 = EWidth'(481);
      bad.e1 = EWidth'(481);
    end
    13: begin
      bad.e0 = EWidth'(0);
      bad.e1 = EWidth'(0);
    end
    14: begin
      bad.e1_first = 8'd0;
      bad.e1 = EWidth'(1);
    end
    15: bad.num_cb = 8'd0;
    16: bad.max_iter = 6'd0;
    17: begin
      bad.num_cb   = 8'd255;
      bad.e1_first = 8'd255;
    end
    18: bad.out_addr_lo = bad.out_addr_lo + 32'd8;
    19: bad.harq_addr_lo = bad.harq_addr_lo + 32'd4;
    20: begin
      bad.kprime = KWidth'(2 * 16 - 1);
      bad.filler = KWidth'(10 * 16 - 2 * 16 + 1);
    end
    // Ncb = K - 2 Zc = F, so every position of the circular buffer is a filler
    default: begin
      bad.kprime = KWidth'(2 * 16);
      bad.filler = KWidth'(10 * 16 - 2 * 16);
      bad.ncb = NcbWidth'(10 * 16 - 2 * 16);
    end
  endcase
  return bad;
endfunction

// a refused job's record has zero counts, and 255 in FIRST_FAIL_CB and HARQ_INCOMPLETE
function automatic void expect_refused(mnc_tb_job job);
  job.has_expected             = 1'b1;
  job.check_fields             = 1'b1;
  job.expected                 = '0;
  job.expected.tag             = job.desc.tag;
  job.expected.op              = job.desc.op;
  job.expected.status          = StatusInvalid;
  job.expected.first_fail_cb   = CbNone;
  job.expected.harq_incomplete = CbNone;
endfunction

task automatic test_invalid();
  mnc_desc_t base;
  mnc_desc_t desc[$];
  mnc_tb_job job;
  // static, because a Verilator build stops at its start on a null pointer where a wait in a
  // fork reads an automatic variable
  static int unsigned reads;
  static int unsigned writes;
  bring_up();
  base = job_at(small_bg2(16'hb000), 0);
  for (int unsigned rule = 0; rule < NumRules; rule++) desc.push_back(break_rule(base, rule));

  foreach (desc[i]) begin
    desc[i].tag = 16'(16'hb000 + i);
    reads = u_mem.ar_count;
    writes = u_mem.aw_count;
    host.push_job(desc[i], 0, 1'b0, job);
    expect_refused(job);
    fork
      begin
        fork
          host.drain(50_000);
          wait (u_mem.ar_count != reads || u_mem.aw_count != writes);
        join_any
        disable fork;
      end
    join
    // stop at the first access, because an accepted descriptor can hold the queue until the job
    // watchdog ends it
    if (u_mem.ar_count != reads || u_mem.aw_count != writes) begin
      $fatal(1, "FAIL %s: invalid descriptor %0d made %0d reads and %0d writes", run_name, i,
             u_mem.ar_count - reads, u_mem.aw_count - writes);
    end
  end

  // a valid job still runs afterwards
  run_job(small_bg2(16'hb0ff), 1, 0);
  host.drain(200_000);
  finish_test();
endtask

// Decode descriptors of two or more blocks whose K' leaves no payload beside the block CRC, each
// INVALID with no memory access, between a descriptor with MAX_ITER 0 of the same shape and K' 25,
// which is accepted.
function automatic mnc_desc_t short_kprime(input int unsigned zc, input int unsigned kprime,
                                           input logic [15:0] tag);
  mnc_desc_t desc;
  desc = make_desc(ModelBg2, zc, kprime, 2, 100, 1, 0, 100, 2, tag);
  return job_at(desc, 0);
endfunction

task automatic push_refused(input mnc_desc_t desc, input string what);
  mnc_tb_job job;
  int unsigned reads;
  int unsigned writes;
  reads  = u_mem.ar_count;
  writes = u_mem.aw_count;
  host.push_job(desc, 0, 1'b0, job);
  expect_refused(job);
  host.drain(100_000);
  $display("invalid_short_kprime: %s, %s", what, record_text(job.record));
  if (u_mem.ar_count != reads || u_mem.aw_count != writes) begin
    sb.fail($sformatf("%s made %0d reads and %0d writes", what, u_mem.ar_count - reads,
                      u_mem.aw_count - writes));
  end
endtask

task automatic test_invalid_short_kprime();
  mnc_desc_t desc;
  mnc_tb_job job;
  bring_up();
  desc = short_kprime(2, 20, 16'hb100);
  desc.max_iter = '0;
  stage_input(desc, 1);
  push_refused(desc, "K' 20 at Zc 2 with MAX_ITER 0");
  push_refused(short_kprime(2, 20, 16'hb101), "K' 20 at Zc 2");
  push_refused(short_kprime(3, 24, 16'hb102), "K' 24 at Zc 3");

  desc = short_kprime(3, 25, 16'hb103);
  stage_input(desc, 1);
  host.push_job(desc, 0, 1'b1, job);
  host.drain(200_000);
  $display("invalid_short_kprime: K' 25 at Zc 3, %s, %0d reads", record_text(job.record),
           u_mem.ar_count);
  if (u_mem.ar_count == 0) sb.fail("K' 25 at Zc 3 made no read");
  finish_test();
endtask

// the largest lifting size of the build decodes on both base graphs, the next size up is refused
function automatic int unsigned lift_size_above(input int unsigned zc);
  for (int unsigned next = zc + 1; next <= 384; next++) begin
    int unsigned odd;
    odd = next;
    while (odd % 2 == 0) odd = odd / 2;
    if (odd <= 15) return next;
  end
  return 0;
endfunction

task automatic test_zmax();
  mnc_desc_t   desc;
  int unsigned above;
  int unsigned reads;
  int unsigned writes;
  bring_up();
  for (int bg = 0; bg < 2; bg++) begin
    int unsigned k;
    k = bg_k(bg[0], Cfg.ZMax);
    desc = make_desc(bg[0], Cfg.ZMax, k, 1, e_for(2 * k + 4 * Cfg.ZMax, 2), 2, 0, 0, 8,
                     16'(16'hc000 + bg));
    run_job(desc, bg, 0);
  end
  host.drain(2_000_000);

  above = lift_size_above(Cfg.ZMax);
  if (above != 0) begin
    desc = job_at(make_desc(1'b0, above, bg_k(1'b0, above), 1, e_for(4 * above, 2), 2, 0, 0, 8,
                            16'hc0ff), 2);
    reads = u_mem.ar_count;
    writes = u_mem.aw_count;
    host.push(desc, 0, 1'b0);
    host.drain(50_000);
    if (u_mem.ar_count != reads || u_mem.aw_count != writes) begin
      sb.fail($sformatf("Zc %0d above ZMax %0d made %0d reads and %0d writes", above, Cfg.ZMax,
                        u_mem.ar_count - reads, u_mem.aw_count - writes));
    end
  end
  finish_test();
endtask

// a single SLVERR on a read and on a write is retried and the job succeeds
task automatic test_slverr_single();
  mnc_desc_t desc;
  mnc_tb_job job;
  bring_up();
  desc = job_at(small_bg2(16'hc001), 0);
  stage_input(desc, 0);
  u_mem.inject_error(in_addr_of(desc), in_addr_of(desc) + 15, 1, 1'b1, 1'b0, AxiRespSlvErr);
  host.push_job(desc, 0, 1'b1, job);
  host.drain(300_000);
  desc = job_at(small_bg2(16'hc002), 1);
  stage_input(desc, 0);
  u_mem.inject_error(OutAddr + JobStride, OutAddr + JobStride + 4095, 1, 1'b0, 1'b1, AxiRespSlvErr);
  host.push_job(desc, 0, 1'b1, job);
  host.drain(300_000);
  if (u_mem.errors_pending() != 0) sb.fail("an injected SLVERR was never taken");
  finish_test();
endtask

// two SLVERRs or a DECERR fault the job, it drains and the next job runs
task automatic test_bus_fault();
  mnc_desc_t desc;
  mnc_tb_job job;
  logic [31:0] status;
  int unsigned reads;
  int unsigned writes;
  bring_up();
  for (int unsigned variant = 0; variant < 3; variant++) begin
    desc = job_at(small_bg2(16'(16'hd000 + 16 * variant)), 2 * variant);
    stage_input(desc, 0);
    case (variant)
      0: u_mem.inject_error(in_addr_of(desc), in_addr_of(desc) + 15, 2, 1'b1, 1'b0, AxiRespSlvErr);
      1:
      u_mem.inject_error(OutAddr + JobStride * 2, OutAddr + JobStride * 2 + 4095, 2, 1'b0, 1'b1,
                         AxiRespSlvErr);
      default:
      u_mem.inject_error(in_addr_of(desc), in_addr_of(desc) + 4095, 1, 1'b1, 1'b0, AxiRespDecErr);
    endcase
    host.push_job(desc, 0, 1'b1, job);
    job.status = StatusFault;
    job.check_fields = 1'b0;
    sb.release_data(job);
    host.drain(500_000);
    if (u_mem.reads_in_flight != 0 || u_mem.writes_in_flight != 0) begin
      sb.fail($sformatf(
              "FAULT record posted with %0d reads and %0d writes outstanding",
              u_mem.reads_in_flight,
              u_mem.writes_in_flight
              ));
    end
    u_mem.clear_errors();
    host.apb_read(RegStatus, status);
    if ((status & StatusHalted) == 0)
      sb.fail($sformatf("STATUS 0x%08h not halted after a fault", status));
    host.apb_check(RegIrqStatus, IrqFault, IrqFault);
    host.apb_write(RegIrqStatus, IrqFault);

    // a job without combine or fence still runs while halted
    desc = job_at(small_bg2(16'(16'hd001 + 16 * variant)), 2 * variant + 1);
    stage_input(desc, 0);
    host.push(desc);
    host.drain(300_000);

    // a fenced job is aborted until the halt is cleared
    desc = job_at(small_bg2(16'(16'hd002 + 16 * variant)), 10 + variant);
    desc.fence = 1'b1;
    stage_input(desc, 0);
    reads  = u_mem.ar_count;
    writes = u_mem.aw_count;
    host.push_job(desc, 0, 1'b1, job);
    job.status = StatusAborted;
    job.check_fields = 1'b0;
    job.no_traffic = 1'b1;
    sb.release_data(job);
    host.drain(300_000);
    if (u_mem.ar_count != reads || u_mem.aw_count != writes) begin
      sb.fail($sformatf(
              "aborted job made %0d reads and %0d writes",
              u_mem.ar_count - reads,
              u_mem.aw_count - writes
              ));
    end
    host.apb_write(RegHaltClear, 32'h1);
    host.apb_check(RegStatus, 32'h0, StatusHalted);
  end
  finish_test();
endtask

// reset in mid-traffic, then an access in the first cycle after reset ends
task automatic test_reset_traffic();
  mnc_desc_t desc;
  int unsigned beats;
  logic [31:0] value;
  bit error;
  bring_up();
  beats = u_mem.r_beats;
  for (int unsigned j = 0; j < 3; j++) begin
    run_job(make_desc(ModelBg1, 64, 22 * 64, 1, 3000, 2, 0, 0, 8, 16'(32'he000 + j)), j, 1);
  end
  while (u_mem.r_beats < beats + 40) host.idle(1);
  if (u_mem.idle()) sb.fail("no AXI traffic in flight when reset was asserted");
  rst_n = 1'b0;
  apb_if.req = '0;
  host.idle(5);
  foreach (sb.jobs[i]) sb.release_data(sb.jobs[i]);
  sb.reset();
  host.ring_tail = 0;

  // the access starts in the cycle rst_n rises and waits for the internal release
  @(negedge clk);
  rst_n = 1'b1;
  host.access(1'b0, RegId, 32'h0, 4'h0, value, error);
  if (error || value != IdValue) sb.fail($sformatf("first access after reset read 0x%08h", value));
  host.apb_check(RegRingHead, 32'h0);
  host.apb_check(RegQueueSeq, 32'h0);
  host.apb_check(RegCtrl, 32'h0);
  host.apb_check(RegSchedLoad, 32'h0, SchedReady);
  host.idle(200);

  load_schedule();
  host.program_config();
  host.set_ctrl(1'b1, 1'b1);
  desc = small_bg2(16'he100);
  run_job(desc, 8, 0);
  host.drain(300_000);
  finish_test();
endtask

// a write in the very first cycle after reset changes the register
task automatic test_reset_first_write();
  rst_n = 1'b0;
  apb_if.req = '0;
  host.idle(4);
  sb.reset();
  rst_n = 1'b1;
  host.apb_write(RegRetryLimit, 32'h5);
  host.apb_check(RegRetryLimit, 32'h5, 32'hff);
  host.apb_write(RegRetryLimit, 32'h2);
  load_schedule();
  host.program_config();
  host.set_ctrl(1'b1, 1'b1);
  run_job(small_bg2(16'he201), 0, 0);
  host.drain(300_000);
  finish_test();
endtask

// registers, reset values and refused accesses
task automatic test_registers();
  bring_up();
  host.apb_check(RegVersion, {1'b0, 6'h0, 9'(Cfg.ZMax), 8'h1, 8'h0});
  host.apb_check(RegIrqCoalesce, 32'h1);
  host.apb_check(RegRetryLimit, 32'h2);
  host.apb_check(RegWdogLimit, 32'h0010_0000);
  host.apb_check(RegAlpha0, Alpha0Reset);
  host.apb_check(RegAlpha1, Alpha1Reset);
  host.apb_check(RegThresh, ThreshReset);
  host.apb_write_error(RegId, 32'h1);
  host.apb_write_error(12'h03C, 32'h1);
  host.apb_read_error(12'h03C);
  host.apb_read_error(12'h009);
  host.apb_write_error(RegRetryLimit, 32'h7, 4'h1);
  host.apb_check(RegRetryLimit, 32'h2);
  host.apb_write_error(RegThresh, 32'h0010_2030);
  host.apb_check(RegThresh, ThreshReset);
  host.apb_check(RegHaltClear, 32'h0);
  host.apb_check(RegDescPush, 32'h0);
  host.apb_write_error(RegRingTail, 32'h1);
  host.apb_check(RegStatus, 32'h0, 32'h1);
  host.push(invalid_desc(16'hf00d), 0, 1'b0);
  host.idle(500);
  host.apb_check(RegStatus, 32'h0, 32'h1);
  finish_test();
endtask

// completion interrupt after IRQ_COALESCE.COUNT records
task automatic test_irq_coalesce();
  logic [31:0] value;
  bring_up();
  host.apb_write(RegIrqEnable, IrqDone);
  host.apb_write(RegIrqStatus, 32'h3f);
  host.apb_write(RegIrqCoalesce, 32'h3);
  host.set_ctrl(1'b0, 1'b1);
  host.push(invalid_desc(16'hf001), 0, 1'b0);
  host.push(invalid_desc(16'hf002), 0, 1'b0);
  host.set_ctrl(1'b1, 1'b1);
  host.idle(500);
  host.apb_read(RegRingHead, value);
  if (value[4:0] != 5'd2) sb.fail($sformatf("RING_HEAD %0d after two jobs", value[4:0]));
  if (irq) sb.fail("interrupt before the coalescing count was reached");
  host.apb_check(RegIrqStatus, 32'h0, IrqDone);
  host.push(invalid_desc(16'hf003), 0, 1'b0);
  host.idle(500);
  if (!irq) sb.fail("no interrupt at the coalescing count");
  host.apb_check(RegIrqStatus, IrqDone, IrqDone);
  host.apb_write(RegIrqStatus, IrqDone);
  host.idle(2);
  if (irq) sb.fail("interrupt still high after DONE was cleared");

  // age timer, one record and 2 * 64 cycles
  host.apb_write(RegIrqCoalesce, 32'h0002_0010);
  host.push(invalid_desc(16'hf004), 0, 1'b0);
  host.idle(60);
  if (irq) sb.fail("interrupt before the age limit");
  host.idle(300);
  if (!irq) sb.fail("no interrupt after the age limit");
  host.apb_write(RegIrqStatus, IrqDone);
  host.apb_write(RegIrqCoalesce, 32'h1);
  finish_test();
endtask

// every job runs with the interrupt instead of polling
task automatic test_irq_jobs();
  bring_up();
  host.apb_write(RegIrqEnable, IrqDone);
  for (int unsigned j = 0; j < 3; j++) begin
    run_job(small_bg2(16'(16'hf100 + j)), j, j % 2);
    host.drain_irq(500_000);
  end
  finish_test();
endtask

// HARQ combining from stored regions, and write-back of the regions of the store jobs
task automatic test_harq();
  mnc_desc_t   desc;
  int unsigned zc;
  int unsigned ncb;
  int unsigned rv_order[4] = '{0, 2, 3, 1};
  int unsigned commands;
  bring_up();
  zc  = 20;
  ncb = 50 * zc;
  commands = wb_cmd_count;
  for (int unsigned step = 0; step < 4; step++) begin
    desc = make_desc(
        ModelBg2,
        zc,
        10 * zc - 6,
        2,
        e_for(
            10 * zc + 60 * step, 2
        ),
        2,
        rv_order[step],
        0,
        4,
        16'(16'h1100 + step)
    );
    desc = job_at(desc, step);
    desc.harq_combine = 1'b1;
    desc.harq_store = step[0];
    stage_harq_regions(desc);
    if (step == 3) stage_input(desc, 0);
    else stage_random_llrs(in_addr_of(desc), total_e(desc), 40);
    host.push(desc);
    if (step == 1) begin
      host.drain(1_000_000);
      if (wb_cmd_count == commands)
        sb.fail("a HARQ_STORE job made no write-back command, the build has no HARQ write-back");
    end
  end
  host.drain(2_000_000);
  for (int unsigned step = 0; step < 4; step++) begin
    $display("harq: job %0d made %0d read bursts in its HARQ regions", step, u_mem.reads_in(
             HarqAddr + 64'(step) * JobStride, HarqAddr + 64'(step) * JobStride + 64'hffff));
    if (u_mem.reads_in(
            HarqAddr + 64'(step) * JobStride, HarqAddr + 64'(step) * JobStride + 64'hffff
        ) == 0) begin
      sb.fail($sformatf("HARQ combine job %0d read nothing from its HARQ regions", step));
    end
  end
  $display("harq: %0d write-back commands", wb_cmd_count - commands);
  finish_test();
endtask

// stored values near saturation make the saturating additions visible
function automatic void stage_harq_regions(input mnc_desc_t desc);
  int unsigned ncb;
  ncb = int'(desc.ncb);
  for (int unsigned r = 0; r < int'(desc.num_cb); r++) begin
    longint unsigned region;
    region = harq_addr_of(desc) + 64'(r) * harq_stride(ncb);
    for (int unsigned k = 0; k < ncb; k++) begin
      poke(region + 64'(k), clip_llr(
           k % 5 == 0 ? 120 - $urandom_range(8, 0) : $urandom_range(254, 0) - 127));
    end
  end
endfunction

// dual-block mode with two and three blocks at Zc <= ZMax / 2
task automatic test_dual();
  mnc_desc_t desc;
  bring_up(1'b1, 1'b1);
  desc = make_desc(ModelBg2, 96, 10 * 96 - 24, 2, 1200, 2, 0, 0, 8, 16'h1201);
  desc.dual_allowed = 1'b1;
  desc.e1_first = 8'd1;
  desc.e1 = EWidth'(1800);
  run_job(desc, 0, 0);
  desc = make_desc(ModelBg1, 32, 22 * 32, 3, 1600, 2, 0, 0, 8, 16'h1202);
  desc.dual_allowed = 1'b1;
  run_job(desc, 1, 1);
  host.drain(2_000_000);
  finish_test();
endtask

// targets: decoded information rate, and cycles per iteration at Zc 384 of 1.25 cycles an edge
localparam real TargetMbps = 160.0;

function automatic int unsigned iteration_budget(input bit bg);
  return (bg == ModelBg1) ? 395 : 246;
endfunction

// prints a figure beside its target with the verdict, and returns whether the target is met
function automatic bit judge_figure(input string figure, input bit measured, input real value,
                                    input real target, input bit at_most, input string unit);
  string bound;
  bit    met;
  bound = $sformatf("%s %0.1f %s", at_most ? "at most" : "at least", target, unit);
  met = measured && (at_most ? value <= target : value >= target);
  if (!measured) $display("%s: not measured, target %s, MISSED", figure, bound);
  else $display("%s: %0.1f %s, target %s, %s", figure, value, unit, bound, met ? "met" : "MISSED");
  return met;
endfunction

// a rate figure counts only if every block ran its 8 iterations
function automatic bit ran_iterations(input mnc_tb_job job, input int unsigned iterations);
  if (int'(job.record.total_iter) == int'(job.desc.num_cb) * int'(iterations)) return 1'b1;
  $display("tag %h: %0d iterations in %0d blocks, expected %0d each", job.desc.tag,
           job.record.total_iter, job.desc.num_cb, iterations);
  return 1'b0;
endfunction

// a block counts for a throughput or iteration figure only if it never converged, so every
// layer of every iteration ran, the last included
function automatic bit ran_unconverged(input mnc_tb_job job, input int unsigned iterations);
  if (!ran_iterations(job, iterations)) return 1'b0;
  if (job.record.unconverged == job.desc.num_cb && job.record.status == StatusFail &&
      job.record.retries == 0) begin
    return 1'b1;
  end
  $display("tag %h: %0d of %0d blocks unconverged, %s", job.desc.tag, job.record.unconverged,
           job.desc.num_cb, record_text(job.record));
  return 1'b0;
endfunction

// BG1, Zc 384, 46 layers, 8 iterations, no early termination, latency 100, overlap on,
// with random LLRs, so no block converges and each runs its full 8 iterations
task automatic test_throughput();
  mnc_desc_t desc;
  int unsigned blocks;
  longint unsigned start;
  longint unsigned first_done;
  longint unsigned second_span;
  bit measured;
  bit met;
  real seconds;
  real rate;
  real second_rate;
  bring_up(1'b1);
  u_mem.set_fixed_latency(100);
  u_mem.set_backpressure(100, 100);
  blocks = 4;
  desc = make_desc(ModelBg1, 384, 22 * 384, blocks, 66 * 384, 2, 0, 0, 8, 16'h1301);
  desc.early_term = 1'b0;
  start = cycle;
  run_job(desc, 0, 1);
  desc.tag = 16'h1302;
  run_job(desc, 1, 1);
  host.drain(4_000_000);

  measured = sb.posted.size() == 2;
  if (measured) measured = ran_unconverged(sb.posted[0], 8) && ran_unconverged(sb.posted[1], 8);
  first_done = measured ? sb.posted[0].record_cycle : cycle;
  seconds = real'(cycle - start) / real'(ClockHz);
  rate = real'(2 * blocks * (22 * 384 - 24)) / seconds / 1.0e6;
  $display("throughput: %0d blocks in %0d cycles, %0.1f cycles per block, %0.1f Mb/s at 64 MHz",
           2 * blocks, cycle - start, real'(cycle - start) / real'(2 * blocks), rate);
  second_span = measured ? sb.posted[1].record_cycle - first_done : 0;
  second_rate = 0.0;
  if (measured) begin
    second_rate = real'(blocks * (22 * 384 - 24)) * real'(ClockHz) / real'(second_span) / 1.0e6;
  end
  if (measured) begin
    $display("throughput: second job %0d cycles after the first, %0.1f cycles per block, %0.1f Mb/s",
             second_span, real'(second_span) / real'(blocks), second_rate);
  end

  // both figures are printed before a failure, because the simulator stops at the first
  met = judge_figure("throughput from the first push", measured, rate, TargetMbps, 1'b0, "Mb/s");
  met &= judge_figure("throughput of the second job after the first record", measured,
                      second_rate, TargetMbps, 1'b0, "Mb/s");
  if (!met) sb.fail("throughput target missed or not measured");
  finish_test();
endtask

// cycles per iteration from two iteration limits at Zc 384, overlap off
task automatic test_iteration_cycles();
  mnc_desc_t desc;
  longint unsigned span[2];
  int unsigned iterations[2] = '{4, 12};
  bit met;
  bring_up(1'b0);
  u_mem.set_backpressure(100, 100);
  u_mem.set_fixed_latency(20);
  met = 1'b1;
  for (int bg = 0; bg < 2; bg++) begin
    bit measured;
    measured = 1'b1;
    for (int unsigned run = 0; run < 2; run++) begin
      longint unsigned start;
      mnc_tb_job       job;
      desc = make_desc(
          bg[0],
          384,
          bg_k(
              bg[0], 384
          ),
          1,
          bg_n(
              bg[0], 384
          ),
          2,
          0,
          0,
          iterations[run],
          16'(32'h1400 + 2 * bg + run)
      );
      desc.early_term = 1'b0;
      desc = job_at(desc, 2 * bg + run);
      stage_input(desc, 1);
      start = cycle;
      host.push_job(desc, 0, 1'b1, job);
      host.drain(2_000_000);
      span[run] = cycle - start;
      if (job.seen == 0 || !ran_unconverged(job, iterations[run])) measured = 1'b0;
    end
    met &= judge_figure(
        $sformatf("iteration cycles: BG%0d Zc 384, polled to 32 cycles", bg + 1), measured,
        real'(span[1] - span[0]) / real'(iterations[1] - iterations[0]),
        real'(iteration_budget(bg[0])), 1'b1, "cycles");
  end
  if (!met) sb.fail("cycles per iteration at Zc 384 missed or not measured");
  finish_test();
endtask


// generated cases: channel LLRs from an encoded transport block, checked against the model and
// against the transmitted block where the model decodes it
task automatic test_cases();
  string folder;
  string names[$];
  string only;
  mnc_model_case tc[$];
  mnc_tb_job jobs[$];
  mnc_desc_t desc;
  mnc_tb_job job;
  bring_up(1'b1);
  folder = "dv/tests/cases";
  void'($value$plusargs("cases=%s", folder));
  if (mnc_model_case::read_list(
          {folder, "/decode_list.txt"}, names
      ) != 0 || names.size() == 0) begin
    $fatal(1, "no decode list in %s", folder);
  end
  if ($value$plusargs("case=%s", only)) begin
    names.delete();
    names.push_back(only);
  end
  foreach (names[i]) begin
    mnc_model_case item;
    item = new();
    if (item.load(folder, names[i]) != 0) $fatal(1, "cannot read case %s", names[i]);
    desc = item.desc(InAddr + 64'(i) * JobStride, OutAddr + 64'(i) * JobStride,
                     HarqAddr + 64'(i) * JobStride);
    desc.tag = 16'(16'h2000 + i);
    if (item.params.exists("alpha0")) begin
      host.program_config(32'(item.params["alpha0"]), 32'(item.params["alpha1"]),
                          32'(item.params["thresh"]));
    end
    for (int unsigned b = 0; b < item.get("llr_bytes"); b++) begin
      poke(InAddr + 64'(i) * JobStride + 64'(b), item.llr[b]);
    end
    host.push_job(desc, 0, 1'b1, job);
    $display("case %s: model status %0d, iterations %0d, blocks failed %0d", names[i],
             job.model.record.status, job.model.record.total_iter, job.model.record.cb_crc_fail);
    tc.push_back(item);
    jobs.push_back(job);
  end
  host.drain(20_000_000);

  // the transmitted block where the model recovers it
  foreach (jobs[i]) begin
    int unsigned bytes;
    int unsigned wrong;
    bytes = tc[i].get("out_bytes");
    wrong = 0;
    if (jobs[i].model.record.status == StatusOk) begin
      for (int unsigned b = 0; b < bytes && b < tc[i].tb.size(); b++) begin
        if (u_mem.read_byte(OutAddr + 64'(i) * JobStride + 64'(b)) != tc[i].tb[b]) wrong++;
      end
      if (wrong != 0)
        sb.fail($sformatf(
                "case %s: %0d output bytes differ from the transmitted block", names[i], wrong));
    end
    $display(
        "case %s: status %0d, %0d cycles from push to record, %0d bytes differ from the source",
        names[i], jobs[i].record.status, jobs[i].record_cycle - jobs[i].push_cycle, wrong);
  end
  finish_test();
endtask

// a stage without progress trips the watchdog, the job faults within its bound
task automatic test_watchdog();
  mnc_desc_t desc;
  mnc_tb_job job;
  logic [31:0] count;
  logic [31:0] entry;
  bit tripped;
  bring_up();
  host.apb_write(RegWdogLimit, 32'd400);
  host.apb_write(RegRetryLimit, 32'd1);
  host.apb_write(RegLogCount, 32'h0);
  sb.wdog_limit  = 400;
  sb.retry_limit = 1;
  u_mem.set_fixed_latency(3000);
  desc = job_at(small_bg2(16'h1501), 0);
  stage_input(desc, 0);
  host.push_job(desc, 0, 1'b1, job);
  job.status = StatusFault;
  job.check_fields = 1'b0;
  sb.release_data(job);
  host.drain(100_000);
  host.apb_read(RegLogCount, count);
  tripped = 1'b0;
  for (int unsigned i = 0; i < count[15:0] && i < Cfg.FaultLogDepth; i++) begin
    host.apb_read(RegLogEntry + 12'(4 * i), entry);
    $display("fault log %0d: kind %0d unit %0d cb %0d tag %h", i, entry[3:0], entry[7:4],
             entry[15:8], entry[31:16]);
    if (entry[3:0] == FaultWatchdog && entry[31:16] == 16'h1501) tripped = 1'b1;
  end
  if (!tripped) sb.fail("no WATCHDOG entry in the fault log");

  // normal latency, default limits, the next job runs
  u_mem.set_latency(1, 128);
  host.apb_write(RegWdogLimit, 32'h0010_0000);
  host.apb_write(RegRetryLimit, 32'd2);
  sb.wdog_limit  = 32'h0010_0000;
  sb.retry_limit = 2;
  host.apb_write(RegHaltClear, 32'h1);
  run_job(small_bg2(16'h1502), 1, 0);
  host.drain(300_000);
  finish_test();
endtask

// the first block after power-up, then the same input again: both must equal the model
task automatic test_first_block();
  mnc_desc_t desc;
  mnc_desc_t again;
  bring_up();
  desc = make_desc(ModelBg1, 44, 22 * 44 - 16, 2, 2 * 22 * 44 + 6, 2, 0, 0, 8, 16'h1601);
  desc = job_at(desc, 0);
  stage_input(desc, 0);
  host.push(desc);
  again = desc;
  again.tag = 16'h1602;
  set_addresses(again, in_addr_of(desc), OutAddr + JobStride, HarqAddr + JobStride);
  host.push(again);
  host.drain(2_000_000);
  begin
    int unsigned differ;
    differ = 0;
    for (longint unsigned b = 0; b < 2 * (22 * 44 - 40) / 8; b++) begin
      if (u_mem.read_byte(OutAddr + b) != u_mem.read_byte(OutAddr + JobStride + b)) differ++;
    end
    if (differ != 0)
      sb.fail($sformatf("the two decodes of one input differ in %0d output bytes", differ));
  end
  finish_test();
endtask

task automatic run_test(input string name);
  case (name)
    "smoke":             test_smoke();
    "cases":             test_cases();
    "lift_sizes":        test_lift_sizes();
    "fillers":           test_fillers();
    "ncb_rv3":           test_ncb_rv3();
    "repetition":        test_repetition();
    "crc_single":        test_crc_single();
    "multi_cb":          test_multi_cb();
    "back_to_back":      test_back_to_back();
    "priority":          test_priority();
    "queue_full":        test_queue_full();
    "ring_full":         test_ring_full();
    "ring_read_post":    test_ring_read_post();
    "invalid":           test_invalid();
    "invalid_short_kprime": test_invalid_short_kprime();
    "dual_split":        test_dual_split();
    "retry_limit":       test_retry_limit();
    "slverr_single":     test_slverr_single();
    "bus_fault":         test_bus_fault();
    "reset_traffic":     test_reset_traffic();
    "reset_first_write": test_reset_first_write();
    "registers":         test_registers();
    "irq_coalesce":      test_irq_coalesce();
    "irq_jobs":          test_irq_jobs();
    "harq":              test_harq();
    "dual":              test_dual();
    "dual_early":        test_dual_early();
    "dec_paths":         test_dec_paths();
    "first_block":       test_first_block();
    "watchdog":          test_watchdog();
    "throughput":        test_throughput();
    "iteration_cycles":  test_iteration_cycles();
    "seu":               test_seu();
    "harq_order":        test_harq_order();
    "harq_fault":        test_harq_fault();
    "upset_readout":     test_upset_readout();
    "upset_dec_shifter": test_upset_dec_shifter();
    "upset_tmr":         test_upset_tmr();
    "upset_class":       test_upset_class();
    "upset_queue":       test_upset_queue();
    "upset_ring":        test_upset_ring();
    "upset_hold":        test_upset_hold();
    "zmax":              test_zmax();
    "priority_late":     test_priority_late();
    "abort_idle":        test_abort_idle();
    "upset_reach":       test_upset_reach();
    "upset_sched_double": test_upset_sched_double();
    "harq_slverr":       test_harq_slverr();
    "upset_tmr_all":     test_upset_tmr_all();
    "error_charge":      test_error_charge();
    "reset_decode":      test_reset_decode();
    "abort_idle_bound":  test_abort_idle_bound();
    "abort_idle_unit":   test_abort_idle_unit();
    "queue_full_dispatch": test_queue_full_dispatch();
    "error_count_halves": test_error_count_halves();
    "upset_log_forward": test_upset_log_forward();
    "upset_output_retry": test_upset_output_retry();
    "fillers_qm":        test_fillers_qm();
    "harq_after_fail":   test_harq_after_fail();
    "dual_fail":         test_dual_fail();
    "harq_zc384_qm8":    test_harq_zc384_qm8();
    "load_random":       test_load_random();
    "load_edge_fillers": test_load_edge_fillers();
    "load_edge_lengths": test_load_edge_lengths();
    "zmax96_bank_rmw":   test_zmax96_bank_rmw();
    "zmax96_harq_store": test_zmax96_harq_store();
    "zmax96_harq_combine": test_zmax96_harq_combine();
    "zmax96_dual_pairing": test_zmax96_dual_pairing();
    "zmax96_dual_harq":  test_zmax96_dual_harq();
    "zmax96_dual_overlap": test_zmax96_dual_overlap();
    "zmax96_dual_boundary": test_zmax96_dual_boundary();
    "ncb_rv3_z384_wrap": test_ncb_rv3_z384_wrap();
    "ncb_fillers_wrap":  test_ncb_fillers_wrap();
    "kprime_2zc":        test_kprime_2zc();
    "harq_abort_reload": test_harq_abort_reload();
    "harq_wb_overlap":   test_harq_wb_overlap();
    "harq_wb_lengths":   test_harq_wb_lengths();
    "harq_wb_stall":     test_harq_wb_stall();
    "harq_wb_combine":   test_harq_wb_combine();
    "harq_wb_abort":     test_harq_wb_abort();
    "throughput_steady": test_throughput_steady();
    "codec_smoke":       test_codec_smoke();
    "codec_cases":       test_codec_cases();
    "codec_loopback":    test_codec_loopback();
    "codec_mixed":       test_codec_mixed();
    "codec_invalid":     test_codec_invalid();
    "codec_slverr":      test_codec_slverr();
    "codec_upset":       test_codec_upset();
    "codec_random":      test_codec_random();
    "codec_reset":       test_codec_reset();
    "codec_watchdog":    test_codec_watchdog();
    "codec_fence":       test_codec_fence();
    "codec_stream_decode": test_codec_stream_decode();
    "decode_parity_only": test_decode_parity_only();
    "encode_invalid_decode_only": test_encode_invalid_decode_only();
    "upset_rmw_word":    test_upset_rmw_word();
    "upset_wb_funnel":   test_upset_wb_funnel();
    "upset_split":       test_upset_split();
    "upset_tb_crc":      test_upset_tb_crc();
    "upset_sched_repair": test_upset_sched_repair();
    "upset_cfg":         test_upset_cfg();
    "upset_desc_answer": test_upset_desc_answer();
    "upset_regs_tmr":    test_upset_regs_tmr();
    "upset_wout_harq":   test_upset_wout_harq();
    "upset_judge_retried": test_upset_judge_retried();
    "upset_fifo":        test_upset_fifo();
    "upset_enc_fifo_idle": test_upset_enc_fifo_idle();
    "apb_regfile":       test_apb_regfile();
    "apb_effects":       test_apb_effects();
    "apb_queue_fill":    test_apb_queue_fill();
    default:             run_codec_test(name);
  endcase
endtask

function automatic mnc_desc_t harq_desc(input int unsigned num_cb, input int unsigned rv,
                                        input logic [15:0] tag);
  return make_desc(ModelBg2, 20, 10 * 20 - 6, num_cb, e_for(10 * 20 + 100, 2), 2, rv, 0, 6, tag);
endfunction

function automatic longint unsigned store_end(input mnc_desc_t desc);
  return harq_addr_of(desc) + 64'(desc.num_cb) * harq_stride(int'(desc.ncb)) - 1;
endfunction

// A stores, B combines onto the same region, queued together with slow write responses; then
// combine jobs on distinct regions overlap and on the same region are ordered
task automatic test_harq_order();
  mnc_desc_t       desc[6];
  bring_up();
  u_mem.set_write_response_delay(400);

  // A and B on one region, pushed while dispatch is off
  host.set_ctrl(1'b0, 1'b1);
  desc[0] = job_at(harq_desc(1, 0, 16'h1a00), 0);
  desc[0].harq_store = 1'b1;
  stage_harq(desc[0]);
  stage_input(desc[0], 0);
  desc[1] = job_at(harq_desc(1, 2, 16'h1a01), 1);
  set_addresses(desc[1], in_addr_of(desc[1]), OutAddr + JobStride, harq_addr_of(desc[0]));
  desc[1].harq_combine = 1'b1;
  desc[1].harq_store = 1'b1;
  stage_input(desc[1], 0);
  host.push(desc[0]);
  host.push(desc[1]);
  host.set_ctrl(1'b1, 1'b1);
  host.drain(1_000_000);
  check_order(desc[0], desc[1], 1'b0);

  // distinct regions, then one region, each pair combining and storing
  for (int unsigned pair = 0; pair < 2; pair++) begin
    host.set_ctrl(1'b0, 1'b1);
    for (int unsigned j = 0; j < 2; j++) begin
      int unsigned n;
      n = 2 + 2 * pair + j;
      desc[n] = job_at(harq_desc(1, 2 * j, 16'(16'h1a02 + n)), n);
      if (pair == 1 && j == 1) begin
        set_addresses(desc[n], in_addr_of(desc[n]), out_addr_of(desc[n]), harq_addr_of(desc[n-1]));
      end else begin
        stage_harq(desc[n]);
      end
      desc[n].harq_combine = 1'b1;
      desc[n].harq_store = 1'b1;
      stage_input(desc[n], 0);
      host.push(desc[n]);
    end
    host.set_ctrl(1'b1, 1'b1);
    host.drain(1_000_000);
    check_order(desc[2+2*pair], desc[3+2*pair], pair == 0);
  end
  finish_test();
endtask

function automatic longint unsigned out_addr_of(input mnc_desc_t desc);
  return mnc_model_job::addr_of(desc.out_addr_hi, desc.out_addr_lo);
endfunction

// the later job's first HARQ read against the earlier job's writes: on a shared region no
// write issued before that read may still wait for its response, and on distinct regions the
// read comes before the earlier job's last write response
function automatic void check_order(input mnc_desc_t earlier, input mnc_desc_t later,
                                    input bit distinct);
  longint unsigned first_read;
  longint unsigned last_response;
  int unsigned     before_read;
  int unsigned     pending;
  // when both combine, the two preloads of the region take the same number of bursts, and the
  // later job's are the second half
  begin
    longint unsigned reads[$];
    foreach (u_mem.ar_log[i]) begin
      if (u_mem.ar_log[i] >= harq_addr_of(later) && u_mem.ar_log[i] <= store_end(later))
        reads.push_back(u_mem.ar_cycle_log[i]);
    end
    first_read = 0;
    if (reads.size() != 0) begin
      first_read = (earlier.harq_combine && !distinct) ? reads[reads.size()/2] : reads[0];
    end
  end
  last_response = u_mem.last_response_in(harq_addr_of(earlier), store_end(earlier));
  before_read = 0;
  pending = 0;
  foreach (u_mem.write_log[i]) begin
    if (u_mem.write_log[i].addr >= harq_addr_of(later) && u_mem.write_log[i].addr <= store_end(later)
        && u_mem.write_log[i].aw_cycle < first_read) begin
      before_read++;
      if (u_mem.write_log[i].b_cycle >= first_read) pending++;
    end
  end
  $display(
      "harq_order: tags %h then %h on %s region, first read at %0d, last write response in the earlier region at %0d, %0d writes in the region before the read, %0d of them unanswered",
      earlier.tag, later.tag, distinct ? "a distinct" : "the same", first_read, last_response,
      before_read, pending);
  if (first_read == 0) sb.fail($sformatf("tag %h made no HARQ read", later.tag));
  if (!distinct && before_read == 0)
    sb.fail($sformatf("tag %h read its region before any write of tag %h", later.tag, earlier.tag));
  if (!distinct && pending != 0) begin
    sb.fail($sformatf("tag %h read the shared region with %0d writes still unanswered", later.tag,
                      pending));
  end
  if (distinct && first_read > last_response) begin
    sb.fail($sformatf(
            "tag %h on a distinct region read at cycle %0d, after the earlier job's last write response at %0d",
            later.tag, first_read, last_response));
  end
endfunction

// two SLVERRs on one block's write-back fault the job, which names its first incomplete region;
// a queued combine job is aborted, and one pushed before HALT_CLEAR too
task automatic test_harq_fault();
  mnc_desc_t       desc;
  mnc_desc_t       later;
  mnc_tb_job       faulted;
  mnc_tb_job       job;
  longint unsigned stride;
  int unsigned     incomplete;
  int unsigned     wrong;
  bring_up();
  u_mem.set_write_response_delay(100);
  host.set_ctrl(1'b0, 1'b1);
  desc = job_at(harq_desc(3, 0, 16'h1b00), 0);
  desc.harq_store = 1'b1;
  stride = harq_stride(int'(desc.ncb));
  stage_harq(desc);
  stage_input(desc, 0);
  // one beat inside block 1's region, so both errors meet the same burst and its resend
  u_mem.inject_error(harq_addr_of(desc) + stride + 512, harq_addr_of(desc) + stride + 527, 2, 1'b0,
                     1'b1, AxiRespSlvErr);
  host.push_job(desc, 0, 1'b1, faulted);
  faulted.status = StatusFault;
  faulted.check_fields = 1'b0;
  sb.release_data(faulted);

  later = job_at(harq_desc(1, 2, 16'h1b01), 1);
  later.harq_combine = 1'b1;
  stage_harq(later);
  stage_input(later, 0);
  host.push_job(later, 0, 1'b1, job);
  job.status = StatusAborted;
  job.check_fields = 1'b0;
  sb.release_data(job);
  host.set_ctrl(1'b1, 1'b1);
  host.drain(1_000_000);

  // the named region and every region below it
  incomplete = int'(faulted.record.harq_incomplete);
  $display("harq_fault: %s", record_text(faulted.record));
  if (incomplete > 1) sb.fail($sformatf("HARQ_INCOMPLETE %0d, expected 1 or below", incomplete));
  wrong = 0;
  for (int unsigned r = 0; r < incomplete && r < 3; r++) begin
    for (int unsigned k = 0; k < int'(desc.ncb); k++) begin
      longint unsigned addr;
      addr = harq_addr_of(desc) + 64'(r) * stride + 64'(k);
      if (u_mem.read_byte(addr) != faulted.model.harq_out[addr]) wrong++;
    end
  end
  if (wrong != 0) sb.fail($sformatf("%0d bytes wrong below the incomplete region", wrong));
  if (u_mem.errors_pending() != 0) sb.fail("an injected SLVERR was never taken");

  // still halted: a combine job is aborted at dispatch without memory access
  later = job_at(harq_desc(1, 2, 16'h1b02), 2);
  later.harq_combine = 1'b1;
  stage_harq(later);
  stage_input(later, 0);
  host.push_job(later, 0, 1'b1, job);
  job.status = StatusAborted;
  job.check_fields = 1'b0;
  job.no_traffic = 1'b1;
  sb.release_data(job);
  host.drain(200_000);

  // after HALT_CLEAR the same job runs
  host.apb_write(RegHaltClear, 32'h1);
  later.tag = 16'h1b03;
  host.push(later);
  host.drain(500_000);
  finish_test();
endtask

`include "mnc_tb_spec_tests.svh"
`include "mnc_tb_vharq_tests.svh"
`include "mnc_tb_vapb_tests.svh"
`include "mnc_tb_vload_tests.svh"
`include "mnc_tb_ratrec_tests.svh"
`include "mnc_tb_vz96_tests.svh"
