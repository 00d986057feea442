// instances of the shared FIFO, by index
localparam int unsigned FifoReadout = 0;
localparam int unsigned FifoCrcOut = 1;
localparam int unsigned FifoDecStream0 = 2;
localparam int unsigned FifoDecStream1 = 3;
localparam int unsigned FifoEncOut = 4;
localparam int unsigned FifoEncStream0 = 5;
localparam int unsigned FifoEncStream1 = 6;
localparam int unsigned FifoPack0 = 7;
localparam int unsigned FifoPack1 = 8;
localparam int unsigned FifoSites = 9;

string fifo_paths[FifoSites] = '{
    "u_dut.u_dec.u_ctl.u_readout.u_hd_fifo",
    "u_dut.u_crc.u_out_fifo",
    "u_dut.u_sched.u_stream.g_copy[0].u_stream.u_fifo",
    "u_dut.u_sched.u_stream.g_copy[1].u_stream.u_fifo",
    "u_dut.g_codec.u_enc.u_out.u_fifo",
    "u_dut.u_sched.g_enc.u_enc_stream.g_copy[0].u_stream.u_fifo",
    "u_dut.u_sched.g_enc.u_enc_stream.g_copy[1].u_stream.u_fifo",
    "u_dut.g_codec.u_ratmatch.u_stream.g_copy[0].u_pack.u_fifo",
    "u_dut.g_codec.u_ratmatch.u_stream.g_copy[1].u_pack.u_fifo"
};

`define MNC_TB_FIFO_READ(index, path) \
  index: begin \
    count = 32'(path.count_q); \
    ptr_width = $bits(path.rd_ptr_q); \
  end

`define MNC_TB_FIFO_ERROR(index, path) \
  if (rst_n && path.error_o === 1'b1) fifo_error_cycles[index]++; \
  if (rst_n && path.count_q != 0) fifo_held_cycles[index]++;

`define MNC_TB_FIFO_DECODE(macro) \
  `macro(FifoReadout, u_dut.u_dec.u_ctl.u_readout.u_hd_fifo) \
  `macro(FifoCrcOut, u_dut.u_crc.u_out_fifo) \
  `macro(FifoDecStream0, u_dut.u_sched.u_stream.g_copy[0].u_stream.u_fifo) \
  `macro(FifoDecStream1, u_dut.u_sched.u_stream.g_copy[1].u_stream.u_fifo)

`ifdef MNC_TB_CODEC
`define MNC_TB_FIFO_CODEC(macro) \
  `macro(FifoEncOut, u_dut.g_codec.u_enc.u_out.u_fifo) \
  `macro(FifoEncStream0, u_dut.u_sched.g_enc.u_enc_stream.g_copy[0].u_stream.u_fifo) \
  `macro(FifoEncStream1, u_dut.u_sched.g_enc.u_enc_stream.g_copy[1].u_stream.u_fifo) \
  `macro(FifoPack0, u_dut.g_codec.u_ratmatch.u_stream.g_copy[0].u_pack.u_fifo) \
  `macro(FifoPack1, u_dut.g_codec.u_ratmatch.u_stream.g_copy[1].u_pack.u_fifo)
`else
`define MNC_TB_FIFO_CODEC(macro)
`endif

// the count of an instance and the width of its pointers, wrap bit included
function automatic void fifo_read(input int unsigned site, output int unsigned count,
                                  output int unsigned ptr_width);
  count = 0;
  ptr_width = 0;
  case (site)
    `MNC_TB_FIFO_DECODE(MNC_TB_FIFO_READ)
    `MNC_TB_FIFO_CODEC(MNC_TB_FIFO_READ)
    default: $fatal(1, "FIFO %s is not in this build", fifo_paths[site]);
  endcase
endfunction

// cycles in which each instance raised error_o, and in which it held entries
int unsigned fifo_error_cycles[FifoSites];
int unsigned fifo_held_cycles[FifoSites];

initial begin
  foreach (fifo_error_cycles[i]) fifo_error_cycles[i] = 0;
  foreach (fifo_held_cycles[i]) fifo_held_cycles[i] = 0;
end

always @(posedge clk) begin
  `MNC_TB_FIFO_DECODE(MNC_TB_FIFO_ERROR)
  `MNC_TB_FIFO_CODEC(MNC_TB_FIFO_ERROR)
end

`undef MNC_TB_FIFO_READ
`undef MNC_TB_FIFO_ERROR
`undef MNC_TB_FIFO_DECODE
`undef MNC_TB_FIFO_CODEC

// one flip of a FIFO's count or pointer
typedef struct {
  string       field;
  int          bit_index;
  int unsigned occurrence;
} fifo_flip_t;

// A flip at once (occurrence 0), or in the occurrence-th cycle in which the instance holds an
// entry, so that the flip empties a FIFO with data in it. A negative bit is counted from the
// top, so -1 is a pointer's wrap bit.
task automatic fifo_flip_when(input int unsigned site, input fifo_flip_t flip, ref bit stop,
                              output bit hit, output string what);
  int unsigned seen;
  int unsigned count;
  int unsigned ptr_width;
  int unsigned bit_index;
  int unsigned errors;
  hit = 1'b0;
  what = "";
  seen = 0;
  while (!hit && !stop) begin
    @(negedge clk);
    fifo_read(site, count, ptr_width);
    if (flip.occurrence != 0) begin
      if (count == 0) continue;
      seen++;
      if (seen < flip.occurrence) continue;
    end
    bit_index = flip.bit_index >= 0 ? flip.bit_index : int'(ptr_width) + flip.bit_index;
    errors = fifo_error_cycles[site];
    flip_flop_now({fifo_paths[site], ".", flip.field}, bit_index);
    what = $sformatf("%s.%s bit %0d at cycle %0d with %0d entries held", fifo_paths[site],
                     flip.field, bit_index, cycle, count);
    @(negedge clk);
    if (fifo_error_cycles[site] == errors) begin
      sb.fail($sformatf("%s: error_o did not rise after the flip", what));
    end
    hit = 1'b1;
  end
endtask

// the bound of the campaign, past which a job counts as hung
function automatic longint unsigned decode_bound(input mnc_desc_t desc, input int unsigned wdog);
  return 2 * (64'(desc.num_cb) + 1) * 64'(8 + 7 * sb.retry_limit) * 64'(wdog) + 8;
endfunction

// The decode job of campaign kind 1 with an optional flip, judged by the campaign's rule. A job
// that does not end correct is followed by a clean job of its kind, and the block is reset
// after every end but correct or flagged and retried.
task automatic fifo_decode_run(input int unsigned site, input bit with_flip, input fifo_flip_t flip,
                               input string note, input int unsigned n, input int unsigned wdog,
                               inout upset_counts_t last_counts, output upset_end_e ending,
                               output bit flagged);
  mnc_desc_t       desc;
  mnc_tb_job       job;
  mnc_record_t     rec;
  bit              got;
  bit              lost;
  bit              hit;
  // static, because the injecting thread below shares them
  static bit       stop;
  static bit       stopped;
  longint unsigned bound;
  string           detail;
  string           what;

  desc = job_at(upset_job(1, 16'(16'h6e00 + n)), 4 + n % 4);
  stage_input(desc, 0);
  u_mem.clear_written();
  bound = decode_bound(desc, wdog);
  push_quiet(desc, 0, job);
  stop = 1'b0;
  stopped = 1'b0;
  hit = 1'b0;
  what = note;
  if (with_flip) begin
    fork
      begin
        fifo_flip_when(site, flip, stop, hit, what);
        stopped = 1'b1;
      end
    join_none
  end
  got  = 1'b0;
  lost = 1'b0;
  ring_moved_back = 1'b0;
  while (!got && !ring_moved_back && cycle - job.push_cycle < bound) begin
    host.idle(32);
    take_record(got, lost, rec);
  end
  stop = 1'b1;
  if (with_flip) wait (stopped);
  job.seen = 1;
  judge_job(job, got, lost, rec, bound, last_counts, ending, flagged, detail);
  if (with_flip && !hit) sb.fail($sformatf("%s: the job ended before the flip", fifo_paths[site]));

  if (ending != EndCorrect) print_fault_log(n);
  if (ending != EndCorrect && ending != EndHang) begin
    bit clean;
    clear_fault(got, lost, rec);
    sb.jobs.delete();
    sb.posted.delete();
    probe_job(1, n, wdog, bound, clean);
    settle_end(ending, clean, detail);
    host.apb_write(RegIrqStatus, 32'h3f);
  end
  report_fifo_run(site, what, "decode", ending, flagged, detail, n);
  if (ending != EndCorrect && ending != EndRetried) seu_bring_up(wdog);
  read_upset_counts(last_counts);
  sb.jobs.delete();
  sb.posted.delete();
endtask

// the fault log entries of a job that did not end correct
task automatic print_fault_log(input int unsigned n);
  logic [31:0] count;
  logic [31:0] entry;
  host.apb_read(RegLogCount, count);
  for (int unsigned i = 0; i < count[15:0] && i < Cfg.FaultLogDepth; i++) begin
    host.apb_read(RegLogEntry + 12'(4 * i), entry);
    $display("upset_fifo %0d: log %0d kind %0d unit %0d cb %0d tag %h", n, i, entry[3:0],
             entry[7:4], entry[15:8], entry[31:16]);
  end
endtask

// one line per run, and a failure for a miss
function automatic void report_fifo_run(input int unsigned site, input string what,
                                        input string kind, input upset_end_e ending,
                                        input bit flagged, input string detail,
                                        input int unsigned n);
  $display("upset_fifo %0d: %s job, %s: %s%s, %s", n, kind, what, end_text(ending),
           flagged ? ", counted" : "", detail);
  if (ending != EndCorrect && ending != EndRetried) begin
    sb.fail($sformatf("%s job after %s ended %s, expected correct, or flagged and retried",
                      kind, what, end_text(ending)));
  end
endfunction

`ifdef MNC_TB_CODEC
function automatic longint unsigned encode_bound(input mnc_desc_t desc, input int unsigned wdog);
  return 64'(6 * int'(desc.num_cb) + 3 * sb.retry_limit + 1) * 64'(wdog + 1) + 64'(8 + wdog) +
      1000;
endfunction

// an encode job of a case with an optional flip, judged as in the codec campaign
task automatic fifo_encode_run(input int unsigned site, input bit with_flip,
                               input fifo_flip_t flip, input string note,
                               input mnc_tb_codec_case item,
                               input int unsigned n, input int unsigned wdog,
                               inout upset_counts_t last_counts, output upset_end_e ending,
                               output bit flagged);
  mnc_desc_t       desc;
  mnc_record_t     rec;
  bit              got;
  bit              lost;
  bit              hit;
  static bit       stop;
  static bit       stopped;
  longint unsigned bound;
  longint unsigned push_cycle;
  string           detail;
  string           what;

  desc = seu_encode_desc(item, 4 + n % 4, 16'(16'h6f00 + n));
  u_mem.clear_written();
  bound = encode_bound(desc, wdog);
  host.stage_desc(desc);
  host.apb_write(RegDescPush, 32'h0);
  push_cycle = cycle;
  stop = 1'b0;
  stopped = 1'b0;
  hit = 1'b0;
  what = note;
  if (with_flip) begin
    fork
      begin
        fifo_flip_when(site, flip, stop, hit, what);
        stopped = 1'b1;
      end
    join_none
  end
  ring_moved_back = 1'b0;
  wait_record(push_cycle, bound, got, lost, rec);
  stop = 1'b1;
  if (with_flip) wait (stopped);
  judge_encode_upset(desc, item, got, lost, rec, bound, last_counts, ending, flagged, detail);
  if (with_flip && !hit) sb.fail($sformatf("%s: the job ended before the flip", fifo_paths[site]));

  if (ending != EndCorrect) print_fault_log(n);
  if (ending != EndCorrect && ending != EndHang) begin
    bit clean;
    clear_fault(got, lost, rec);
    probe_encode(item, n, bound, clean);
    settle_end(ending, clean, detail);
    host.apb_write(RegIrqStatus, 32'h3f);
  end
  report_fifo_run(site, what, {"encode ", item.name}, ending, flagged, detail, n);
  if (ending != EndCorrect && ending != EndRetried) seu_bring_up(wdog);
  read_upset_counts(last_counts);
endtask
`endif

task automatic fifo_run(input int unsigned site, input bit encode, input bit with_flip,
                        input fifo_flip_t flip, input string note, input mnc_tb_codec_case item,
                        input int unsigned n, input int unsigned wdog,
                        inout upset_counts_t last_counts, output upset_end_e ending,
                        output bit flagged);
  if (encode) begin
`ifdef MNC_TB_CODEC
    fifo_encode_run(site, with_flip, flip, note, item, n, wdog, last_counts, ending, flagged);
`else
    $fatal(1, "encode jobs need the codec build");
`endif
  end else begin
    fifo_decode_run(site, with_flip, flip, note, n, wdog, last_counts, ending, flagged);
  end
endtask

// +fifo=KEY names the instances of one unit
function automatic void fifo_group(input string key, output int unsigned sites[$],
                                   output bit encode, output upset_expect_e rule);
  sites.delete();
  encode = 1'b0;
  rule = ExpectRecovered;
  case (key)
    "readout":   sites = '{FifoReadout};
    "crc_out": begin
      sites = '{FifoCrcOut};
      rule = ExpectDetected;
    end
    "sched": begin
      sites = '{FifoDecStream0, FifoDecStream1};
      rule = ExpectDetected;
    end
    "enc_out": begin
      sites = '{FifoEncOut};
      encode = 1'b1;
    end
    "enc_sched": begin
      sites = '{FifoEncStream0, FifoEncStream1};
      encode = 1'b1;
      rule = ExpectDetected;
    end
    "ratmatch": begin
      sites = '{FifoPack0, FifoPack1};
      encode = 1'b1;
      rule = ExpectDetected;
    end
    default: $fatal(1, "no FIFO group '%s'", key);
  endcase
  if (encode && !Cfg.HasEncoder) $fatal(1, "FIFO group %s needs the codec build", key);
endfunction

// Single flips in the count and pointers of the FIFO instances of one unit (+fifo=KEY). Each
// instance takes one flip of count bit 1 while the block is idle, ahead of a job, and four
// flips while it holds entries in a job: count bits 1 and 0, the write pointer's lowest bit
// and the read pointer's wrap bit. Every job must end correct, or flagged and retried with a
// correct clean job after it. Under the detected rule at least one flip in a job must be
// flagged or retried.
task automatic test_upset_fifo();
  string           key;
  int unsigned     sites[$];
  bit              encode;
  upset_expect_e   rule;
  int unsigned     wdog;
  int unsigned     n;
  int unsigned     acted;
  upset_counts_t   last_counts;
  fifo_flip_t      flips[4];
  fifo_flip_t      idle;
  upset_end_e      ending;
  bit              flagged;
  mnc_tb_codec_case item;

  if (!$value$plusargs("fifo=%s", key)) $fatal(1, "upset_fifo needs +fifo=KEY");
  fifo_group(key, sites, encode, rule);
  // a quarter of the campaign's WDOG_LIMIT, so that a stalled stage costs less simulation
  wdog = 2048;
  init_upset_places();
  seu_bring_up(wdog);
  read_upset_counts(last_counts);
  if (encode) item = load_codec_case("bg2_z104_ncb_rv3");
  idle  = '{"count_q", 1, 0};
  flips = '{'{"count_q", 1, 1}, '{"count_q", 0, 1}, '{"wr_ptr_q", 0, 1}, '{"rd_ptr_q", -1, 1}};
  n = 0;
  acted = 0;

  // the job once without a flip must be correct
  foreach (fifo_held_cycles[i]) fifo_held_cycles[i] = 0;
  fifo_run(sites[0], encode, 1'b0, idle, "no flip", item, n++, wdog, last_counts, ending,
           flagged);
  if (ending != EndCorrect) $fatal(1, "the job without a flip ended %s", end_text(ending));

  // the flips spread over the first half of the cycles in which the instance held entries
  foreach (sites[s]) begin
    $display("upset_fifo: %s holds entries in %0d cycles of the job", fifo_paths[sites[s]],
             fifo_held_cycles[sites[s]]);
    if (fifo_held_cycles[sites[s]] == 0) $fatal(1, "%s held no entry", fifo_paths[sites[s]]);
  end
  foreach (flips[f]) begin
    flips[f].occurrence = 1 + f * fifo_held_cycles[sites[0]] / (2 * $size(flips));
  end

  // upsets break handshake rules on purpose, the outcome is judged by the record and memory
  $assertoff(0, u_dut);
  foreach (sites[s]) begin
    int unsigned count;
    int unsigned ptr_width;
    bit          hit;
    bit          never;
    string       what;

    // idle, then a job through the instance
    fifo_read(sites[s], count, ptr_width);
    if (count != 0) begin
      sb.fail($sformatf("%s holds %0d entries in an idle block", fifo_paths[sites[s]], count));
    end
    never = 1'b0;
    fifo_flip_when(sites[s], idle, never, hit, what);
    $display("upset_fifo: idle flip %s", what);
    fifo_run(sites[s], encode, 1'b0, idle, {"after the idle flip of ", fifo_paths[sites[s]]},
             item, n++, wdog, last_counts, ending, flagged);

    // in a job, with entries held
    foreach (flips[f]) begin
      fifo_run(sites[s], encode, 1'b1, flips[f], "", item, n++, wdog, last_counts, ending,
               flagged);
      if (flagged || ending == EndRetried) acted++;
    end
  end
  $asserton(0, u_dut);

  $display("upset_fifo: %s, %0d instances, %0d of %0d flips in a job flagged or retried, rule %s",
           key, sites.size(), acted, $size(flips) * sites.size(), rule.name());
  if (rule == ExpectDetected && acted == 0) sb.fail($sformatf("no flip in %s was flagged", key));
endtask

`ifdef MNC_TB_CODEC
// The encoder's output FIFO count flipped while a decode job runs and the encoder is idle, then
// the campaign's encode case twice and another encode case. Each job must end correct, or
// flagged and retried with a correct clean job after it.
task automatic test_upset_enc_fifo_idle();
  int unsigned      wdog;
  int unsigned      n;
  upset_counts_t    last_counts;
  upset_end_e       ending;
  bit               flagged;
  fifo_flip_t       none;
  mnc_tb_codec_case items[3];

  require_codec_build();
  // a quarter of the campaign's WDOG_LIMIT, so that a stalled stage costs less simulation
  wdog = 2048;
  init_upset_places();
  seu_bring_up(wdog);
  read_upset_counts(last_counts);
  items = '{load_codec_case("bg2_z104_ncb_rv3"), load_codec_case("bg2_z104_ncb_rv3"),
            load_codec_case("bg1_z64_smoke")};
  none = '{"count_q", 1, 0};
  n = 0;

  // each encode case once without a flip
  fifo_encode_run(FifoEncOut, 1'b0, none, "no flip", items[0], n++, wdog, last_counts, ending,
                  flagged);
  if (ending != EndCorrect) $fatal(1, "the encode job without a flip ended %s", end_text(ending));
  fifo_encode_run(FifoEncOut, 1'b0, none, "no flip", items[2], n++, wdog, last_counts, ending,
                  flagged);
  if (ending != EndCorrect) $fatal(1, "the encode job without a flip ended %s", end_text(ending));

  // the flip 1,500 cycles into a decode job, with the encoder idle
  $assertoff(0, u_dut);
  begin
    mnc_desc_t       desc;
    mnc_tb_job       job;
    mnc_record_t     rec;
    bit              got;
    bit              lost;
    int unsigned     count;
    int unsigned     ptr_width;
    int unsigned     errors;
    longint unsigned bound;
    string           detail;
    desc = job_at(upset_job(1, 16'h6d00), 4);
    stage_input(desc, 0);
    u_mem.clear_written();
    bound = decode_bound(desc, wdog);
    clear_writes();

    // queue 1, whose sequence numbers the encode jobs of queue 0 leave alone
    push_quiet(desc, 1, job);
    host.idle(1500);
    @(negedge clk);
    if (ring_write_cycles.size() != 0) sb.fail("the decode job posted before the flip");
    fifo_read(FifoEncOut, count, ptr_width);
    if (count != 0 || !(u_dut.g_codec.u_enc.idle_job_o === 2'b11)) begin
      sb.fail($sformatf("the encoder is not idle in a decode job (FIFO count %0d, idle_job_o %b)",
                        count, u_dut.g_codec.u_enc.idle_job_o));
    end
    errors = fifo_error_cycles[FifoEncOut];
    flip_flop_now({fifo_paths[FifoEncOut], ".count_q"}, 1);
    @(negedge clk);
    if (fifo_error_cycles[FifoEncOut] == errors) sb.fail("error_o did not rise after the flip");
    got  = 1'b0;
    lost = 1'b0;
    while (!got && cycle - job.push_cycle < bound) begin
      host.idle(32);
      take_record(got, lost, rec);
    end
    job.seen = 1;
    watch_writes = 1'b0;
    judge_job(job, got, lost, rec, bound, last_counts, ending, flagged, detail);
    report_fifo_run(FifoEncOut, "the idle flip", "decode", ending, flagged, detail, n++);
    clear_fault(got, lost, rec);
    sb.jobs.delete();
    sb.posted.delete();
    read_upset_counts(last_counts);
  end

  // encode jobs after it, each with its clean follow-up when it does not end correct
  foreach (items[i]) begin
    fifo_encode_run(FifoEncOut, 1'b0, none, "after the idle flip", items[i], n++, wdog,
                    last_counts, ending, flagged);
  end
  $asserton(0, u_dut);
endtask
`else
task automatic test_upset_enc_fifo_idle();
  require_codec_build();
endtask
`endif
