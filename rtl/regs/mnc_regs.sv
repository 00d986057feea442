module mnc_regs
  import mnc_pkg::*;
  import mnc_regs_pkg::*;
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
  output logic            desc_pending_o,
  input  logic            desc_req_i,
  output logic            desc_valid_o,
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
  localparam int unsigned NumIrqs = 6;
  localparam int unsigned AgeWidth = 16;
  localparam int unsigned CountLimitWidth = 5;

  // error counters
  localparam int unsigned NumCounters = 7;
  localparam int unsigned CountQueueCorrected = 0;
  localparam int unsigned CountQueueUncorrectable = 1;
  localparam int unsigned CountRingCorrected = 2;
  localparam int unsigned CountRingUncorrectable = 3;
  localparam int unsigned CountLogCorrected = 4;
  localparam int unsigned CountLogUncorrectable = 5;
  localparam int unsigned CountTmrMismatch = 6;

  // The request is registered in the setup cycle and every decode works from that register.
  // It is triplicated, because an upset before the access would write a wrong value unseen.
  typedef struct packed {
    logic [11:0] paddr;
    logic        pwrite;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
  } request_t;

  typedef struct packed {
    logic ready;
    logic first;
  } phase_t;

  request_t request_in;
  request_t request;
  logic     request_mismatch;
  phase_t   phase;
  phase_t   phase_next;
  logic     phase_mismatch;
  logic     capture;
  logic     read_wait_q;

  // pprot grants nothing here, every access is served alike
  logic     unused_pprot;
  assign unused_pprot = ^apb_req_i.pprot;

  assign request_in.paddr  = apb_req_i.paddr;
  assign request_in.pwrite = apb_req_i.pwrite;
  assign request_in.pwdata = apb_req_i.pwdata;
  assign request_in.pstrb  = apb_req_i.pstrb;

  // An access whose setup cycle fell in reset is captured in its first visible cycle and
  // takes a second wait state, because PREADY leaves reset low.
  assign capture = apb_req_i.psel && !phase.first && !read_wait_q;

  assign phase_next.first = capture;
  assign phase_next.ready = !capture;

  mnc_tmr_reg #(
    .T(request_t)
  ) u_request (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (capture),
    .d_i       (request_in),
    .q_o       (request),
    .mismatch_o(request_mismatch)
  );

  mnc_tmr_reg #(
    .T(phase_t)
  ) u_phase (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (phase_next),
    .q_o       (phase),
    .mismatch_o(phase_mismatch)
  );

  // decode of the registered request
  logic [11:0] addr;
  logic [31:0] wdata;
  logic        aligned;
  logic        full_strobe;

  assign addr        = request.paddr;
  assign wdata       = request.pwdata;
  assign aligned     = addr[1:0] == 2'b00;
  assign full_strobe = request.pstrb == 4'hF;

  logic ring_region;
  logic log_region;
  logic stage_region;
  logic [3:0] stage_index;

  assign ring_region  = addr[11:8] == 4'h1;
  assign log_region   = addr[11:6] == 6'b0010_00;
  assign stage_index  = addr[5:2];
  assign stage_region = addr[11:6] == 6'b0000_10 && stage_index < 4'(DescWords);

  // voted configuration registers, staging words with parity
  logic [NumCfgRegs-1:0][31:0] cfg_q;
  logic [NumCfgRegs-1:0]       cfg_write;
  logic [ DescWords-1:0][31:0] stage_q;
  logic [ DescWords-1:0]       stage_word_err;
  logic [ DescWords-1:0]       stage_write;
  logic                        stage_err;
  logic                        log_write;
  logic                        cfg_mismatch;

  mnc_regs_cfg #(
    .NumRegs   (NumCfgRegs),
    .NumStage  (DescWords),
    .Mask      (CfgMask),
    .ResetValue(CfgReset)
  ) u_cfg (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .wdata_i       (wdata),
    .write_i       (cfg_write),
    .cfg_o         (cfg_q),
    .stage_write_i (stage_write),
    .stage_o       (stage_q),
    .stage_err_o   (stage_word_err),
    .tmr_mismatch_o(cfg_mismatch)
  );

  assign stage_err = |stage_word_err;

  // register state seen by the units
  always_comb begin
    ctrl_o.enable      = cfg_q[CfgCtrl][0];
    ctrl_o.overlap     = cfg_q[CfgCtrl][1];
    ctrl_o.dual_en     = cfg_q[CfgCtrl][2];
    // the vote masks an upset, so dispatch is never held for the configuration
    ctrl_o.cfg_ok      = 1'b1;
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
    .push_queue_i   (wdata[QueueWidth-1:0]),
    .push_desc_i    (mnc_desc_t'(stage_q)),
    .full_o         (queue_full),
    .level_o        (queue_level),
    .next_seq_o     (queue_seq),
    .pending_o      (queue_pending),
    .desc_req_i     (desc_req_i),
    .desc_valid_o   (desc_valid_o),
    .desc_o         (desc_o),
    .corrected_o    (queue_corrected),
    .uncorrectable_o(queue_uncorrectable),
    .tmr_mismatch_o (queue_mismatch)
  );

  assign desc_pending_o = queue_pending;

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

  // The ring and log RAMs are read in the setup cycle from the request on the bus, so that
  // the word is decoded in the first access cycle.
  assign ring_setup = capture && !apb_req_i.pwrite && apb_req_i.paddr[11:8] == 4'h1;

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
    .tail_value_i        (wdata[RingPtrWidth-1:0]),
    .tail_ok_o           (tail_ok),
    .read_setup_i        (ring_setup),
    .read_index_i        (apb_req_i.paddr[4+:RingIndexWidth]),
    .read_data_o         (ring_data),
    .read_corrected_o    (ring_corrected),
    .read_uncorrectable_o(ring_uncorrectable),
    .tmr_mismatch_o      (ring_mismatch)
  );

  assign ring_words = ring_data;

  // fault log
  mnc_log_entry_t                     log_entry;
  logic                               log_clear;
  logic           [ CounterWidth-1:0] log_count;
  logic           [LogIndexWidth-1:0] log_next;
  logic                               log_setup;
  mnc_log_entry_t                     log_data;
  logic                               log_corrected;
  logic                               log_uncorrectable;
  logic                               log_mismatch;

  assign log_write = log_valid_i;
  assign log_entry = log_i;

  assign log_setup = capture && !apb_req_i.pwrite && apb_req_i.paddr[11:6] == 6'b0010_00;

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
    .read_index_i        (apb_req_i.paddr[2+:LogIndexWidth]),
    .read_data_o         (log_data),
    .read_corrected_o    (log_corrected),
    .read_uncorrectable_o(log_uncorrectable),
    .tmr_mismatch_o      (log_mismatch)
  );

  // register decode
  logic                                     mapped;
  logic                                     writable;
  logic                                     refused;
  logic                                     read_error;
  logic [           31:0]                   read_data;
  logic                                     slverr;
  logic                                     write_ok;
  logic                                     write_first;

  logic [    NumIrqs-1:0]                   irq_status;
  logic                                     record_lost;
  logic                                     sched_load;
  logic [  NumQueues-1:0]                   overflow;
  logic [NumCounters-1:0][CounterWidth-1:0] counters;
  logic                                     sched_busy;
  logic [ThreshWidth-1:0]                   new_t0;
  logic [ThreshWidth-1:0]                   new_t1;
  logic [ThreshWidth-1:0]                   new_t2;

  assign sched_busy = sched_busy_i || sched_load;
  assign new_t0     = wdata[7:0];
  assign new_t1     = wdata[15:8];
  assign new_t2     = wdata[23:16];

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
          read_data = {28'd0, stage_err, record_lost, halted_i, busy_i || queue_pending};
        end
        AddrIrqStatus:   read_data = 32'(irq_status);
        AddrIrqEnable:   read_data = cfg_q[CfgIrqEnable];
        AddrIrqCoalesce: read_data = cfg_q[CfgIrqCoalesce];
        AddrHaltClear:   read_data = '0;
        AddrRetryLimit:  read_data = cfg_q[CfgRetryLimit];
        AddrWdogLimit:   read_data = cfg_q[CfgWdogLimit];
        AddrSchedBaseLo: read_data = cfg_q[CfgSchedBaseLo];
        AddrSchedBaseHi: read_data = cfg_q[CfgSchedBaseHi];
        AddrSchedLoad: begin
          read_data = {29'd0, sched_load_err_i, sched_ready_i, sched_busy};
          refused   = wdata[0] && sched_busy;
        end
        AddrCfgErr: begin
          writable  = 1'b0;
          read_data = {21'd0, stage_err, 10'd0};
        end
        AddrAlpha0:      read_data = cfg_q[CfgAlpha0];
        AddrAlpha1:      read_data = cfg_q[CfgAlpha1];
        AddrThresh: begin
          read_data = cfg_q[CfgThresh];
          refused   = new_t0 > new_t1 || new_t1 > new_t2;
        end
        AddrEccQueue: begin
          read_data = {counters[CountQueueUncorrectable], counters[CountQueueCorrected]};
        end
        AddrEccRing: begin
          read_data = {counters[CountRingUncorrectable], counters[CountRingCorrected]};
        end
        AddrEccLog: begin
          read_data = {counters[CountLogUncorrectable], counters[CountLogCorrected]};
        end
        AddrTmrMismatch: read_data = 32'(counters[CountTmrMismatch]);
        AddrDescPush: begin
          read_data = '0;
          refused   = queue_full[wdata[QueueWidth-1:0]] || stage_err;
        end
        AddrQueueStatus: begin
          for (int q = 0; q < NumQueues; q++) begin
            read_data[8*q+:8] = {overflow[q], 2'd0, 5'(queue_level[q])};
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
    end else if (request.pwrite) begin
      slverr = !writable || !full_strobe || refused;
    end else begin
      slverr = read_error;
    end
  end

  assign write_ok = write_first && !slverr;

  // The response is triplicated, because an upset between the two access cycles would
  // otherwise return a wrong value without any error. It is cleared outside the second access
  // cycle, so PRDATA and PSLVERR come straight from its vote.
  typedef struct packed {
    logic        wait_state;
    logic [31:0] data;
    logic        slverr;
    logic        ring_corrected;
    logic        ring_uncorrectable;
    logic        log_corrected;
    logic        log_uncorrectable;
  } read_state_t;

  read_state_t read_state;
  read_state_t read_state_next;
  logic        read_first;
  logic        read_mismatch;

  assign read_wait_q = read_state.wait_state;
  assign read_first  = phase.first && !request.pwrite;
  assign write_first = phase.first && request.pwrite;

  always_comb begin
    read_state_next            = '0;
    read_state_next.wait_state = phase.first;
    read_state_next.slverr     = phase.first && slverr;
    if (read_first) begin
      read_state_next.data               = slverr ? '0 : read_data;
      read_state_next.ring_corrected     = ring_region && ring_corrected;
      read_state_next.ring_uncorrectable = ring_region && ring_uncorrectable;
      read_state_next.log_corrected      = log_region && log_corrected;
      read_state_next.log_uncorrectable  = log_region && log_uncorrectable;
    end
  end

  mnc_tmr_reg #(
    .T(read_state_t)
  ) u_read_state (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (read_state_next),
    .q_o       (read_state),
    .mismatch_o(read_mismatch)
  );

  // no path runs from apb_req_i to apb_resp_o
  always_comb begin
    apb_resp_o         = '0;
    apb_resp_o.pready  = phase.ready;
    apb_resp_o.pslverr = read_state.slverr;
    apb_resp_o.prdata  = read_state.data;
  end

  // The configuration registers and staging words refuse only a threshold order that does not
  // rise, so their strobes skip the PSLVERR decode of the whole map, which keeps that decode off
  // the path from the address into their flops.
  logic plain_write;
  logic thresh_order_ok;

  assign plain_write     = write_first && aligned && full_strobe;
  assign thresh_order_ok = new_t0 <= new_t1 && new_t1 <= new_t2;

  always_comb begin
    for (int i = 0; i < NumCfgRegs; i++) begin
      cfg_write[i] = plain_write && addr == CfgAddr[i]
                  && (CfgAddr[i] != AddrThresh || thresh_order_ok);
    end
    for (int w = 0; w < DescWords; w++) begin
      stage_write[w] = plain_write && stage_region && stage_index == 4'(w);
    end
  end

  // LOG_COUNT and the counters refuse no write, so a full aligned write is enough and the
  // decode of refused writes stays off the path into the log RAM
  logic counter_write;

  assign counter_write = write_first && aligned && full_strobe;
  assign push          = write_ok && addr == AddrDescPush;
  assign tail_write    = write_ok && addr == AddrRingTail;
  assign log_clear     = counter_write && addr == AddrLogCount;

  // status, pulses and counters
  logic [    NumIrqs-1:0] irq_clear;
  logic [  NumQueues-1:0] overflow_clear;
  logic                   lost_read;
  logic                   overflow_push;
  logic [NumCounters-1:0] count;
  logic [NumCounters-1:0] count_clear;
  logic                   status_mismatch;

  assign lost_read     = read_wait_q && (read_state.ring_uncorrectable || read_state.log_uncorrectable);
  assign overflow_push = write_first && addr == AddrDescPush && aligned && full_strobe
                      && queue_full[wdata[QueueWidth-1:0]];

  always_comb begin
    irq_clear      = '0;
    overflow_clear = '0;
    if (write_ok && addr == AddrIrqStatus) begin
      irq_clear = wdata[NumIrqs-1:0];
    end
    if (write_ok && addr == AddrQueueStatus) begin
      for (int q = 0; q < NumQueues; q++) begin
        overflow_clear[q] = wdata[8*q+7];
      end
    end
  end

  // queue read errors are counted a cycle late, which keeps the SECDED decode of the queue RAM
  // off the counter adders
  logic [1:0] queue_errors;
  logic       queue_errors_mismatch;

  mnc_tmr_reg #(
    .T(logic [1:0])
  ) u_queue_errors (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       ({queue_uncorrectable, queue_corrected}),
    .q_o       (queue_errors),
    .mismatch_o(queue_errors_mismatch)
  );

  always_comb begin
    count                          = '0;
    count[CountQueueCorrected]     = queue_errors[0];
    count[CountQueueUncorrectable] = queue_errors[1];
    count[CountRingCorrected]      = read_wait_q && read_state.ring_corrected;
    count[CountRingUncorrectable]  = read_wait_q && read_state.ring_uncorrectable;
    count[CountLogCorrected]       = read_wait_q && read_state.log_corrected;
    count[CountLogUncorrectable]   = read_wait_q && read_state.log_uncorrectable;
    count[CountTmrMismatch]        = queue_mismatch || ring_mismatch || log_mismatch
                                  || cfg_mismatch || read_mismatch || status_mismatch
                                  || queue_errors_mismatch || request_mismatch || phase_mismatch;
    count_clear                          = '0;
    count_clear[CountQueueCorrected]     = counter_write && addr == AddrEccQueue;
    count_clear[CountQueueUncorrectable] = counter_write && addr == AddrEccQueue;
    count_clear[CountRingCorrected]      = counter_write && addr == AddrEccRing;
    count_clear[CountRingUncorrectable]  = counter_write && addr == AddrEccRing;
    count_clear[CountLogCorrected]       = counter_write && addr == AddrEccLog;
    count_clear[CountLogUncorrectable]   = counter_write && addr == AddrEccLog;
    count_clear[CountTmrMismatch]        = counter_write && addr == AddrTmrMismatch;
  end

  mnc_regs_status #(
    .Cfg            (Cfg),
    .NumIrqs        (NumIrqs),
    .NumCounters    (NumCounters),
    .CounterWidth   (CounterWidth),
    .CountLimitWidth(CountLimitWidth),
    .AgeWidth       (AgeWidth)
  ) u_status (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .posted_i           (posted),
    .count_limit_i      (cfg_q[CfgIrqCoalesce][CountLimitWidth-1:0]),
    .age_limit_i        (cfg_q[CfgIrqCoalesce][16+:AgeWidth]),
    .fault_i            (log_write),
    .overflow_i         (overflow_push),
    .overflow_queue_i   (wdata[QueueWidth-1:0]),
    .lost_read_i        (lost_read),
    .sched_ready_i      (sched_ready_i),
    .sched_err_i        (sched_load_err_i),
    .irq_clear_i        (irq_clear),
    .record_lost_clear_i(write_ok && addr == AddrStatus && wdata[2]),
    .overflow_clear_i   (overflow_clear),
    .sched_load_i       (write_ok && addr == AddrSchedLoad && wdata[0]),
    .halt_clear_i       (write_ok && addr == AddrHaltClear && wdata[0]),
    .count_i            (count),
    .count_clear_i      (count_clear),
    .irq_status_o       (irq_status),
    .record_lost_o      (record_lost),
    .overflow_o         (overflow),
    .sched_load_o       (sched_load),
    .halt_clear_o       (halt_clear_o),
    .counters_o         (counters),
    .tmr_mismatch_o     (status_mismatch)
  );

  assign sched_load_o = sched_load;
  assign irq_o        = |(irq_status & cfg_q[CfgIrqEnable][NumIrqs-1:0]);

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

  logic access;

  assign access = apb_req_i.psel && apb_req_i.penable;

  // APB holds the request from the setup cycle to the end of the access
  a_request_stable: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    apb_req_i.psel && (!apb_req_i.penable || !apb_resp_o.pready) |=>
    access && $stable(request_in) && $stable(apb_req_i.pprot));
  a_request_held: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    access && !capture |-> request == request_in);
  a_one_wait: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    apb_req_i.psel && !apb_req_i.penable |=> !apb_resp_o.pready ##1 apb_resp_o.pready);
  a_first_in_access: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    phase.first |-> access && !apb_resp_o.pready);
  a_response_in_access: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    read_wait_q |-> access && apb_resp_o.pready);
  a_no_refused_push: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    push |-> !queue_full[wdata[QueueWidth-1:0]]);
  a_counter_clear_accepted: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    |count_clear |-> write_ok);
  a_slverr_only_in_access: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    apb_resp_o.pslverr |-> access);
  // the short strobes write exactly where the full decode accepts the write
  logic cfg_address;

  always_comb begin
    cfg_address = 1'b0;
    for (int i = 0; i < NumCfgRegs; i++) begin
      cfg_address = cfg_address || addr == CfgAddr[i];
    end
  end

  a_cfg_strobe_accepted: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    cfg_write != '0 || stage_write != '0 |-> write_ok);
  a_cfg_strobe_taken: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    write_ok && cfg_address |-> cfg_write != '0);
  a_stage_strobe_taken: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    write_ok && stage_region |-> stage_write != '0);

  initial begin
    assert (Cfg.RingDepth == 16 && Cfg.FaultLogDepth == 16 && Cfg.QueueDepth == 16)
    else $fatal(1, "the register map is laid out for 16 ring records, log entries and queue entries");
  end
`endif
  // verilog_format: on

endmodule
