module mnc_fault_events
  import mnc_pkg::*;
  import mnc_fault_pkg::*;
(
  input  state_t                                state_i,
  input  logic                                  dispatch_i,
  input  job_t                                  disp_job_i,
  input  logic                                  disp_lost_i,
  input  logic                                  disp_ok_i,
  input  logic                                  disp_ordered_i,
  input  logic                                  record_post_i,
  input  logic                                  load_cmd_taken_i,
  input  logic                                  load_done_valid_i,
  input  mnc_load_done_t                        load_done_i,
  input  logic                                  wb_cmd_taken_i,
  input  logic                                  wb_done_valid_i,
  input  mnc_load_done_t                        wb_done_i,
  input  logic                                  dec_cmd_taken_i,
  input  logic                                  dec_done_valid_i,
  input  mnc_dec_done_t                         dec_done_i,
  input  logic                                  unload_cmd_taken_i,
  input  logic                                  verdict_valid_i,
  input  mnc_verdict_t                          verdict_i,
  input  logic                                  commit_taken_i,
  input  logic                                  unload_done_valid_i,
  input  mnc_unload_done_t                      unload_done_i,
  output state_t                                state_o,
  output logic             [   NumJobs-1:0]      fault_o,
  output log_pend_t        [    LogErr-1:0]      log_o,
  output logic             [ NumStages-1:0]      progress_o,
  output logic             [   NumJobs-1:0][2:0] retry_o,
  output logic             [   NumJobs-1:0]      unload_last_o,
  output retry_count_t                          block_retry_o,
  output block_end_t                            block_end_o,
  output logic                                  tb_valid_o
);

  // the done records repeat fields that job control already holds, and the events read only
  // parts of the state
  /* verilator lint_off UNUSEDSIGNAL */
  state_t q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   unused_fields;

  assign q             = state_i;
  assign unused_fields = dec_done_i.dual ^ verdict_i.hd_buf ^ verdict_i.half
                      ^ unload_done_i.tb_crc_ok;

  // a verdict waits while a commit is waiting
  logic verdict_take;

  assign verdict_take = verdict_valid_i && !q.commit_valid;

  // The unload retry count of a job moves at most once a cycle, because a trip needs a cycle
  // without unload reports, so the next retry is judged from the voted count before its bump,
  // where a count saturated at 255 still lets it pass a RETRY_LIMIT of 255.
  logic [NumJobs-1:0] unload_last;

  always_comb begin
    for (int jj = 0; jj < NumJobs; jj++) begin
      unload_last[jj] = q.job[jj].unload_trips >= q.job[jj].retry_limit;
    end
  end

  assign unload_last_o = unload_last;

  state_t                          ev;
  logic      [   NumJobs-1:0]      fault_ev;
  log_pend_t [    LogErr-1:0]      log_ev;
  logic      [ NumStages-1:0]      progress;
  logic      [   NumJobs-1:0][2:0] retry_ev;
  block_end_t                      block_end;
  logic                            tb_valid;
  retry_count_t                    block_retry;

  // The retries of a cycle are marked per report and counted after the reports, so the counts
  // take no chain of increments through the report logic.
  localparam int unsigned RetryLoad = 0;
  localparam int unsigned RetryWb = 1;
  localparam int unsigned RetryDec = 2;
  localparam int unsigned RetryVerdict = 3;
  localparam int unsigned RetryUnload = 4;
  localparam int unsigned NumRetryReports = 5;

  logic [NumRetryReports-1:0][NumJobs-1:0]                 job_retried;
  logic [NumRetryReports-1:0][NumSlots-1:0][NumHalves-1:0] block_retried;

  always_comb begin
    logic [2:0] count;
    for (int jj = 0; jj < NumJobs; jj++) begin
      count = '0;
      for (int rr = 0; rr < NumRetryReports; rr++) begin
        count = count + 3'(job_retried[rr][jj]);
      end
      retry_ev[jj] = count;
    end
    // the block counts are summed as a tree, because they follow the report matches
    for (int ss = 0; ss < NumSlots; ss++) begin
      for (int hh = 0; hh < NumHalves; hh++) begin
        count = (3'(block_retried[RetryLoad][ss][hh]) + 3'(block_retried[RetryWb][ss][hh]))
              + (3'(block_retried[RetryDec][ss][hh]) + 3'(block_retried[RetryVerdict][ss][hh]))
              + 3'(block_retried[RetryUnload][ss][hh]);
        block_retry[ss][hh] = count[1:0];
      end
    end
  end

  assign state_o     = ev;
  assign fault_o     = fault_ev;
  assign log_o       = log_ev;
  assign progress_o  = progress;
  assign retry_o     = retry_ev;
  assign block_end_o = block_end;
  assign tb_valid_o  = tb_valid;
  assign block_retry_o = block_retry;

  always_comb begin
    logic                 j;
    logic                 sl;
    logic                 h;
    logic [  CbWidth-1:0] cb;

    ev        = q;
    fault_ev  = '0;
    log_ev    = '0;
    job_retried = '0;
    block_end = '0;
    block_retried = '0;
    tb_valid  = 1'b0;
    progress = '0;
    j        = 1'b0;
    sl       = 1'b0;
    h        = 1'b0;
    cb       = '0;

    // record post
    if (record_post_i) begin
      ev.job[q.oldest_job] = '0;
      ev.oldest_job        = !q.oldest_job;
    end

    // dispatch
    if (dispatch_i) begin
      j                      = q.next_job;
      ev.next_job            = !q.next_job;
      ev.job[j]              = disp_job_i;
      ev.job[j].phase        = JobPost;
      ev.job[j].status_fixed = 1'b1;
      ev.job[j].harq_store   = 1'b0;
      if (disp_lost_i) begin
        ev.job[j].status = StatusDescLost;
        log_ev[LogJob]   = make_log(ev.job[j].tag, CbNone, UnitRegs, FaultDescLost);
      end else if ((q.halted || q.fault_pend != '0) && disp_ordered_i) begin
        ev.job[j].status = StatusAborted;
      end else if (!disp_ok_i) begin
        ev.job[j].status = StatusInvalid;
      end else begin
        ev.job[j].phase        = JobDivide;
        ev.job[j].status_fixed = 1'b0;
        ev.job[j].harq_store   = disp_job_i.harq_store;
      end
    end

    // k0 by restoring division, one quotient bit a cycle, with the divisor of each step held
    // in the job context
    for (int jj = 0; jj < NumJobs; jj++) begin
      if (q.job[jj].phase == JobDivide) begin
        if (q.job[jj].div_rem >= q.job[jj].div_value) begin
          ev.job[jj].div_rem = q.job[jj].div_rem - q.job[jj].div_value;
          ev.job[jj].k0      = q.job[jj].k0 + (NcbWidth'(q.job[jj].zc) << q.job[jj].div_step);
        end
        ev.job[jj].div_value = q.job[jj].div_value >> 1;
        ev.job[jj].div_step  = q.job[jj].div_step - 1'b1;
        if (q.job[jj].div_step == '0) begin
          ev.job[jj].phase = JobRun;
        end
      end
    end

    // load stream
    if (q.load_pres.valid && load_cmd_taken_i) begin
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
            block_retried[RetryLoad][sl][h] = 1'b1;
            job_retried[RetryLoad][j] = 1'b1;
            log_ev[LogLoad] = make_log(q.job[j].tag, cb, UnitRatrec, load_done_i.kind);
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
    if (q.wb_pres.valid && wb_cmd_taken_i) begin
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
            block_retried[RetryWb][sl][h] = 1'b1;
            job_retried[RetryWb][j] = 1'b1;
            log_ev[LogWb] = make_log(q.job[j].tag, cb, UnitRatrec, wb_done_i.kind);
          end
          default: begin
            fault_ev[j]   = 1'b1;
            log_ev[LogWb] = make_log(q.job[j].tag, cb, UnitRatrec, wb_done_i.kind);
          end
        endcase
      end
    end

    // decode stream
    if (q.dec_pres.valid && dec_cmd_taken_i) begin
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
            job_retried[RetryDec][j] = 1'b1;
            // an uncorrectable channel word needs the slot loaded again
            ev.slot[sl].phase = (dec_done_i.kind == FaultEccUncorr) ? SlotLoad : SlotReady;
            for (int hh = 0; hh < NumHalves; hh++) begin
              if (ev.slot[sl].block[hh].valid && !ev.slot[sl].block[hh].committed) begin
                ev.hd_pending[ev.slot[sl].hd_buf][hh] = 1'b0;
                block_retried[RetryDec][sl][hh] = 1'b1;
                if (dec_done_i.kind == FaultEccUncorr) begin
                  ev.slot[sl].block[hh].load_issued = 1'b0;
                  ev.slot[sl].block[hh].loaded      = 1'b0;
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
    if (q.unload_pres.valid && unload_cmd_taken_i) begin
      progress[StageUnload] = 1'b1;
      ev.unload_pres.valid  = 1'b0;
      ev.unload_wait        = q.unload_pres;
      if (q.job[q.slot[q.unload_pres.slot].block[q.unload_pres.half].job].phase != JobRun) begin
        ev.unload_wait.valid = 1'b0;
      end
    end

    if (verdict_take) begin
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
          job_retried[RetryVerdict][j] = 1'b1;
          block_retried[RetryVerdict][sl][h] = 1'b1;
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
        end else begin
          ev.commit_valid = 1'b1;
          ev.slot[sl].block[h].committed = 1'b1;
          ev.job[j].final_count = q.job[j].final_count + 1'b1;
          ev.job[j].emit_pending = q.job[j].emit_pending + 1'b1;
          block_end = '{
            valid: 1'b1,
            job: j,
            cb: cb,
            iters: q.slot[sl].block[h].iters,
            converged: q.slot[sl].block[h].converged,
            crc_ok: verdict_i.cb_crc_ok
          };
        end
      end
    end

    if (q.commit_valid && commit_taken_i) begin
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
              ev.job[j].out_done = 1'b1;
              tb_valid           = 1'b1;
            end
          end
          StageRetry: begin
            // the output stage repeats the block from its checkpoint and reports again
            job_retried[RetryUnload][j] = 1'b1;
            ev.job[j].unload_trips = bump(q.job[j].unload_trips);
            log_ev[LogUnload] =
              make_log(q.job[j].tag, unload_done_i.cb, UnitCrc, unload_done_i.kind);
            if (unload_last[j]) begin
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

endmodule
