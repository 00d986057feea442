package mnc_tb_pkg;

  import mnc_pkg::*;
  import mnc_model_pkg::*;

  // register map
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] RegIrqEnable = 12'h014;
  localparam logic [11:0] RegIrqCoalesce = 12'h018;
  localparam logic [11:0] RegHaltClear = 12'h01C;
  localparam logic [11:0] RegRetryLimit = 12'h020;
  localparam logic [11:0] RegWdogLimit = 12'h024;
  localparam logic [11:0] RegSchedBaseLo = 12'h028;
  localparam logic [11:0] RegSchedBaseHi = 12'h02C;
  localparam logic [11:0] RegSchedLoad = 12'h030;
  localparam logic [11:0] RegCfgErr = 12'h034;
  localparam logic [11:0] RegAlpha0 = 12'h040;
  localparam logic [11:0] RegAlpha1 = 12'h044;
  localparam logic [11:0] RegThresh = 12'h050;
  localparam logic [11:0] RegEccQueue = 12'h060;
  localparam logic [11:0] RegEccRing = 12'h064;
  localparam logic [11:0] RegEccLog = 12'h068;
  localparam logic [11:0] RegTmrMismatch = 12'h06C;
  localparam logic [11:0] RegDescStage = 12'h080;
  localparam logic [11:0] RegDescPush = 12'h0B0;
  localparam logic [11:0] RegQueueStatus = 12'h0B4;
  localparam logic [11:0] RegQueueSeq = 12'h0B8;
  localparam logic [11:0] RegRingHead = 12'h0C0;
  localparam logic [11:0] RegRingTail = 12'h0C4;
  localparam logic [11:0] RegLogCount = 12'h0C8;
  localparam logic [11:0] RegRingRecord = 12'h100;
  localparam logic [11:0] RegLogEntry = 12'h200;

  localparam logic [31:0] IdValue = 32'h4D4E_434C;
  localparam logic [31:0] CtrlEnable = 32'h1;
  localparam logic [31:0] CtrlOverlap = 32'h2;
  localparam logic [31:0] CtrlDualEn = 32'h4;
  localparam logic [31:0] StatusBusy = 32'h1;
  localparam logic [31:0] StatusHalted = 32'h2;
  localparam logic [31:0] StatusRecordLost = 32'h4;
  localparam logic [31:0] IrqDone = 32'h01;
  localparam logic [31:0] IrqFault = 32'h02;
  localparam logic [31:0] IrqQueueOverflow = 32'h04;
  localparam logic [31:0] IrqRecordLost = 32'h08;
  localparam logic [31:0] IrqSchedLoaded = 32'h10;
  localparam logic [31:0] IrqSchedError = 32'h20;
  localparam logic [31:0] SchedStart = 32'h1;
  localparam logic [31:0] SchedReady = 32'h2;
  localparam logic [31:0] SchedError = 32'h4;
  localparam logic [31:0] Alpha0Reset = 32'hCDEE_DEFF;
  localparam logic [31:0] Alpha1Reset = 32'hDEFF_DEFF;
  localparam logic [31:0] ThreshReset = 32'h0060_2008;
  localparam int unsigned RingPtrMod = 32;
  localparam int unsigned ClockHz = 64_000_000;

  // addresses that the idle noise favours, the ones whose writes have side effects
  localparam logic [11:0] NoiseAddrs[8] = '{
    RegDescPush, RegIrqStatus, RegRingTail, RegLogCount, RegCtrl, RegQueueStatus, RegHaltClear,
    RegThresh
  };

  // memory map of the tests
  localparam longint unsigned SchedAddr = 64'h00_0000_1000;
  localparam longint unsigned InAddr = 64'h00_0010_0000;
  localparam longint unsigned OutAddr = 64'h01_0000_0000;
  localparam longint unsigned HarqAddr = 64'h02_0000_0000;
  localparam longint unsigned JobStride = 64'h00_0100_0000;

  function automatic logic [31:0] desc_word(mnc_desc_t desc, int unsigned word);
    logic [DescWords*32-1:0] flat;
    flat = desc;
    return flat[32*word+:32];
  endfunction

  function automatic mnc_record_t record_of(logic [RecordWords-1:0][31:0] words);
    return mnc_record_t'(words);
  endfunction

  function automatic int unsigned bg_k(bit bg, int unsigned zc);
    return (bg == ModelBg1) ? 22 * zc : 10 * zc;
  endfunction

  // smallest NR lifting size in the set whose K covers kprime
  function automatic int unsigned pick_zc(bit bg, int unsigned kprime);
    int unsigned best;
    best = 0;
    for (int unsigned zc = 2; zc <= 384; zc++) begin
      if (lift_valid(zc) && bg_k(bg, zc) >= kprime && (best == 0 || zc < best)) best = zc;
    end
    return best;
  endfunction

  function automatic mnc_desc_t make_desc(
      bit bg, int unsigned zc, int unsigned kprime, int unsigned num_cb, int unsigned e,
      int unsigned qm, int unsigned rv, int unsigned ncb, int unsigned max_iter, logic [15:0] tag);
    mnc_desc_t desc;
    desc            = '0;
    desc.op         = OpDecode;
    desc.bg         = bg;
    desc.rv         = 2'(rv);
    desc.qm         = 4'(qm);
    desc.max_iter   = IterWidth'(max_iter);
    desc.tag        = tag;
    desc.zc         = ZcWidth'(zc);
    desc.kprime     = KWidth'(kprime);
    desc.filler     = KWidth'(bg_k(bg, zc) - kprime);
    desc.ncb        = NcbWidth'(ncb == 0 ? bg_n(bg, zc) : ncb);
    desc.num_cb     = CbWidth'(num_cb);
    desc.e1_first   = CbWidth'(num_cb);
    desc.e0         = EWidth'(e);
    desc.e1         = EWidth'(e);
    desc.early_term = 1'b1;
    return desc;
  endfunction

  function automatic void set_addresses(ref mnc_desc_t desc, input longint unsigned in_addr,
                                        input longint unsigned out_addr,
                                        input longint unsigned harq_addr);
    desc.in_addr_lo   = in_addr[31:0];
    desc.in_addr_hi   = in_addr[39:32];
    desc.out_addr_lo  = out_addr[31:0];
    desc.out_addr_hi  = out_addr[39:32];
    desc.harq_addr_lo = harq_addr[31:0];
    desc.harq_addr_hi = harq_addr[39:32];
  endfunction

  function automatic longint unsigned total_e(mnc_desc_t desc);
    longint unsigned total;
    total = 0;
    for (int unsigned r = 0; r < int'(desc.num_cb); r++) begin
      total += (r < int'(desc.e1_first)) ? 64'(desc.e0) : 64'(desc.e1);
    end
    return total;
  endfunction

  function automatic string record_text(mnc_record_t rec);
    return $sformatf(
        "tag %h q %0d seq %0d status %s tb_crc %0d iter max %0d total %0d cbfail %0d unconv %0d first_fail %0d retries %0d corr %0d uncorr %0d harq_inc %0d",
        rec.tag,
        rec.queue,
        rec.seq,
        rec.status.name(),
        rec.tb_crc_ok,
        rec.max_iter_used,
        rec.total_iter,
        rec.cb_crc_fail,
        rec.unconverged,
        rec.first_fail_cb,
        rec.retries,
        rec.corrected,
        rec.uncorrectable,
        rec.harq_incomplete
    );
  endfunction

  // one pushed descriptor and what it must produce
  class mnc_tb_job;
    mnc_desc_t       desc;
    int unsigned     queue;
    int unsigned     seq;
    mnc_model_job    model;
    mnc_status_e     status;
    bit              check_data;
    bit              check_fields;
    bit              retries_free;
    bit              no_traffic;
    bit              tag_free;
    bit              corrected_free;
    int unsigned     seen;
    bit              has_expected;
    mnc_record_t     expected;
    longint unsigned out_base;
    int unsigned     out_count;
    longint unsigned push_cycle;
    longint unsigned record_cycle;
    mnc_record_t     record;

    function new(mnc_desc_t job_desc, int unsigned job_queue, int unsigned job_seq);
      desc         = job_desc;
      queue        = job_queue;
      seq          = job_seq;
      status       = StatusOk;
      check_data   = 1'b1;
      check_fields = 1'b1;
      retries_free = 1'b0;
      no_traffic   = 1'b0;
      tag_free     = 1'b0;
      corrected_free = 1'b0;
      seen         = 0;
      has_expected = 1'b0;
      out_count    = 0;
    endfunction
  endclass

  class mnc_tb_scoreboard;
    mnc_tb_job       jobs                          [        $];
    mnc_tb_job       posted                        [        $];
    mnc_model_mem_t  exp_mem;
    bit              exp_written[longint unsigned];
    bit              free_range[longint unsigned];
    mnc_model_sched  sched;
    mnc_ctrl_t       ctrl;
    int unsigned     errors;
    int unsigned     records;
    int unsigned     next_seq                      [NumQueues];
    bit              harq_writeback;
    int unsigned     wdog_limit;
    int unsigned     retry_limit;
    longint unsigned last_record_cycle;
    int unsigned     zmax;

    function new(int unsigned build_zmax = ModelZMax);
      zmax    = build_zmax;
      sched   = new();
      ctrl    = '0;
      errors  = 0;
      records = 0;
      harq_writeback = 1'b1;
      wdog_limit = 32'h0010_0000;
      retry_limit = 2;
      last_record_cycle = 0;
      foreach (next_seq[q]) next_seq[q] = 0;
    endfunction

    function void fail(string message);
      errors++;
      $error("scoreboard: %s", message);
    endfunction

    function void reset();
      jobs.delete();
      posted.delete();
      wdog_limit  = 32'h0010_0000;
      retry_limit = 2;
      foreach (next_seq[q]) next_seq[q] = 0;
    endfunction

    function void set_config(logic [31:0] alpha0, logic [31:0] alpha1, logic [31:0] thresh);
      ctrl.alpha  = {alpha1, alpha0};
      ctrl.thresh = thresh[23:0];
    endfunction

    // the model predicts the job from the expected memory, which then takes its writes
    function mnc_tb_job predict(mnc_desc_t desc, int unsigned queue, bit valid);
      mnc_tb_job       job;
      longint unsigned out_base;
      bit              zero_output;
      job = new(desc, queue, next_seq[queue]);
      next_seq[queue] = (next_seq[queue] + 1) % 256;
      if (!valid) begin
        job.status       = StatusInvalid;
        job.check_data   = 1'b0;
        job.no_traffic   = 1'b1;
        job.check_fields = 1'b0;
      end else begin
        job.model = new(zmax);
        job.model.run(desc, ctrl, sched, exp_mem);
        job.status  = job.model.record.status;
        zero_output = 1'b1;
        foreach (job.model.out_bytes[i]) if (job.model.out_bytes[i] != 0) zero_output = 1'b0;
        if (zero_output && job.status != StatusOk) begin
          $display("scoreboard: note, tag %h is predicted to fail with an all-zero output",
                   desc.tag);
        end
        out_base = mnc_model_job::addr_of(desc.out_addr_hi, desc.out_addr_lo);
        foreach (job.model.out_bytes[i]) begin
          exp_mem[out_base+64'(i)] = job.model.out_bytes[i];
          exp_written[out_base+64'(i)] = 1'b1;
        end
        if (harq_writeback) begin
          foreach (job.model.harq_out[addr]) begin
            exp_mem[addr] = job.model.harq_out[addr];
            exp_written[addr] = 1'b1;
          end
        end
      end
      jobs.push_back(job);
      return job;
    endfunction

    // an encode job writes the stream that py3gpp gave, and its record has no decode counts
    function mnc_tb_job predict_encode(mnc_desc_t desc, int unsigned queue,
                                       byte unsigned stream[$]);
      mnc_tb_job job;
      job = new(desc, queue, next_seq[queue]);
      next_seq[queue] = (next_seq[queue] + 1) % 256;
      job.status = StatusOk;
      job.has_expected = 1'b1;
      job.expected = '0;
      job.expected.tag = desc.tag;
      job.expected.op = desc.op;
      job.expected.status = StatusOk;
      job.expected.tb_crc_ok = 1'b1;
      job.expected.first_fail_cb = CbNone;
      job.expected.harq_incomplete = CbNone;
      job.out_base = mnc_model_job::addr_of(desc.out_addr_hi, desc.out_addr_lo);
      job.out_count = stream.size();
      foreach (stream[i]) begin
        exp_mem[job.out_base+64'(i)] = stream[i];
        exp_written[job.out_base+64'(i)] = 1'b1;
      end
      jobs.push_back(job);
      return job;
    endfunction

    // a job whose writes are unpredictable, such as one that faults
    function void release_data(mnc_tb_job job);
      longint unsigned base;
      job.check_data = 1'b0;
      for (int unsigned i = 0; i < job.out_count; i++) begin
        exp_written.delete(job.out_base + 64'(i));
        free_range[job.out_base+64'(i)] = 1'b1;
      end
      if (job.model == null) return;
      base = mnc_model_job::addr_of(job.desc.out_addr_hi, job.desc.out_addr_lo);
      foreach (job.model.out_bytes[i]) begin
        exp_written.delete(base + 64'(i));
        free_range[base+64'(i)] = 1'b1;
      end
      foreach (job.model.harq_out[addr]) begin
        exp_written.delete(addr);
        free_range[addr] = 1'b1;
      end
    endfunction

    function mnc_tb_job find(int unsigned queue, int unsigned seq);
      foreach (jobs[i]) begin
        if (jobs[i].queue == queue && jobs[i].seq == seq && jobs[i].seen == 0) return jobs[i];
      end
      return null;
    endfunction

    function void check_record(mnc_record_t rec, longint unsigned cycle);
      mnc_tb_job   job;
      mnc_record_t exp;
      records++;
      job = find(int'(rec.queue), int'(rec.seq));
      if (job == null) begin
        fail($sformatf("record of no pushed descriptor or a duplicate: %s", record_text(rec)));
        return;
      end
      job.seen++;
      job.record = rec;
      job.record_cycle = cycle;
      posted.push_back(job);
      check_bound(job);
      last_record_cycle = cycle;
      if (rec.tag != job.desc.tag && !job.tag_free) fail($sformatf("tag %h, expected %h", rec.tag, job.desc.tag));
      if (rec.op != job.desc.op) fail("op differs from the descriptor");
      if (rec.status != job.status) begin
        fail($sformatf(
             "status %s, expected %s: %s", rec.status.name(), job.status.name(), record_text(rec)));
      end
      if (job.status == StatusOk && !rec.tb_crc_ok) fail("status OK without a passing TB CRC");
      if (job.status == StatusOk && rec.unconverged != 0) fail("status OK with unconverged blocks");
      if (!job.check_fields) return;
      if (job.model != null) exp = job.model.record;
      else if (job.has_expected) exp = job.expected;
      else return;
      if (rec.tb_crc_ok != exp.tb_crc_ok)
        fail($sformatf("tb_crc_ok %0d, expected %0d", rec.tb_crc_ok, exp.tb_crc_ok));
      if (rec.max_iter_used != exp.max_iter_used)
        fail($sformatf("max_iter_used %0d, expected %0d", rec.max_iter_used, exp.max_iter_used));
      if (rec.total_iter != exp.total_iter)
        fail($sformatf("total_iter %0d, expected %0d", rec.total_iter, exp.total_iter));
      if (rec.cb_crc_fail != exp.cb_crc_fail)
        fail($sformatf("cb_crc_fail %0d, expected %0d", rec.cb_crc_fail, exp.cb_crc_fail));
      if (rec.unconverged != exp.unconverged)
        fail($sformatf("unconverged %0d, expected %0d", rec.unconverged, exp.unconverged));
      if (rec.first_fail_cb != exp.first_fail_cb)
        fail($sformatf("first_fail_cb %0d, expected %0d", rec.first_fail_cb, exp.first_fail_cb));
      if (!harq_writeback) exp.harq_incomplete = job.desc.harq_store ? 8'd0 : CbNone;
      if (rec.harq_incomplete != exp.harq_incomplete)
        fail($sformatf("harq_incomplete %0d, expected %0d", rec.harq_incomplete, exp.harq_incomplete
             ));
      if (rec.uncorrectable != 0)
        fail($sformatf("uncorrectable %0d without injected upsets", rec.uncorrectable));
      if (rec.corrected != 0 && !job.corrected_free)
        fail($sformatf("corrected %0d without injected upsets", rec.corrected));
      if (!job.retries_free && rec.retries != exp.retries)
        fail($sformatf("retries %0d without injected errors, expected %0d", rec.retries,
                       exp.retries));
    endfunction

    // a job posts within (C + C' + 1) (8 + 7 RETRY_LIMIT) WDOG_LIMIT + 8 cycles of becoming the
    // oldest, counted here from its push or the previous record, whichever is later
    function void check_bound(mnc_tb_job job);
      longint unsigned start;
      longint unsigned bound;
      int unsigned     next_blocks;
      next_blocks = 0;
      foreach (jobs[i]) begin
        if (jobs[i] != job && jobs[i].seen == 0 && 32'(jobs[i].desc.num_cb) > next_blocks) begin
          next_blocks = int'(jobs[i].desc.num_cb);
        end
      end
      start = (job.push_cycle > last_record_cycle) ? job.push_cycle : last_record_cycle;
      bound = (64'(job.desc.num_cb) + 64'(next_blocks) + 1) * 64'(8 + 7 * retry_limit) *
          64'(wdog_limit) + 8;
      if (wdog_limit != 0 && job.record_cycle - start > bound) begin
        fail($sformatf(
             "tag %h posted %0d cycles after becoming the oldest job, bound %0d",
             job.desc.tag,
             job.record_cycle - start,
             bound
             ));
      end
    endfunction

    // every pushed descriptor posts exactly one record, in dispatch order
    function void check_all_posted();
      foreach (jobs[i]) begin
        if (jobs[i].seen != 1) begin
          fail($sformatf(
               "queue %0d seq %0d tag %h posted %0d records",
               jobs[i].queue,
               jobs[i].seq,
               jobs[i].desc.tag,
               jobs[i].seen
               ));
        end
      end
    endfunction

    function int unsigned pending();
      int unsigned count;
      count = 0;
      foreach (jobs[i]) if (jobs[i].seen == 0) count++;
      return count;
    endfunction
  endclass

  // apb host, every task starts and ends just after a falling edge
  class mnc_tb_host;
    virtual mnc_tb_apb_if vif;
    mnc_tb_scoreboard     sb;
    int unsigned          ring_tail;
    int unsigned          ring_depth;
    int unsigned          timeout;
    bit                   trace;
    bit                   noise;
    bit                   noise_run;
    int unsigned          gap_max;

    function new(virtual mnc_tb_apb_if apb_vif, mnc_tb_scoreboard scoreboard, int unsigned depth);
      vif        = apb_vif;
      sb         = scoreboard;
      ring_tail  = 0;
      ring_depth = depth;
      timeout    = 64;
      trace      = $test$plusargs("apb_trace");
      noise      = 1'b0;
      noise_run  = 1'b0;
      gap_max    = 0;
    endfunction

    // With noise on, PADDR, PWRITE, PWDATA, PSTRB and PPROT take new random values in every cycle
    // in which PSEL is low, and a transfer waits up to gap_max idle cycles before its setup.
    task set_noise(bit on, int unsigned gap = 0);
      noise   = on;
      gap_max = gap;
      if (on && !noise_run) begin
        noise_run = 1'b1;
        fork
          forever begin
            @(negedge vif.clk_i);
            scramble();
          end
        join_none
      end
    endtask

    function void scramble();
      if (!noise || vif.req.psel === 1'b1) return;
      vif.req.penable = 1'b0;
      vif.req.paddr   = $urandom_range(1, 0) ? NoiseAddrs[$urandom_range(7, 0)] : 12'($urandom());
      vif.req.pwrite  = 1'($urandom());
      case ($urandom_range(3, 0))
        0: vif.req.pwdata = 32'($urandom_range(3, 0));
        1: vif.req.pwdata = 32'hffff_ffff;
        default: vif.req.pwdata = $urandom();
      endcase
      vif.req.pstrb = $urandom_range(1, 0) ? 4'hf : 4'($urandom());
      vif.req.pprot = 3'($urandom());
    endfunction

    function longint unsigned cycle();
      return vif.cycle;
    endfunction

    task idle(int unsigned count);
      repeat (count) @(negedge vif.clk_i);
    endtask

    task access (bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                 output logic [31:0] rdata, output bit error);
      int unsigned waited;
      if (gap_max != 0) idle($urandom_range(gap_max, 0));
      vif.req.paddr   = addr;
      vif.req.pwrite  = write;
      vif.req.pwdata  = write ? wdata : (noise ? $urandom() : 32'h0);
      vif.req.pstrb   = write ? strb : 4'h0;
      vif.req.pprot   = noise ? 3'($urandom()) : 3'h0;
      vif.req.psel    = 1'b1;
      vif.req.penable = 1'b0;
      @(negedge vif.clk_i);
      vif.req.penable = 1'b1;
      waited = 0;
      forever begin
        @(vif.cb);
        if (vif.cb.resp.pready === 1'b1) break;
        waited++;
        if (waited > timeout && vif.rst_n) begin
          $fatal(1, "APB access to 0x%03h got no PREADY in %0d cycles", addr, waited);
        end
      end
      rdata = vif.cb.resp.prdata;
      error = vif.cb.resp.pslverr === 1'b1;
      @(negedge vif.clk_i);
      vif.req.psel    = 1'b0;
      vif.req.penable = 1'b0;
      scramble();
      if (trace) begin
        $display("apb %0d: %s 0x%03h %08h%s", vif.cycle, write ? "write" : "read ", addr,
                 write ? wdata : rdata, error ? " PSLVERR" : "");
      end
    endtask

    task apb_write(logic [11:0] addr, logic [31:0] data);
      logic [31:0] unused;
      bit error;
      access (1'b1, addr, data, 4'hf, unused, error);
      if (error) sb.fail($sformatf("APB write 0x%03h = 0x%08h ended with PSLVERR", addr, data));
    endtask

    task apb_read(logic [11:0] addr, output logic [31:0] data);
      bit error;
      access (1'b0, addr, 32'h0, 4'h0, data, error);
      if (error) sb.fail($sformatf("APB read 0x%03h ended with PSLVERR", addr));
      if ($isunknown(data))
        sb.fail($sformatf("APB read 0x%03h returned unknown bits %h", addr, data));
    endtask

    task apb_write_error(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hf);
      logic [31:0] unused;
      bit error;
      access (1'b1, addr, data, strb, unused, error);
      if (!error) sb.fail($sformatf("APB write 0x%03h = 0x%08h expected PSLVERR", addr, data));
    endtask

    task apb_read_error(logic [11:0] addr);
      logic [31:0] data;
      bit error;
      access (1'b0, addr, 32'h0, 4'h0, data, error);
      if (!error) sb.fail($sformatf("APB read 0x%03h expected PSLVERR", addr));
    endtask

    task apb_check(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = 32'hffff_ffff);
      logic [31:0] data;
      apb_read(addr, data);
      if ((data & mask) != (expected & mask)) begin
        sb.fail($sformatf(
                "APB read 0x%03h = 0x%08h, expected 0x%08h under mask 0x%08h",
                addr,
                data,
                expected,
                mask
                ));
      end
    endtask

    // schedule load from an image already placed in memory
    task sched_load(longint unsigned base);
      logic [31:0] value;
      apb_write(RegSchedBaseLo, base[31:0]);
      apb_write(RegSchedBaseHi, {24'h0, base[39:32]});
      apb_write(RegSchedLoad, SchedStart);
      for (int unsigned poll = 0;; poll++) begin
        apb_read(RegSchedLoad, value);
        if (!value[0]) break;
        if (poll > 20_000) $fatal(1, "schedule load did not finish");
        idle(16);
      end
      if ((value & SchedReady) == 0 || (value & SchedError) != 0) begin
        sb.fail($sformatf("schedule load ended with SCHED_LOAD 0x%08h", value));
      end
      apb_check(RegIrqStatus, IrqSchedLoaded, IrqSchedLoaded | IrqSchedError);
      apb_write(RegIrqStatus, IrqSchedLoaded);
    endtask

    task program_config(logic [31:0] alpha0 = Alpha0Reset, logic [31:0] alpha1 = Alpha1Reset,
                        logic [31:0] thresh = ThreshReset);
      apb_write(RegAlpha0, alpha0);
      apb_write(RegAlpha1, alpha1);
      apb_write(RegThresh, thresh);
      sb.set_config(alpha0, alpha1, thresh);
    endtask

    task set_ctrl(bit enable, bit overlap, bit dual = 1'b0);
      apb_write(RegCtrl, {29'h0, dual, overlap, enable});
      sb.ctrl.dual_en = dual;
    endtask

    task stage_desc(mnc_desc_t desc);
      for (int unsigned w = 0; w < DescWords; w++) begin
        apb_write(RegDescStage + 12'(4 * w), desc_word(desc, w));
      end
    endtask

    // stages, pushes and predicts one job
    task push_job(mnc_desc_t desc, int unsigned queue, bit valid, output mnc_tb_job job);
      logic [31:0] seq;
      stage_desc(desc);
      apb_read(RegQueueSeq, seq);
      if (seq[8*queue+:8] != 8'(sb.next_seq[queue])) begin
        sb.fail($sformatf(
                "QUEUE_SEQ of queue %0d is %0d, expected %0d",
                queue,
                seq[8*queue+:8],
                sb.next_seq[queue]
                ));
      end
      apb_write(RegDescPush, 32'(queue));
      job = sb.predict(desc, queue, valid);
      job.push_cycle = cycle();
    endtask

    task push_encode_job(mnc_desc_t desc, int unsigned queue, byte unsigned stream[$],
                         output mnc_tb_job job);
      logic [31:0] seq;
      stage_desc(desc);
      apb_read(RegQueueSeq, seq);
      if (seq[8*queue+:8] != 8'(sb.next_seq[queue])) begin
        sb.fail($sformatf(
                "QUEUE_SEQ of queue %0d is %0d, expected %0d",
                queue,
                seq[8*queue+:8],
                sb.next_seq[queue]
                ));
      end
      apb_write(RegDescPush, 32'(queue));
      job = sb.predict_encode(desc, queue, stream);
      job.push_cycle = cycle();
    endtask

    task push(mnc_desc_t desc, int unsigned queue = 0, bit valid = 1'b1);
      mnc_tb_job job;
      push_job(desc, queue, valid, job);
    endtask

    // reads every posted record from the tail, checks it and frees it
    task collect_records(output int unsigned count);
      logic [31:0] head;
      logic [RecordWords-1:0][31:0] words;
      int unsigned index;
      count = 0;
      apb_read(RegRingHead, head);
      while ((32'(ring_tail) & 32'h1f) != (head & 32'h1f)) begin
        index = ring_tail % ring_depth;
        for (int unsigned w = 0; w < RecordWords; w++) begin
          apb_read(RegRingRecord + 12'(16 * index + 4 * w), words[w]);
        end
        sb.check_record(record_of(words), cycle());
        ring_tail = (ring_tail + 1) % RingPtrMod;
        count++;
      end
      if (count != 0) apb_write(RegRingTail, 32'(ring_tail));
    endtask

    // polls the ring until every pushed job has posted
    task drain(longint unsigned limit = 1_000_000);
      int unsigned count;
      longint unsigned start;
      start = cycle();
      while (sb.pending() != 0) begin
        collect_records(count);
        if (sb.pending() == 0) break;
        if (cycle() - start > limit) begin
          sb.fail($sformatf("%0d jobs did not post a record within %0d cycles", sb.pending(), limit
                  ));
          return;
        end
        idle(32);
      end
    endtask

    // waits for the interrupt, then reads the ring
    task drain_irq(longint unsigned limit = 1_000_000);
      int unsigned count;
      longint unsigned start;
      logic [31:0] status;
      start = cycle();
      while (sb.pending() != 0) begin
        while (vif.irq !== 1'b1) begin
          @(negedge vif.clk_i);
          if (cycle() - start > limit) begin
            sb.fail($sformatf(
                    "no interrupt within %0d cycles, %0d jobs pending", limit, sb.pending()));
            return;
          end
        end
        apb_read(RegIrqStatus, status);
        if ((status & IrqDone) == 0)
          sb.fail($sformatf("interrupt without DONE, IRQ_STATUS 0x%08h", status));
        apb_write(RegIrqStatus, IrqDone);
        collect_records(count);
        if (count == 0) sb.fail("DONE interrupt with an empty ring");
      end
    endtask
  endclass

  // one encode case folder of dv/gen/gen_codec_cases.py: params.txt, tb.hex and out.hex
  class mnc_tb_codec_case;
    string        name;
    int           params[string];
    byte unsigned tb     [$];
    byte unsigned stream [$];

    function int load(string folder, string case_name);
      int    fd;
      string line;
      string key;
      string value;
      name = case_name;
      params.delete();
      fd = $fopen({folder, "/", case_name, "/params.txt"}, "r");
      if (fd == 0) return -1;
      while ($fgets(
          line, fd
      ) > 0) begin
        if ($sscanf(line, "%s %s", key, value) != 2 || key.substr(0, 1) == "//") continue;
        params[key] = value.atoi();
      end
      $fclose(fd);
      if (mnc_model_case::read_hex({folder, "/", case_name, "/tb.hex"}, tb) != 0) return -2;
      if (mnc_model_case::read_hex({folder, "/", case_name, "/out.hex"}, stream) != 0) return -3;
      if (tb.size() < get("out_bytes") || stream.size() < get("enc_bytes")) return -4;
      while (tb.size() > get("out_bytes")) void'(tb.pop_back());
      while (stream.size() > get("enc_bytes")) void'(stream.pop_back());
      return 0;
    endfunction

    function int get(string key);
      if (!params.exists(key)) $fatal(1, "codec case %s: parameter %s missing", name, key);
      return params[key];
    endfunction

    // the encode descriptor, with the input placed in_offset bytes after in_base
    function mnc_desc_t desc(longint unsigned in_base, longint unsigned out_addr, logic [15:0] tag);
      mnc_desc_t d;
      d            = '0;
      d.op         = OpEncode;
      d.bg         = (get("bg") == 2) ? ModelBg2 : ModelBg1;
      d.crc16      = get("crc16") != 0;
      d.rv         = 2'(get("rv"));
      d.qm         = 4'(get("qm"));
      d.max_iter   = IterWidth'(get("max_iter"));
      d.tag        = tag;
      d.zc         = ZcWidth'(get("zc"));
      d.kprime     = KWidth'(get("kprime"));
      d.early_term = get("early_term") != 0;
      d.filler     = KWidth'(get("filler"));
      d.ncb        = NcbWidth'(get("ncb"));
      d.num_cb     = CbWidth'(get("num_cb"));
      d.e1_first   = CbWidth'(get("e1_first"));
      d.e0         = EWidth'(get("e0"));
      d.e1         = EWidth'(get("e1"));
      set_addresses(d, in_base + 64'(get("in_offset")), out_addr, 64'h0);
      return d;
    endfunction
  endclass

endpackage
