module mnc_regs
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  parameter type apb_req_t = mnc_apb_req_t,
  parameter type apb_resp_t = mnc_apb_resp_t
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  apb_req_t        apb_req_i,
  output apb_resp_t       apb_resp_o,
  output mnc_ctrl_t       ctrl_o,
  output logic            desc_valid_o,
  input  logic            desc_ready_i,
  output mnc_desc_entry_t desc_o,
  input  logic            record_valid_i,
  output logic            record_ready_o,
  input  mnc_record_t     record_i,
  input  logic            log_valid_i,
  input  mnc_log_entry_t  log_i,
  input  logic            halted_i,
  output logic            halt_clear_o,
  input  logic            busy_i,
  output logic            sched_load_o,
  input  logic            sched_busy_i,
  input  logic            sched_ready_i,
  input  logic            sched_load_err_i,
  output logic            irq_o
);

  localparam int unsigned RingIndexWidth = $clog2(Cfg.RingDepth);
  localparam int unsigned RingPtrWidth = RingIndexWidth + 1;
  localparam int unsigned LogIndexWidth = $clog2(Cfg.FaultLogDepth);
  localparam int unsigned LevelWidth = $clog2(Cfg.QueueDepth + 1);
  localparam int unsigned CounterWidth = 16;
  localparam int unsigned NumCfgRegs = 10;
  localparam int unsigned NumIrqs = 6;
  localparam int unsigned AgeUnitWidth = 6;
  localparam int unsigned AgeWidth = 16;
  localparam int unsigned CountLimitWidth = 5;

  // register offsets
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrVersion = 12'h004;
  localparam logic [11:0] AddrCtrl = 12'h008;
  localparam logic [11:0] AddrStatus = 12'h00C;
  localparam logic [11:0] AddrIrqStatus = 12'h010;
  localparam logic [11:0] AddrIrqEnable = 12'h014;
  localparam logic [11:0] AddrIrqCoalesce = 12'h018;
  localparam logic [11:0] AddrHaltClear = 12'h01C;
  localparam logic [11:0] AddrRetryLimit = 12'h020;
  localparam logic [11:0] AddrWdogLimit = 12'h024;
  localparam logic [11:0] AddrSchedBaseLo = 12'h028;
  localparam logic [11:0] AddrSchedBaseHi = 12'h02C;
  localparam logic [11:0] AddrSchedLoad = 12'h030;
  localparam logic [11:0] AddrCfgErr = 12'h034;
  localparam logic [11:0] AddrAlpha0 = 12'h040;
  localparam logic [11:0] AddrAlpha1 = 12'h044;
  localparam logic [11:0] AddrThresh = 12'h050;
  localparam logic [11:0] AddrEccQueue = 12'h060;
  localparam logic [11:0] AddrEccRing = 12'h064;
  localparam logic [11:0] AddrEccLog = 12'h068;
  localparam logic [11:0] AddrTmrMismatch = 12'h06C;
  localparam logic [11:0] AddrDescPush = 12'h0B0;
  localparam logic [11:0] AddrQueueStatus = 12'h0B4;
  localparam logic [11:0] AddrQueueSeq = 12'h0B8;
  localparam logic [11:0] AddrRingHead = 12'h0C0;
  localparam logic [11:0] AddrRingTail = 12'h0C4;
  localparam logic [11:0] AddrLogCount = 12'h0C8;

  localparam logic [31:0] IdValue = 32'h4D4E434C;
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd0;

  // configuration registers
  localparam int unsigned CfgCtrl = 0;
  localparam int unsigned CfgIrqEnable = 1;
  localparam int unsigned CfgIrqCoalesce = 2;
  localparam int unsigned CfgRetryLimit = 3;
  localparam int unsigned CfgWdogLimit = 4;
  localparam int unsigned CfgSchedBaseLo = 5;
  localparam int unsigned CfgSchedBaseHi = 6;
  localparam int unsigned CfgAlpha0 = 7;
  localparam int unsigned CfgAlpha1 = 8;
  localparam int unsigned CfgThresh = 9;

  localparam logic [NumCfgRegs-1:0][11:0] CfgAddr = {
    AddrThresh,
    AddrAlpha1,
    AddrAlpha0,
    AddrSchedBaseHi,
    AddrSchedBaseLo,
    AddrWdogLimit,
    AddrRetryLimit,
    AddrIrqCoalesce,
    AddrIrqEnable,
    AddrCtrl
  };

  localparam logic [NumCfgRegs-1:0][31:0] CfgMask = {
    32'h00FF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h0000_00FF,
    32'hFFFF_FFFF,
    32'h00FF_FFFF,
    32'h0000_00FF,
    32'hFFFF_001F,
    32'h0000_003F,
    32'h0000_0007
  };

  localparam logic [NumCfgRegs-1:0][31:0] CfgReset = {
    32'h0060_2008,
    32'hCCCC_CCCC,
    32'hCCCC_CCCC,
    32'h0000_0000,
    32'h0000_0000,
    32'h0010_0000,
    32'h0000_0002,
    32'h0000_0001,
    32'h0000_0000,
    32'h0000_0000
  };

  // interrupt causes
  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqFault = 1;
  localparam int unsigned IrqQueueOverflow = 2;
  localparam int unsigned IrqRecordLost = 3;
  localparam int unsigned IrqSchedLoaded = 4;
  localparam int unsigned IrqSchedError = 5;

  // apb phases
  logic [11:0] addr;
  logic        setup;
  logic        access;
  logic        is_write;
  logic        is_read;
  logic        aligned;
  logic        full_strobe;

  // pprot grants nothing here, every access is served alike
  logic        unused_pprot;
  assign unused_pprot = ^apb_req_i.pprot;

  assign addr         = apb_req_i.paddr;
  assign setup        = apb_req_i.psel && !apb_req_i.penable;
  assign access       = apb_req_i.psel && apb_req_i.penable;
  assign is_write     = access && apb_req_i.pwrite;
  assign is_read      = access && !apb_req_i.pwrite;
  assign aligned      = addr[1:0] == 2'b00;
  assign full_strobe  = apb_req_i.pstrb == 4'hF;

  logic ring_region;
  logic log_region;
  logic stage_region;
  logic [3:0] stage_index;

  assign ring_region  = addr[11:8] == 4'h1;
  assign log_region   = addr[11:6] == 6'b0010_00;
  assign stage_index  = addr[5:2];
  assign stage_region = addr[11:6] == 6'b0000_10 && stage_index < 4'(DescWords);

  // configuration registers with parity
  logic [NumCfgRegs-1:0][31:0] cfg_q;
  logic [NumCfgRegs-1:0]       cfg_parity_q;
  logic [NumCfgRegs-1:0]       cfg_err;
  logic [NumCfgRegs-1:0]       cfg_write;

  for (genvar i = 0; i < NumCfgRegs; i++) begin : gen_cfg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q[i]        <= CfgReset[i];
        cfg_parity_q[i] <= ^CfgReset[i];
      end else if (cfg_write[i]) begin
        cfg_q[i]        <= apb_req_i.pwdata & CfgMask[i];
        cfg_parity_q[i] <= ^(apb_req_i.pwdata & CfgMask[i]);
      end
    end
    assign cfg_err[i] = (^cfg_q[i]) != cfg_parity_q[i];
  end

  // descriptor staging with parity
  logic [DescWords-1:0][31:0] stage_q;
  logic [DescWords-1:0]       stage_parity_q;
  logic [DescWords-1:0]       stage_write;
  logic                       stage_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q        <= '0;
      stage_parity_q <= '0;
    end else begin
      for (int w = 0; w < DescWords; w++) begin
        if (stage_write[w]) begin
          stage_q[w]        <= apb_req_i.pwdata;
          stage_parity_q[w] <= ^apb_req_i.pwdata;
        end
      end
    end
  end

  always_comb begin
    stage_err = 1'b0;
    for (int w = 0; w < DescWords; w++) begin
      stage_err |= (^stage_q[w]) != stage_parity_q[w];
    end
  end

  // register state seen by the units
  always_comb begin
    ctrl_o.enable      = cfg_q[CfgCtrl][0];
    ctrl_o.overlap     = cfg_q[CfgCtrl][1];
    ctrl_o.dual_en     = cfg_q[CfgCtrl][2];
    ctrl_o.cfg_ok      = !(|cfg_err);
    ctrl_o.retry_limit = cfg_q[CfgRetryLimit][7:0];
    ctrl_o.wdog_limit  = cfg_q[CfgWdogLimit][23:0];
    ctrl_o.alpha       = {cfg_q[CfgAlpha1], cfg_q[CfgAlpha0]};
    ctrl_o.thresh      = cfg_q[CfgThresh][3*ThreshWidth-1:0];
    ctrl_o.sched_base  = mnc_addr_t'({cfg_q[CfgSchedBaseHi][7:0], cfg_q[CfgSchedBaseLo]});
  end

  // descriptor queues
  logic                                 push;
  logic [NumQueues-1:0]                 queue_full;
  logic [NumQueues-1:0][LevelWidth-1:0] queue_level;
  logic [NumQueues-1:0][  SeqWidth-1:0] queue_seq;
  logic                                 queue_pending;
  logic                                 queue_corrected;
  logic                                 queue_uncorrectable;
  logic                                 queue_mismatch;

  mnc_regs_queue #(
    .Cfg(Cfg)
  ) u_queue (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .push_i         (push),
    .push_queue_i   (apb_req_i.pwdata[QueueWidth-1:0]),
    .push_desc_i    (mnc_desc_t'(stage_q)),
    .full_o         (queue_full),
    .level_o        (queue_level),
    .next_seq_o     (queue_seq),
    .pending_o      (queue_pending),
    .desc_valid_o   (desc_valid_o),
    .desc_ready_i   (desc_ready_i),
    .desc_o         (desc_o),
    .corrected_o    (queue_corrected),
    .uncorrectable_o(queue_uncorrectable),
    .tmr_mismatch_o (queue_mismatch)
  );

  // completion ring
  logic                                 posted;
  logic        [RingPtrWidth-1:0]       ring_head;
  logic        [RingPtrWidth-1:0]       ring_tail;
  logic                                 tail_write;
  logic                                 tail_ok;
  logic                                 ring_setup;
  mnc_record_t                          ring_data;
  logic        [             3:0][31:0] ring_words;
  logic                                 ring_corrected;
  logic                                 ring_uncorrectable;
  logic                                 ring_mismatch;

  assign ring_setup = setup && !apb_req_i.pwrite && ring_region;

  mnc_regs_ring #(
    .Cfg(Cfg)
  ) u_ring (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .record_valid_i      (record_valid_i),
    .record_ready_o      (record_ready_o),
    .record_i            (record_i),
    .posted_o            (posted),
    .head_o              (ring_head),
    .tail_o              (ring_tail),
    .tail_write_i        (tail_write),
    .tail_value_i        (apb_req_i.pwdata[RingPtrWidth-1:0]),
    .tail_ok_o           (tail_ok),
    .read_setup_i        (ring_setup),
    .read_index_i        (addr[4+:RingIndexWidth]),
    .read_data_o         (ring_data),
    .read_corrected_o    (ring_corrected),
    .read_uncorrectable_o(ring_uncorrectable),
    .tmr_mismatch_o      (ring_mismatch)
  );

  assign ring_words = ring_data;

  // fault log, own entries wait for a free cycle
  logic                               log_write;
  mnc_log_entry_t                     log_entry;
  logic                               log_clear;
  logic           [ CounterWidth-1:0] log_count;
  logic           [LogIndexWidth-1:0] log_next;
  logic                               log_setup;
  mnc_log_entry_t                     log_data;
  logic                               log_corrected;
  logic                               log_uncorrectable;
  logic                               log_mismatch;
  logic           [   NumCfgRegs-1:0] cfg_reported_q;
  logic           [   NumCfgRegs-1:0] cfg_unreported;
  logic                               own_entry;
  logic           [      CbWidth-1:0] own_index;

  assign cfg_unreported = cfg_err & ~cfg_reported_q;
  assign own_entry      = |cfg_unreported;

  always_comb begin
    own_index = '0;
    for (int i = NumCfgRegs - 1; i >= 0; i--) begin
      if (cfg_unreported[i]) begin
        own_index = CbWidth'(i);
      end
    end
  end

  always_comb begin
    log_write = log_valid_i || own_entry;
    log_entry = log_i;
    if (!log_valid_i) begin
      log_entry = '{tag: '0, cb: own_index, unit: UnitRegs, kind: FaultCfgParity};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_reported_q <= '0;
    end else begin
      cfg_reported_q <= cfg_reported_q & cfg_err;
      if (!log_valid_i && own_entry) begin
        cfg_reported_q[own_index[$clog2(NumCfgRegs)-1:0]] <= 1'b1;
      end
    end
  end

  assign log_setup = setup && !apb_req_i.pwrite && log_region;

  mnc_regs_log #(
    .Cfg(Cfg)
  ) u_log (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .write_i             (log_write),
    .entry_i             (log_entry),
    .clear_i             (log_clear),
    .count_o             (log_count),
    .next_o              (log_next),
    .read_setup_i        (log_setup),
    .read_index_i        (addr[2+:LogIndexWidth]),
    .read_data_o         (log_data),
    .read_corrected_o    (log_corrected),
    .read_uncorrectable_o(log_uncorrectable),
    .tmr_mismatch_o      (log_mismatch)
  );

  // register decode
  logic                    mapped;
  logic                    writable;
  logic                    refused;
  logic                    read_error;
  logic [            31:0] read_data;
  logic                    slverr;
  logic                    write_ok;

  logic [     NumIrqs-1:0] irq_status_q;
  logic                    record_lost_q;
  logic                    sched_load_q;
  logic                    halt_clear_q;
  logic [   NumQueues-1:0] overflow_q;
  logic [CounterWidth-1:0] ecc_queue_corrected_q;
  logic [CounterWidth-1:0] ecc_queue_uncorrectable_q;
  logic [CounterWidth-1:0] ecc_ring_corrected_q;
  logic [CounterWidth-1:0] ecc_ring_uncorrectable_q;
  logic [CounterWidth-1:0] ecc_log_corrected_q;
  logic [CounterWidth-1:0] ecc_log_uncorrectable_q;
  logic [CounterWidth-1:0] tmr_mismatch_q;
  logic                    sched_busy;
  logic [ ThreshWidth-1:0] new_t0;
  logic [ ThreshWidth-1:0] new_t1;
  logic [ ThreshWidth-1:0] new_t2;

  assign sched_busy = sched_busy_i || sched_load_q;
  assign new_t0     = apb_req_i.pwdata[7:0];
  assign new_t1     = apb_req_i.pwdata[15:8];
  assign new_t2     = apb_req_i.pwdata[23:16];

  always_comb begin
    mapped     = 1'b1;
    writable   = 1'b1;
    refused    = 1'b0;
    read_error = 1'b0;
    read_data  = '0;
    if (ring_region) begin
      writable   = 1'b0;
      read_data  = ring_words[addr[3:2]];
      read_error = ring_uncorrectable;
    end else if (log_region) begin
      writable   = 1'b0;
      read_data  = log_data;
      read_error = log_uncorrectable;
    end else if (stage_region) begin
      for (int w = 0; w < DescWords; w++) begin
        if (stage_index == 4'(w)) begin
          read_data = stage_q[w];
        end
      end
    end else begin
      case (addr)
        AddrId: begin
          writable  = 1'b0;
          read_data = IdValue;
        end
        AddrVersion: begin
          writable  = 1'b0;
          read_data = {Cfg.HasEncoder, 6'd0, 9'(Cfg.ZMax), VersionMajor, VersionMinor};
        end
        AddrCtrl:        read_data = cfg_q[CfgCtrl];
        AddrStatus: begin
          read_data = {28'd0, |cfg_err, record_lost_q, halted_i, busy_i || queue_pending};
        end
        AddrIrqStatus:   read_data = 32'(irq_status_q);
        AddrIrqEnable:   read_data = cfg_q[CfgIrqEnable];
        AddrIrqCoalesce: read_data = cfg_q[CfgIrqCoalesce];
        AddrHaltClear:   read_data = '0;
        AddrRetryLimit:  read_data = cfg_q[CfgRetryLimit];
        AddrWdogLimit:   read_data = cfg_q[CfgWdogLimit];
        AddrSchedBaseLo: read_data = cfg_q[CfgSchedBaseLo];
        AddrSchedBaseHi: read_data = cfg_q[CfgSchedBaseHi];
        AddrSchedLoad: begin
          read_data = {29'd0, sched_load_err_i, sched_ready_i, sched_busy};
          refused   = apb_req_i.pwdata[0] && sched_busy;
        end
        AddrCfgErr: begin
          writable  = 1'b0;
          read_data = {21'd0, stage_err, cfg_err};
        end
        AddrAlpha0:      read_data = cfg_q[CfgAlpha0];
        AddrAlpha1:      read_data = cfg_q[CfgAlpha1];
        AddrThresh: begin
          read_data = cfg_q[CfgThresh];
          refused   = new_t0 > new_t1 || new_t1 > new_t2;
        end
        AddrEccQueue:    read_data = {ecc_queue_uncorrectable_q, ecc_queue_corrected_q};
        AddrEccRing:     read_data = {ecc_ring_uncorrectable_q, ecc_ring_corrected_q};
        AddrEccLog:      read_data = {ecc_log_uncorrectable_q, ecc_log_corrected_q};
        AddrTmrMismatch: read_data = 32'(tmr_mismatch_q);
        AddrDescPush: begin
          read_data = '0;
          refused   = queue_full[apb_req_i.pwdata[QueueWidth-1:0]] || stage_err;
        end
        AddrQueueStatus: begin
          for (int q = 0; q < NumQueues; q++) begin
            read_data[8*q+:8] = {overflow_q[q], 2'd0, 5'(queue_level[q])};
          end
        end
        AddrQueueSeq: begin
          writable  = 1'b0;
          read_data = queue_seq;
        end
        AddrRingHead: begin
          writable  = 1'b0;
          read_data = 32'(ring_head);
        end
        AddrRingTail: begin
          read_data = 32'(ring_tail);
          refused   = !tail_ok;
        end
        AddrLogCount:    read_data = {12'd0, 4'(log_next), log_count};
        default: begin
          mapped   = 1'b0;
          writable = 1'b0;
        end
      endcase
    end
  end

  always_comb begin
    slverr = 1'b0;
    if (!mapped || !aligned) begin
      slverr = 1'b1;
    end else if (apb_req_i.pwrite) begin
      slverr = !writable || !full_strobe || refused;
    end else begin
      slverr = read_error;
    end
  end

  assign write_ok = is_write && !slverr;

  always_comb begin
    apb_resp_o         = '0;
    apb_resp_o.pready  = 1'b1;
    apb_resp_o.pslverr = access && slverr;
    apb_resp_o.prdata  = (is_read && !slverr) ? read_data : '0;
  end

  // write strobes
  always_comb begin
    for (int i = 0; i < NumCfgRegs; i++) begin
      cfg_write[i] = write_ok && addr == CfgAddr[i];
    end
    for (int w = 0; w < DescWords; w++) begin
      stage_write[w] = write_ok && stage_region && stage_index == 4'(w);
    end
  end

  assign push       = write_ok && addr == AddrDescPush;
  assign tail_write = write_ok && addr == AddrRingTail;
  assign log_clear  = write_ok && addr == AddrLogCount;

  // status, pulses and counters
  logic [NumIrqs-1:0] irq_set;
  logic [NumIrqs-1:0] irq_clear;
  logic               sched_ready_q;
  logic               sched_err_q;
  logic               lost_read;
  logic               overflow_push;
  logic               coalesce_fire;

  assign lost_read     = is_read && ((ring_region && ring_uncorrectable)
                                  || (log_region && log_uncorrectable));
  assign overflow_push = is_write && addr == AddrDescPush && aligned && full_strobe
                      && queue_full[apb_req_i.pwdata[QueueWidth-1:0]];

  always_comb begin
    irq_set                   = '0;
    irq_set[IrqDone]          = coalesce_fire;
    irq_set[IrqFault]         = log_write;
    irq_set[IrqQueueOverflow] = overflow_push;
    irq_set[IrqRecordLost]    = lost_read;
    irq_set[IrqSchedLoaded]   = sched_ready_i && !sched_ready_q;
    irq_set[IrqSchedError]    = sched_load_err_i && !sched_err_q;
    irq_clear                 = '0;
    if (write_ok && addr == AddrIrqStatus) begin
      irq_clear = apb_req_i.pwdata[NumIrqs-1:0];
    end
  end

  function automatic logic [CounterWidth-1:0] count_event(logic [CounterWidth-1:0] value,
                                                          logic clear, logic inc);
    logic [CounterWidth-1:0] base;
    base = clear ? '0 : value;
    if (inc && base != '1) begin
      base = base + 1'b1;
    end
    return base;
  endfunction

  logic ecc_queue_clear;
  logic ecc_ring_clear;
  logic ecc_log_clear;
  logic tmr_clear;

  assign ecc_queue_clear = write_ok && addr == AddrEccQueue;
  assign ecc_ring_clear  = write_ok && addr == AddrEccRing;
  assign ecc_log_clear   = write_ok && addr == AddrEccLog;
  assign tmr_clear       = write_ok && addr == AddrTmrMismatch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q              <= '0;
      record_lost_q             <= 1'b0;
      sched_load_q              <= 1'b0;
      halt_clear_q              <= 1'b0;
      overflow_q                <= '0;
      sched_ready_q             <= 1'b0;
      sched_err_q               <= 1'b0;
      ecc_queue_corrected_q     <= '0;
      ecc_queue_uncorrectable_q <= '0;
      ecc_ring_corrected_q      <= '0;
      ecc_ring_uncorrectable_q  <= '0;
      ecc_log_corrected_q       <= '0;
      ecc_log_uncorrectable_q   <= '0;
      tmr_mismatch_q            <= '0;
    end else begin
      irq_status_q  <= (irq_status_q & ~irq_clear) | irq_set;
      sched_ready_q <= sched_ready_i;
      sched_err_q   <= sched_load_err_i;
      sched_load_q  <= write_ok && addr == AddrSchedLoad && apb_req_i.pwdata[0];
      halt_clear_q  <= write_ok && addr == AddrHaltClear && apb_req_i.pwdata[0];

      if (write_ok && addr == AddrStatus && apb_req_i.pwdata[2]) begin
        record_lost_q <= 1'b0;
      end
      if (lost_read) begin
        record_lost_q <= 1'b1;
      end

      if (write_ok && addr == AddrQueueStatus) begin
        for (int q = 0; q < NumQueues; q++) begin
          if (apb_req_i.pwdata[8*q+7]) begin
            overflow_q[q] <= 1'b0;
          end
        end
      end
      if (overflow_push) begin
        overflow_q[apb_req_i.pwdata[QueueWidth-1:0]] <= 1'b1;
      end

      ecc_queue_corrected_q <= count_event(ecc_queue_corrected_q, ecc_queue_clear, queue_corrected);
      ecc_queue_uncorrectable_q <= count_event(
        ecc_queue_uncorrectable_q, ecc_queue_clear, queue_uncorrectable
      );
      ecc_ring_corrected_q <= count_event(
        ecc_ring_corrected_q, ecc_ring_clear, is_read && ring_region && ring_corrected
      );
      ecc_ring_uncorrectable_q <= count_event(
        ecc_ring_uncorrectable_q, ecc_ring_clear, is_read && ring_region && ring_uncorrectable
      );
      ecc_log_corrected_q <= count_event(
        ecc_log_corrected_q, ecc_log_clear, is_read && log_region && log_corrected
      );
      ecc_log_uncorrectable_q <= count_event(
        ecc_log_uncorrectable_q, ecc_log_clear, is_read && log_region && log_uncorrectable
      );
      tmr_mismatch_q <= count_event(
        tmr_mismatch_q, tmr_clear, queue_mismatch || ring_mismatch || log_mismatch
      );
    end
  end

  assign sched_load_o = sched_load_q;
  assign halt_clear_o = halt_clear_q;

  // completion interrupt coalescing
  logic [CountLimitWidth-1:0] unsignalled_q;
  logic [   AgeUnitWidth-1:0] age_unit_q;
  logic [       AgeWidth-1:0] age_q;
  logic [CountLimitWidth-1:0] unsignalled_next;
  logic [CountLimitWidth-1:0] count_limit;
  logic [       AgeWidth-1:0] age_limit;

  assign count_limit = cfg_q[CfgIrqCoalesce][CountLimitWidth-1:0];
  assign age_limit = cfg_q[CfgIrqCoalesce][16+:AgeWidth];
  assign unsignalled_next = unsignalled_q + CountLimitWidth'(posted);
  assign coalesce_fire    = unsignalled_next != '0
                         && (unsignalled_next >= count_limit
                             || unsignalled_next >= CountLimitWidth'(Cfg.RingDepth)
                             || (age_limit != '0 && age_q >= age_limit));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsignalled_q <= '0;
      age_unit_q    <= '0;
      age_q         <= '0;
    end else if (coalesce_fire || unsignalled_next == '0) begin
      unsignalled_q <= '0;
      age_unit_q    <= '0;
      age_q         <= '0;
    end else begin
      unsignalled_q <= unsignalled_next;
      age_unit_q    <= age_unit_q + 1'b1;
      if (age_unit_q == '1 && age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  assign irq_o = |(irq_status_q & cfg_q[CfgIrqEnable][NumIrqs-1:0]);

  // verilog_format: off
`ifndef SYNTHESIS
  // checks start a cycle after reset, which keeps the reset pin purely asynchronous
  logic checks_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  a_pready_high: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    access |-> apb_resp_o.pready);
  a_paddr_stable: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    setup |=> access && $stable(apb_req_i.paddr) && $stable(apb_req_i.pwrite));
  a_no_refused_push: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    push |-> !queue_full[apb_req_i.pwdata[QueueWidth-1:0]]);
  a_halt_clear_pulse: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    halt_clear_o |=> !halt_clear_o);
  a_unsignalled_range: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    unsignalled_q <= CountLimitWidth'(Cfg.RingDepth));
  a_slverr_only_in_access: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    apb_resp_o.pslverr |-> access);

  initial begin
    assert (Cfg.RingDepth == 16 && Cfg.FaultLogDepth == 16 && Cfg.QueueDepth == 16)
    else $fatal(1, "the register map is laid out for 16 ring records, log entries and queue entries");
  end
`endif
  // verilog_format: on

endmodule
