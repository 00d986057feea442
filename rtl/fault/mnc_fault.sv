module mnc_fault
  import mnc_pkg::*;
  import mnc_fault_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  parameter int unsigned NumErrSrcs = 5
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  mnc_ctrl_t                         ctrl_i,
  input  logic                              desc_valid_i,
  output logic                              desc_ready_o,
  input  mnc_desc_entry_t                   desc_i,
  output logic                              record_valid_o,
  input  logic                              record_ready_i,
  output mnc_record_t                       record_o,
  output logic                              log_valid_o,
  output mnc_log_entry_t                    log_o,
  output logic                              halted_o,
  input  logic                              halt_clear_i,
  output logic                              busy_o,
  input  logic                              sched_ready_i,
  output logic                              load_cmd_valid_o,
  input  logic                              load_cmd_ready_i,
  output mnc_blk_cmd_t                      load_cmd_o,
  input  logic                              load_done_valid_i,
  output logic                              load_done_ready_o,
  input  mnc_load_done_t                    load_done_i,
  output logic                              wb_cmd_valid_o,
  input  logic                              wb_cmd_ready_i,
  output mnc_blk_cmd_t                      wb_cmd_o,
  input  logic                              wb_done_valid_i,
  output logic                              wb_done_ready_o,
  input  mnc_load_done_t                    wb_done_i,
  output logic                              dec_cmd_valid_o,
  input  logic                              dec_cmd_ready_i,
  output mnc_blk_cmd_t                      dec_cmd_o,
  input  logic                              dec_done_valid_i,
  output logic                              dec_done_ready_o,
  input  mnc_dec_done_t                     dec_done_i,
  output logic                              unload_cmd_valid_o,
  input  logic                              unload_cmd_ready_i,
  output mnc_blk_cmd_t                      unload_cmd_o,
  input  logic                              verdict_valid_i,
  output logic                              verdict_ready_o,
  input  mnc_verdict_t                      verdict_i,
  output logic                              commit_valid_o,
  input  logic                              commit_ready_i,
  output mnc_commit_t                       commit_o,
  input  logic                              unload_done_valid_i,
  output logic                              unload_done_ready_o,
  input  mnc_unload_done_t                  unload_done_i,
  output logic             [           1:0] abort_job_o,
  input  logic             [           1:0] idle_job_i,
  input  mnc_err_t         [NumErrSrcs-1:0] err_i
);

  state_t q;
  state_t d;
  logic   tmr_mismatch;

  // all control state, voted every cycle
  mnc_tmr_reg #(
    .T(state_t)
  ) u_state (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (d),
    .q_o       (q),
    .mismatch_o(tmr_mismatch)
  );

  // descriptor checks
  logic desc_ok;

  mnc_fault_check #(
    .Cfg(Cfg)
  ) u_check (
    .desc_i (desc_i.desc),
    .valid_o(desc_ok)
  );

  // normalization and schedule settings belong to the decoder, and the done records repeat
  // fields that job control already holds
  logic unused_fields;
  assign unused_fields = (^ctrl_i.alpha) ^ (^ctrl_i.thresh) ^ (^ctrl_i.sched_base)
                      ^ dec_done_i.dual ^ verdict_i.hd_buf ^ verdict_i.half;

  assign load_done_ready_o = 1'b1;
  assign wb_done_ready_o = 1'b1;
  assign dec_done_ready_o = 1'b1;
  assign unload_done_ready_o = 1'b1;
  assign verdict_ready_o = !q.commit_valid;

  // outputs of the voted state
  logic [LogSrcWidth-1:0] log_pick;

  mnc_fault_out u_out (
    .state_i           (q),
    .load_cmd_valid_o  (load_cmd_valid_o),
    .load_cmd_o        (load_cmd_o),
    .wb_cmd_valid_o    (wb_cmd_valid_o),
    .wb_cmd_o          (wb_cmd_o),
    .dec_cmd_valid_o   (dec_cmd_valid_o),
    .dec_cmd_o         (dec_cmd_o),
    .unload_cmd_valid_o(unload_cmd_valid_o),
    .unload_cmd_o      (unload_cmd_o),
    .commit_valid_o    (commit_valid_o),
    .commit_o          (commit_o),
    .record_valid_o    (record_valid_o),
    .record_o          (record_o),
    .log_valid_o       (log_valid_o),
    .log_o             (log_o),
    .log_pick_o        (log_pick),
    .abort_job_o       (abort_job_o),
    .halted_o          (halted_o),
    .busy_o            (busy_o)
  );

  // next state, from the stage events, then slot allocation and command issue, then the rest
  state_t                     ev;
  state_t                     issued;
  logic      [   NumJobs-1:0] fault_ev;
  log_pend_t [NumLogSrcs-1:0] log_ev;
  logic      [   NumJobs-1:0] fault_req;
  log_pend_t [NumLogSrcs-1:0] log_req;
  logic                       dispatch;
  logic      [ NumStages-1:0] progress;
  logic      [ NumStages-1:0] counting;
  logic      [ NumStages-1:0] trip;

  assign desc_ready_o = q.job[q.next_job].phase == JobIdle && ctrl_i.enable && ctrl_i.cfg_ok
                     && sched_ready_i;
  assign dispatch = desc_valid_i && desc_ready_o;

  always_comb begin
    logic                 j;
    logic                 sl;
    logic                 h;
    logic [  CbWidth-1:0] cb;
    logic [SizeWidth-1:0] divisor;
    logic [ DivWidth-1:0] step_value;

    ev       = q;
    fault_ev = '0;
    log_ev   = '0;
    progress = '0;
    j        = 1'b0;
    sl       = 1'b0;
    h        = 1'b0;
    cb       = '0;

    // log drain
    if (log_valid_o) begin
      ev.log_pend[log_pick].valid = 1'b0;
    end

    // record post
    if (record_valid_o && record_ready_i) begin
      ev.job[q.oldest_job] = '0;
      ev.oldest_job        = !q.oldest_job;
    end

    // dispatch
    if (dispatch) begin
      j                      = q.next_job;
      ev.next_job            = !q.next_job;
      ev.job[j]              = job_from_desc(desc_i, ctrl_i);
      ev.job[j].phase        = JobPost;
      ev.job[j].status_fixed = 1'b1;
      ev.job[j].harq_store   = 1'b0;
      if (desc_i.lost) begin
        ev.job[j].status = StatusDescLost;
        log_ev[LogJob]   = make_log(ev.job[j].tag, CbNone, UnitRegs, FaultDescLost);
      end else if (q.halted && (desc_i.desc.harq_combine || desc_i.desc.fence)) begin
        ev.job[j].status = StatusAborted;
      end else if (!desc_ok) begin
        ev.job[j].status = StatusInvalid;
      end else begin
        ev.job[j].phase        = JobDivide;
        ev.job[j].status_fixed = 1'b0;
        ev.job[j].harq_store   = desc_i.desc.harq_store;
      end
    end

    // k0 by restoring division, one quotient bit a cycle
    for (int jj = 0; jj < NumJobs; jj++) begin
      if (q.job[jj].phase == JobDivide) begin
        divisor    = (q.job[jj].bg == 1'b0) ? SizeWidth'(q.job[jj].zc) * SizeWidth'(66)
                                             : SizeWidth'(q.job[jj].zc) * SizeWidth'(50);
        step_value = DivWidth'(divisor) << q.job[jj].div_step;
        if (q.job[jj].div_rem >= step_value) begin
          ev.job[jj].div_rem = q.job[jj].div_rem - step_value;
          ev.job[jj].k0      = q.job[jj].k0 + (NcbWidth'(q.job[jj].zc) << q.job[jj].div_step);
        end
        ev.job[jj].div_step = q.job[jj].div_step - 1'b1;
        if (q.job[jj].div_step == '0) begin
          ev.job[jj].phase = JobRun;
        end
      end
    end

    // load stream
    if (q.load_pres.valid && load_cmd_ready_i) begin
      progress[StageLoad] = 1'b1;
      ev.load_pres.valid  = 1'b0;
      if (q.job[q.slot[q.load_pres.slot].block[q.load_pres.half].job].phase == JobRun) begin
        ev.slot[q.load_pres.slot].block[q.load_pres.half].load_issued = 1'b1;
      end
    end

    if (load_done_valid_i) begin
      progress[StageLoad] = 1'b1;
      sl = load_done_i.slot;
      h = load_done_i.half;
      if (ev.slot[sl].phase == SlotLoad && ev.slot[sl].block[h].valid
          && ev.slot[sl].block[h].job == load_done_i.job
          && ev.slot[sl].block[h].cb == load_done_i.cb
          && ev.slot[sl].block[h].load_issued && !ev.slot[sl].block[h].loaded
          && q.job[load_done_i.job].phase == JobRun) begin
        j  = load_done_i.job;
        cb = load_done_i.cb;
        case (load_done_i.status)
          StageOk: begin
            ev.slot[sl].block[h].loaded = 1'b1;
          end
          StageRetry: begin
            ev.slot[sl].block[h].load_issued = 1'b0;
            ev.slot[sl].block[h].retries = bump(ev.slot[sl].block[h].retries);
            ev.job[j].retries = bump(ev.job[j].retries);
            log_ev[LogLoad] = make_log(q.job[j].tag, cb, UnitRatrec, load_done_i.kind);
            if (ev.slot[sl].block[h].retries > ev.job[j].retry_limit) begin
              fault_ev[j]    = 1'b1;
              log_ev[LogJob] = make_log(q.job[j].tag, cb, UnitFault, FaultRetries);
            end
          end
          default: begin
            fault_ev[j]     = 1'b1;
            log_ev[LogLoad] = make_log(q.job[j].tag, cb, UnitRatrec, load_done_i.kind);
          end
        endcase
        if ((ev.slot[sl].block[0].loaded || !ev.slot[sl].block[0].valid)
            && (ev.slot[sl].block[1].loaded || !ev.slot[sl].block[1].valid)) begin
          ev.slot[sl].phase = SlotReady;
        end
      end
    end

    // write-back stream
    if (q.wb_pres.valid && wb_cmd_ready_i) begin
      progress[StageWb] = 1'b1;
      ev.wb_pres.valid  = 1'b0;
      if (q.job[q.slot[q.wb_pres.slot].block[q.wb_pres.half].job].phase == JobRun) begin
        ev.slot[q.wb_pres.slot].block[q.wb_pres.half].wb_issued = 1'b1;
      end
    end

    if (wb_done_valid_i) begin
      progress[StageWb] = 1'b1;
      sl = wb_done_i.slot;
      h = wb_done_i.half;
      j = wb_done_i.job;
      if (ev.slot[sl].phase != SlotFree && ev.slot[sl].block[h].valid
          && ev.slot[sl].block[h].job == j && ev.slot[sl].block[h].cb == wb_done_i.cb
          && ev.slot[sl].block[h].wb_issued && !ev.slot[sl].block[h].wb_done
          && q.job[j].phase == JobRun) begin
        cb = wb_done_i.cb;
        case (wb_done_i.status)
          StageOk: begin
            ev.slot[sl].block[h].wb_done = 1'b1;
          end
          StageRetry: begin
            ev.slot[sl].block[h].wb_issued = 1'b0;
            ev.slot[sl].block[h].retries = bump(ev.slot[sl].block[h].retries);
            ev.job[j].retries = bump(ev.job[j].retries);
            log_ev[LogWb] = make_log(q.job[j].tag, cb, UnitRatrec, wb_done_i.kind);
            if (ev.slot[sl].block[h].retries > ev.job[j].retry_limit) begin
              fault_ev[j]    = 1'b1;
              log_ev[LogJob] = make_log(q.job[j].tag, cb, UnitFault, FaultRetries);
            end
          end
          default: begin
            fault_ev[j]   = 1'b1;
            log_ev[LogWb] = make_log(q.job[j].tag, cb, UnitRatrec, wb_done_i.kind);
          end
        endcase
      end
    end

    // decode stream
    if (q.dec_pres.valid && dec_cmd_ready_i) begin
      progress[StageDec] = 1'b1;
      ev.dec_pres.valid  = 1'b0;
    end

    if (dec_done_valid_i) begin
      progress[StageDec] = 1'b1;
      sl = dec_done_i.slot;
      j = dec_done_i.job;
      if (ev.slot[sl].phase == SlotDecode && ev.slot[sl].block[0].job == j
          && ev.slot[sl].block[0].cb == dec_done_i.cb && q.job[j].phase == JobRun
          && !(q.dec_pres.valid && q.dec_pres.slot == sl)) begin
        cb = dec_done_i.cb;
        case (dec_done_i.status)
          StageOk: begin
            ev.slot[sl].phase = SlotDecoded;
            for (int hh = 0; hh < NumHalves; hh++) begin
              if (ev.slot[sl].block[hh].valid && !ev.slot[sl].block[hh].committed) begin
                ev.slot[sl].block[hh].converged = dec_done_i.converged[hh];
                ev.slot[sl].block[hh].iters     = dec_done_i.iters[hh];
              end
            end
          end
          StageRetry: begin
            log_ev[LogDec] = make_log(q.job[j].tag, cb, UnitDec, dec_done_i.kind);
            ev.job[j].retries = bump(ev.job[j].retries);
            // an uncorrectable channel word needs the slot loaded again
            ev.slot[sl].phase = (dec_done_i.kind == FaultEccUncorr) ? SlotLoad : SlotReady;
            for (int hh = 0; hh < NumHalves; hh++) begin
              if (ev.slot[sl].block[hh].valid && !ev.slot[sl].block[hh].committed) begin
                ev.hd_pending[ev.slot[sl].hd_buf][hh] = 1'b0;
                ev.slot[sl].block[hh].retries         = bump(ev.slot[sl].block[hh].retries);
                if (dec_done_i.kind == FaultEccUncorr) begin
                  ev.slot[sl].block[hh].load_issued = 1'b0;
                  ev.slot[sl].block[hh].loaded      = 1'b0;
                end
                if (ev.slot[sl].block[hh].retries > ev.job[j].retry_limit) begin
                  fault_ev[j] = 1'b1;
                  log_ev[LogJob] =
                    make_log(q.job[j].tag, ev.slot[sl].block[hh].cb, UnitFault, FaultRetries);
                end
              end
              // a reload would race a running write-back, or combine twice onto a written region
              if (dec_done_i.kind == FaultEccUncorr && ev.slot[sl].block[hh].valid
                  && q.job[j].harq_store
                  && ((ev.slot[sl].block[hh].wb_issued && !ev.slot[sl].block[hh].wb_done)
                      || (q.wb_pres.valid && q.wb_pres.slot == sl && q.wb_pres.half == 1'(hh))
                      || (q.job[j].harq_combine && ev.slot[sl].block[hh].wb_done))) begin
                fault_ev[j] = 1'b1;
              end
            end
          end
          default: begin
            fault_ev[j]    = 1'b1;
            log_ev[LogDec] = make_log(q.job[j].tag, cb, UnitDec, dec_done_i.kind);
          end
        endcase
      end
    end

    // unload stream and verdicts
    if (q.unload_pres.valid && unload_cmd_ready_i) begin
      progress[StageUnload] = 1'b1;
      ev.unload_pres.valid  = 1'b0;
      ev.unload_wait        = q.unload_pres;
      if (q.job[q.slot[q.unload_pres.slot].block[q.unload_pres.half].job].phase != JobRun) begin
        ev.unload_wait.valid = 1'b0;
      end
    end

    if (verdict_valid_i && verdict_ready_o) begin
      progress[StageUnload] = 1'b1;
      sl = q.unload_wait.slot;
      h = q.unload_wait.half;
      j = q.slot[sl].block[h].job;
      cb = q.slot[sl].block[h].cb;
      if (q.unload_wait.valid && verdict_i.job == j && verdict_i.cb == cb
          && q.job[j].phase == JobRun) begin
        ev.unload_wait.valid = 1'b0;
        ev.commit.job        = j;
        ev.commit.cb         = cb;
        ev.commit.discard    = 1'b0;
        if (verdict_i.status == StageFatal) begin
          fault_ev[j]       = 1'b1;
          log_ev[LogUnload] = make_log(q.job[j].tag, cb, UnitCrc, verdict_i.kind);
        end else if (verdict_i.status == StageRetry
                     || (!verdict_i.cb_crc_ok && q.slot[sl].block[h].converged
                         && !q.slot[sl].block[h].redecoded)) begin
          // a converged block that fails its crc points at the read-out path, so decode it again
          ev.commit_valid              = 1'b1;
          ev.commit.discard            = 1'b1;
          ev.slot[sl].phase            = SlotReady;
          ev.job[j].retries            = bump(ev.job[j].retries);
          ev.slot[sl].block[h].retries = bump(q.slot[sl].block[h].retries);
          if (verdict_i.status == StageRetry) begin
            log_ev[LogUnload] = make_log(q.job[j].tag, cb, UnitCrc, verdict_i.kind);
          end else begin
            ev.slot[sl].block[h].redecoded = 1'b1;
          end
          for (int hh = 0; hh < NumHalves; hh++) begin
            if (q.slot[sl].block[hh].valid && !q.slot[sl].block[hh].committed) begin
              ev.hd_pending[q.slot[sl].hd_buf][hh] = 1'b0;
            end
          end
          if (ev.slot[sl].block[h].retries > ev.job[j].retry_limit) begin
            fault_ev[j]    = 1'b1;
            log_ev[LogJob] = make_log(q.job[j].tag, cb, UnitFault, FaultRetries);
          end
        end else begin
          ev.commit_valid = 1'b1;
          ev.slot[sl].block[h].committed = 1'b1;
          ev.job[j].final_count = q.job[j].final_count + 1'b1;
          ev.job[j].emit_pending = q.job[j].emit_pending + 1'b1;
          ev.job[j].total_iter           = (q.job[j].total_iter > TotalWidth'('1) - TotalWidth'(q.slot[sl].block[h].iters))
                                        ? '1
                                        : q.job[j].total_iter + TotalWidth'(q.slot[sl].block[h].iters);
          if (StatWidth'(q.slot[sl].block[h].iters) > q.job[j].max_iter_used) begin
            ev.job[j].max_iter_used = StatWidth'(q.slot[sl].block[h].iters);
          end
          if (!verdict_i.cb_crc_ok) begin
            ev.job[j].cb_crc_fail = bump(q.job[j].cb_crc_fail);
          end
          if (!q.slot[sl].block[h].converged) begin
            ev.job[j].unconverged = bump(q.job[j].unconverged);
          end
          if ((!verdict_i.cb_crc_ok || !q.slot[sl].block[h].converged)
              && q.job[j].first_fail_cb == CbNone) begin
            ev.job[j].first_fail_cb = cb;
          end
        end
      end
    end

    if (q.commit_valid && commit_ready_i) begin
      progress[StageUnload] = 1'b1;
      ev.commit_valid       = 1'b0;
    end

    if (unload_done_valid_i) begin
      progress[StageUnload] = 1'b1;
      j = unload_done_i.job;
      if (q.job[j].phase == JobRun) begin
        case (unload_done_i.status)
          StageOk: begin
            if (q.hd_job[unload_done_i.hd_buf][unload_done_i.half] == j) begin
              ev.hd_pending[unload_done_i.hd_buf][unload_done_i.half] = 1'b0;
            end
            if (ev.job[j].emit_pending != '0) begin
              ev.job[j].emit_pending = ev.job[j].emit_pending - 1'b1;
            end
            if (unload_done_i.job_last) begin
              ev.job[j].out_done  = 1'b1;
              ev.job[j].tb_crc_ok = unload_done_i.tb_crc_ok;
            end
          end
          StageRetry: begin
            // the output stage repeats the block from its checkpoint and reports again
            ev.job[j].retries = bump(ev.job[j].retries);
            ev.job[j].unload_trips = bump(q.job[j].unload_trips);
            log_ev[LogUnload] =
              make_log(q.job[j].tag, unload_done_i.cb, UnitCrc, unload_done_i.kind);
            if (ev.job[j].unload_trips > ev.job[j].retry_limit) begin
              fault_ev[j]    = 1'b1;
              log_ev[LogJob] = make_log(q.job[j].tag, unload_done_i.cb, UnitFault, FaultRetries);
            end
          end
          default: begin
            fault_ev[j] = 1'b1;
            log_ev[LogUnload] =
              make_log(q.job[j].tag, unload_done_i.cb, UnitCrc, unload_done_i.kind);
          end
        endcase
      end
    end
  end

  mnc_fault_issue #(
    .Cfg(Cfg)
  ) u_issue (
    .state_i(ev),
    .voted_i(q),
    .state_o(issued)
  );

  always_comb begin
    logic                 j;
    logic                 sl;
    logic                 h;
    logic                 found;
    logic                 slot_done;
    logic [WdogWidth-1:0] wdog_limit;

    d          = issued;
    fault_req  = fault_ev;
    log_req    = log_ev;
    j          = 1'b0;
    sl         = 1'b0;
    h          = 1'b0;
    found      = 1'b0;
    slot_done  = 1'b0;

    // stage watchdogs, with the limit of the oldest running job
    wdog_limit = q.job[q.oldest_job].wdog_limit;
    if (q.job[q.oldest_job].phase != JobRun) begin
      wdog_limit = q.job[!q.oldest_job].wdog_limit;
    end
    counting[StageLoad] = q.load_pres.valid;
    counting[StageDec] = q.dec_pres.valid;
    counting[StageWb] = q.wb_pres.valid;
    counting[StageUnload] = q.unload_pres.valid || q.unload_wait.valid || q.commit_valid
                         || (q.job[0].phase == JobRun && q.job[0].emit_pending != '0)
                         || (q.job[1].phase == JobRun && q.job[1].emit_pending != '0);
    for (int ss = 0; ss < NumSlots; ss++) begin
      for (int hh = 0; hh < NumHalves; hh++) begin
        if (q.slot[ss].phase == SlotLoad && q.slot[ss].block[hh].load_issued
            && !q.slot[ss].block[hh].loaded) begin
          counting[StageLoad] = 1'b1;
        end
      end
      if (q.slot[ss].phase == SlotDecode) begin
        counting[StageDec] = 1'b1;
      end
      for (int hh = 0; hh < NumHalves; hh++) begin
        if (q.slot[ss].phase != SlotFree && q.slot[ss].block[hh].wb_issued
            && !q.slot[ss].block[hh].wb_done) begin
          counting[StageWb] = 1'b1;
        end
      end
    end
    for (int st = 0; st < NumStages; st++) begin
      trip[st] = counting[st] && !progress[st] && wdog_limit != '0
              && q.wdog[st] + 1'b1 >= wdog_limit;
      if (!counting[st] || progress[st] || trip[st]) begin
        d.wdog[st] = '0;
      end else begin
        d.wdog[st] = q.wdog[st] + 1'b1;
      end
    end

    // a trip counts as a retry of the oldest block waiting in that stage
    if (trip[StageLoad] || trip[StageDec]) begin
      for (int st = StageLoad; st <= StageDec; st++) begin
        if (trip[st]) begin
          found = 1'b0;
          for (int k = 0; k < NumSlots * NumHalves; k++) begin
            sl = (k / NumHalves == 0) ? d.older_slot : !d.older_slot;
            h  = 1'((k % NumHalves) != 0);
            if (!found && d.slot[sl].block[h].valid
                && ((st == StageLoad && d.slot[sl].phase == SlotLoad && !d.slot[sl].block[h].loaded)
                    || (st == StageDec && d.slot[sl].phase == SlotDecode
                        && !d.slot[sl].block[h].committed))) begin
              found = 1'b1;
              j = d.slot[sl].block[h].job;
              d.slot[sl].block[h].retries = bump(d.slot[sl].block[h].retries);
              d.job[j].retries = bump(d.job[j].retries);
              log_req[(st==StageLoad)?LogLoad : LogDec] = make_log(
                d.job[j].tag,
                d.slot[sl].block[h].cb,
                (st == StageLoad) ? UnitRatrec : UnitDec,
                FaultWatchdog
              );
              if (d.slot[sl].block[h].retries > d.job[j].retry_limit) begin
                fault_req[j] = 1'b1;
                log_req[LogJob] =
                  make_log(d.job[j].tag, d.slot[sl].block[h].cb, UnitFault, FaultRetries);
              end
            end
          end
        end
      end
    end

    if (trip[StageWb]) begin
      found = 1'b0;
      for (int k = 0; k < NumSlots * NumHalves; k++) begin
        sl = (k / NumHalves == 0) ? d.older_slot : !d.older_slot;
        h  = 1'((k % NumHalves) != 0);
        if (!found && d.slot[sl].phase != SlotFree && d.slot[sl].block[h].valid
            && !d.slot[sl].block[h].wb_done
            && (d.slot[sl].block[h].wb_issued
                || (d.wb_pres.valid && d.wb_pres.slot == sl && d.wb_pres.half == h))) begin
          found = 1'b1;
          j = d.slot[sl].block[h].job;
          d.slot[sl].block[h].retries = bump(d.slot[sl].block[h].retries);
          d.job[j].retries = bump(d.job[j].retries);
          log_req[LogWb] =
            make_log(d.job[j].tag, d.slot[sl].block[h].cb, UnitRatrec, FaultWatchdog);
          if (d.slot[sl].block[h].retries > d.job[j].retry_limit) begin
            fault_req[j] = 1'b1;
            log_req[LogJob] =
              make_log(d.job[j].tag, d.slot[sl].block[h].cb, UnitFault, FaultRetries);
          end
        end
      end
    end

    if (trip[StageUnload]) begin
      j = d.oldest_job;
      if (d.job[j].phase != JobRun) begin
        j = !j;
      end
      if (d.job[j].phase == JobRun) begin
        d.job[j].retries      = bump(d.job[j].retries);
        d.job[j].unload_trips = bump(d.job[j].unload_trips);
        log_req[LogUnload]    = make_log(d.job[j].tag, CbNone, UnitCrc, FaultWatchdog);
        if (d.job[j].unload_trips > d.job[j].retry_limit) begin
          fault_req[j]    = 1'b1;
          log_req[LogJob] = make_log(d.job[j].tag, CbNone, UnitFault, FaultRetries);
        end
      end
    end

    // error events of the units
    for (int k = 0; k < NumErrSrcs; k++) begin
      if (err_i[k].valid && d.job[err_i[k].job].phase != JobIdle) begin
        j = err_i[k].job;
        if (err_i[k].corrected) begin
          d.job[j].corrected = bump(d.job[j].corrected);
        end
        if (err_i[k].uncorrectable) begin
          d.job[j].uncorrectable = bump(d.job[j].uncorrectable);
          log_req[LogErr+k] =
            make_log(d.job[j].tag, CbNone, mnc_unit_e'(4'(UnitDma) + 4'(k)), err_i[k].kind);
        end
      end
    end

    // masked upsets of this state
    if (tmr_mismatch) begin
      j = d.oldest_job;
      if (d.job[j].phase != JobIdle) begin
        d.job[j].corrected = bump(d.job[j].corrected);
      end
      if (!log_req[LogJob].valid) begin
        log_req[LogJob] = make_log(d.job[j].tag, CbNone, UnitFault, FaultTmr);
        log_req[LogJob].entry.tag = '0;
      end
    end

    // halt
    if (halt_clear_i) begin
      d.halted = 1'b0;
    end

    // job faults
    for (int jj = 0; jj < NumJobs; jj++) begin
      if (fault_req[jj] && d.job[jj].phase == JobRun) begin
        d.job[jj].phase        = JobAbort;
        d.job[jj].status_fixed = 1'b1;
        d.job[jj].status       = StatusFault;
        d.job[jj].abort_age    = '0;
        d.halted               = 1'b1;
      end
    end

    // the halt also ends a later job in flight that combines or fences, because it may be
    // waiting on the faulted job's incomplete regions
    for (int jj = 0; jj < NumJobs; jj++) begin
      j = 1'(jj);
      if (d.job[j].phase == JobAbort && q.job[j].phase == JobRun && q.oldest_job == j
          && d.job[!j].phase inside {JobDivide, JobRun}
          && (d.job[!j].harq_combine || d.job[!j].fence)) begin
        d.job[!j].phase        = JobAbort;
        d.job[!j].status_fixed = 1'b1;
        d.job[!j].status       = StatusAborted;
        d.job[!j].abort_age    = '0;
      end
    end

    // an aborted job withdraws its waiting commands and frees its slots and buffers, from the
    // first cycle in which the units see the abort, because a unit may check that a command
    // stays valid until then
    for (int jj = 0; jj < NumJobs; jj++) begin
      if (q.job[jj].phase == JobAbort && d.job[jj].phase == JobAbort) begin
        if (d.job[jj].abort_age != '1) begin
          d.job[jj].abort_age = d.job[jj].abort_age + 1'b1;
        end
        if (d.load_pres.valid && d.slot[d.load_pres.slot].block[0].job == 1'(jj)) begin
          d.load_pres.valid = 1'b0;
        end
        if (d.wb_pres.valid && d.slot[d.wb_pres.slot].block[0].job == 1'(jj)) begin
          d.wb_pres.valid = 1'b0;
        end
        if (d.dec_pres.valid && d.slot[d.dec_pres.slot].block[0].job == 1'(jj)) begin
          d.dec_pres.valid = 1'b0;
        end
        if (d.unload_pres.valid && d.slot[d.unload_pres.slot].block[0].job == 1'(jj)) begin
          d.unload_pres.valid = 1'b0;
        end
        if (d.unload_wait.valid && d.slot[d.unload_wait.slot].block[0].job == 1'(jj)) begin
          d.unload_wait.valid = 1'b0;
        end
        if (d.commit_valid && d.commit.job == 1'(jj)) begin
          d.commit_valid = 1'b0;
        end
        for (int ss = 0; ss < NumSlots; ss++) begin
          if (d.slot[ss].phase != SlotFree && d.slot[ss].block[0].job == 1'(jj)) begin
            d.slot[ss] = '0;
          end
          for (int hh = 0; hh < NumHalves; hh++) begin
            if (d.hd_job[ss][hh] == 1'(jj)) begin
              d.hd_pending[ss][hh] = 1'b0;
            end
          end
        end
        // the units need a cycle to see the abort before their idle flag counts
        if (q.job[jj].phase == JobAbort && q.job[jj].abort_age == '1 && idle_job_i[jj]) begin
          d.job[jj].phase = JobPost;
        end
      end
    end

    // finished jobs, with every write-back answered
    for (int jj = 0; jj < NumJobs; jj++) begin
      slot_done = 1'b1;
      for (int ss = 0; ss < NumSlots; ss++) begin
        if (d.slot[ss].phase != SlotFree && d.slot[ss].block[0].job == 1'(jj)) begin
          slot_done = 1'b0;
        end
      end
      if (d.job[jj].phase == JobRun && d.job[jj].next_cb == d.job[jj].num_cb
          && d.job[jj].final_count == d.job[jj].num_cb && d.job[jj].out_done && slot_done) begin
        d.job[jj].phase = JobPost;
      end
    end

    // the older slot pointer follows the oldest occupied slot
    if (d.slot[d.older_slot].phase == SlotFree && d.slot[!d.older_slot].phase != SlotFree) begin
      d.older_slot = !d.older_slot;
    end

    // the held store range starts at the first block not yet written back, and it stays put
    // once the job is aborted
    for (int jj = 0; jj < NumJobs; jj++) begin
      if (q.job[jj].phase == JobRun) begin
        found = 1'b0;
        d.job[jj].harq_held    = d.job[jj].next_harq;
        d.job[jj].harq_open_cb = d.job[jj].next_cb;
        for (int k = 0; k < NumSlots * NumHalves; k++) begin
          sl = (k / NumHalves == 0) ? d.older_slot : !d.older_slot;
          h  = 1'((k % NumHalves) != 0);
          if (!found && d.slot[sl].phase != SlotFree && d.slot[sl].block[h].valid
              && d.slot[sl].block[h].job == 1'(jj) && !d.slot[sl].block[h].wb_done) begin
            found                  = 1'b1;
            d.job[jj].harq_held    = d.slot[sl].block[h].harq_addr;
            d.job[jj].harq_open_cb = d.slot[sl].block[h].cb;
          end
        end
      end
    end

    // log requests wait in their own entry
    for (int i = 0; i < NumLogSrcs; i++) begin
      if (log_req[i].valid && !d.log_pend[i].valid) begin
        d.log_pend[i] = log_req[i];
      end
    end
  end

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

  // a command may be withdrawn only while its job is aborted
  a_load_cmd_stable: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    load_cmd_valid_o && !load_cmd_ready_i && abort_job_o == '0
    |=> (load_cmd_valid_o && $stable(load_cmd_o)) || abort_job_o != '0);
  a_dec_cmd_stable: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    dec_cmd_valid_o && !dec_cmd_ready_i && abort_job_o == '0
    |=> (dec_cmd_valid_o && $stable(dec_cmd_o)) || abort_job_o != '0);
  a_unload_cmd_stable: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    unload_cmd_valid_o && !unload_cmd_ready_i && abort_job_o == '0
    |=> (unload_cmd_valid_o && $stable(unload_cmd_o)) || abort_job_o != '0);
  a_commit_stable: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    commit_valid_o && !commit_ready_i && abort_job_o == '0
    |=> (commit_valid_o && $stable(commit_o)) || abort_job_o != '0);
  a_record_stable: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    record_valid_o && !record_ready_i |=> record_valid_o && $stable(record_o));
  a_wb_cmd_stable: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    wb_cmd_valid_o && !wb_cmd_ready_i && abort_job_o == '0
    |=> (wb_cmd_valid_o && $stable(wb_cmd_o)) || abort_job_o != '0);
  a_wb_only_stored: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    wb_cmd_valid_o |-> wb_cmd_o.harq_store);
  // a combining load of the later job never meets the earlier job's held store range
  a_load_after_store: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    load_cmd_valid_o && load_cmd_o.harq_combine && q.job[load_cmd_o.job].phase == JobRun
    |-> !harq_blocked(q, load_cmd_o.job, load_cmd_o.harq_addr, load_cmd_o.ncb, 1'b0));
  a_wb_after_store: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    wb_cmd_valid_o && q.job[wb_cmd_o.job].phase == JobRun
    |-> !harq_blocked(q, wb_cmd_o.job, wb_cmd_o.harq_addr, wb_cmd_o.ncb, 1'b1));
  a_hd_buffers_distinct: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    q.slot[0].phase inside {SlotDecode, SlotDecoded} && q.slot[1].phase inside {SlotDecode, SlotDecoded}
    |-> q.slot[0].hd_buf != q.slot[1].hd_buf);
  a_dispatch_gated: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    dispatch |-> ctrl_i.enable && ctrl_i.cfg_ok && sched_ready_i);
  a_abort_held_0: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    abort_job_o[0] && !idle_job_i[0] |=> abort_job_o[0]);
  a_abort_held_1: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    abort_job_o[1] && !idle_job_i[1] |=> abort_job_o[1]);
  a_halt_after_fault: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    $rose(abort_job_o[0]) || $rose(abort_job_o[1]) |-> halted_o);
  a_unload_in_order: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    unload_cmd_valid_o |-> !q.unload_wait.valid && !q.commit_valid);

  initial begin
    assert (Cfg.RingDepth >= NumJobs)
    else $fatal(1, "ring too small for the jobs in flight");
    assert (NumErrSrcs <= MaxErrSrcs)
    else $fatal(1, "error sources beyond the crc unit have no unit code");
  end
`endif
  // verilog_format: on

endmodule
