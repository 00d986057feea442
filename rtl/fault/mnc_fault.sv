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
  input  logic                              desc_pending_i,
  output logic                              desc_req_o,
  input  logic                              desc_valid_i,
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
  output logic                              tbin_cmd_valid_o,
  input  logic                              tbin_cmd_ready_i,
  output mnc_blk_cmd_t                      tbin_cmd_o,
  input  logic                              tbin_done_valid_i,
  output logic                              tbin_done_ready_o,
  input  mnc_load_done_t                    tbin_done_i,
  output logic                              enc_cmd_valid_o,
  input  logic                              enc_cmd_ready_i,
  output mnc_blk_cmd_t                      enc_cmd_o,
  input  logic                              enc_done_valid_i,
  output logic                              enc_done_ready_o,
  input  mnc_load_done_t                    enc_done_i,
  output logic                              rm_cmd_valid_o,
  input  logic                              rm_cmd_ready_i,
  output mnc_blk_cmd_t                      rm_cmd_o,
  input  logic                              rm_done_valid_i,
  output logic                              rm_done_ready_o,
  input  mnc_unload_done_t                  rm_done_i,
  output logic             [           1:0] abort_job_o,
  input  logic             [           1:0] idle_job_i,
  input  mnc_err_t         [NumErrSrcs-1:0] err_i
);

  localparam int unsigned LogEnc = LogErr + NumErrSrcs;
  localparam int unsigned NumLogs = LogEnc + (Cfg.HasEncoder ? NumEncStages : 0);

  state_t q;
  state_t d;
  logic   tmr_mismatch;
  logic   wdog_mismatch;
  logic   log_mismatch;
  logic   stats_mismatch;
  logic   upset;
  logic   upset_job;
  logic   record_post;

  job_stats_t [NumJobs-1:0] stats;
  logic       [NumJobs-1:0] stats_settled;
  logic       [NumJobs-1:0] stats_clear;
  logic       [NumJobs-1:0] stats_counting;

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

  // descriptor fetch and checks
  logic dispatch;
  job_t disp_job;
  logic disp_lost;
  logic disp_ok;
  logic disp_ordered;
  logic disp_busy;
  logic disp_mismatch;
  logic jobs_busy;

  mnc_fault_dispatch #(
    .Cfg(Cfg)
  ) u_dispatch (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctrl_i        (ctrl_i),
    .sched_ready_i (sched_ready_i),
    .job_free_i    (q.job[q.next_job].phase == JobIdle),
    .desc_pending_i(desc_pending_i),
    .desc_req_o    (desc_req_o),
    .desc_valid_i  (desc_valid_i),
    .desc_i        (desc_i),
    .dispatch_o    (dispatch),
    .job_o         (disp_job),
    .lost_o        (disp_lost),
    .desc_ok_o     (disp_ok),
    .ordered_o     (disp_ordered),
    .busy_o        (disp_busy),
    .tmr_mismatch_o(disp_mismatch)
  );

  assign busy_o = jobs_busy || disp_busy;

  // normalization and schedule settings belong to the decoder, and the done records repeat
  // fields that job control already holds
  logic unused_fields;
  assign unused_fields = (^ctrl_i.alpha) ^ (^ctrl_i.thresh) ^ (^ctrl_i.sched_base);

  assign load_done_ready_o = 1'b1;
  assign wb_done_ready_o = 1'b1;
  assign dec_done_ready_o = 1'b1;
  assign unload_done_ready_o = 1'b1;

  // outputs of the voted state
  logic load_pres;
  logic wb_pres;
  logic dec_pres;
  logic unload_pres;
  logic commit_pres;
  logic record_pres;

  mnc_fault_out u_out (
    .state_i           (q),
    .stats_i           (stats),
    .stats_settled_i   (stats_settled),
    .load_cmd_valid_o  (load_pres),
    .load_cmd_o        (load_cmd_o),
    .wb_cmd_valid_o    (wb_pres),
    .wb_cmd_o          (wb_cmd_o),
    .dec_cmd_valid_o   (dec_pres),
    .dec_cmd_o         (dec_cmd_o),
    .unload_cmd_valid_o(unload_pres),
    .unload_cmd_o      (unload_cmd_o),
    .commit_valid_o    (commit_pres),
    .commit_o          (commit_o),
    .record_valid_o    (record_pres),
    .record_o          (record_o),
    .abort_job_o       (abort_job_o),
    .halted_o          (halted_o),
    .busy_o            (jobs_busy)
  );

  // Handshakes and stage reports are registered at the boundary, so no path runs from another
  // unit into the sequencing state. Every report and handshake is seen one cycle late.
  logic             load_taken;
  logic             wb_taken;
  logic             dec_taken;
  logic             unload_taken;
  logic             commit_taken;
  logic             load_done_valid;
  mnc_load_done_t   load_done;
  logic             wb_done_valid;
  mnc_load_done_t   wb_done;
  logic             dec_done_valid;
  mnc_dec_done_t    dec_done;
  logic             unload_done_valid;
  mnc_unload_done_t unload_done;
  logic             verdict_valid;
  mnc_verdict_t     verdict;
  logic             ports_mismatch;

  mnc_fault_ports u_ports (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .load_pres_i        (load_pres),
    .load_cmd_valid_o   (load_cmd_valid_o),
    .load_cmd_ready_i   (load_cmd_ready_i),
    .load_taken_o       (load_taken),
    .wb_pres_i          (wb_pres),
    .wb_cmd_valid_o     (wb_cmd_valid_o),
    .wb_cmd_ready_i     (wb_cmd_ready_i),
    .wb_taken_o         (wb_taken),
    .dec_pres_i         (dec_pres),
    .dec_cmd_valid_o    (dec_cmd_valid_o),
    .dec_cmd_ready_i    (dec_cmd_ready_i),
    .dec_taken_o        (dec_taken),
    .unload_pres_i      (unload_pres),
    .unload_cmd_valid_o (unload_cmd_valid_o),
    .unload_cmd_ready_i (unload_cmd_ready_i),
    .unload_taken_o     (unload_taken),
    .commit_pres_i      (commit_pres),
    .commit_valid_o     (commit_valid_o),
    .commit_ready_i     (commit_ready_i),
    .commit_taken_o     (commit_taken),
    .record_pres_i      (record_pres),
    .record_valid_o     (record_valid_o),
    .record_ready_i     (record_ready_i),
    .record_taken_o     (record_post),
    .load_done_valid_i  (load_done_valid_i),
    .load_done_i        (load_done_i),
    .load_done_valid_o  (load_done_valid),
    .load_done_o        (load_done),
    .wb_done_valid_i    (wb_done_valid_i),
    .wb_done_i          (wb_done_i),
    .wb_done_valid_o    (wb_done_valid),
    .wb_done_o          (wb_done),
    .dec_done_valid_i   (dec_done_valid_i),
    .dec_done_i         (dec_done_i),
    .dec_done_valid_o   (dec_done_valid),
    .dec_done_o         (dec_done),
    .unload_done_valid_i(unload_done_valid_i),
    .unload_done_i      (unload_done_i),
    .unload_done_valid_o(unload_done_valid),
    .unload_done_o      (unload_done),
    .verdict_valid_i    (verdict_valid_i),
    .verdict_ready_o    (verdict_ready_o),
    .verdict_i          (verdict_i),
    .verdict_take_i     (verdict_valid && !q.commit_valid),
    .verdict_valid_o    (verdict_valid),
    .verdict_o          (verdict),
    .tmr_mismatch_o     (ports_mismatch)
  );

  // a block waiting in a stage, as the watchdog of that stage sees it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic trip_waiting(state_t state, int unsigned stage, logic slot, logic half);
    block_t block;
    block = state.slot[slot].block[half];
    case (stage)
      StageLoad: return block.valid && state.slot[slot].phase == SlotLoad && !block.loaded;
      StageDec:  return block.valid && state.slot[slot].phase == SlotDecode && !block.committed;
      StageWb:
      return block.valid && state.slot[slot].phase != SlotFree && !block.wb_done
          && (block.wb_issued || (state.wb_pres.valid && state.wb_pres.slot == slot
                                  && state.wb_pres.half == half));
      default:   return 1'b0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int unsigned trip_log(int unsigned stage);
    case (stage)
      StageLoad: return LogLoad;
      StageDec:  return LogDec;
      default:   return LogWb;
    endcase
  endfunction

  // next state, from the stage events, then slot allocation and command issue, then the rest
  state_t                     ev;
  state_t                     issued;
  logic      [  NumSlots-1:0] slot_new;
  logic      [  NumSlots-1:0] slot_free;
  logic      [   NumJobs-1:0] fault_ev;
  log_pend_t [    LogErr-1:0] log_ev;
  logic      [   NumJobs-1:0] fault_req;
  // the decode-only build leaves the encode entries empty
  /* verilator lint_off UNUSEDSIGNAL */
  log_pend_t [LogEnc+NumEncStages-1:0] log_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [   NumJobs-1:0][2:0] retry_ev;
  logic      [   NumJobs-1:0][2:0] retry_trip;
  logic      [   NumJobs-1:0]      unload_last;
  retry_count_t               block_retry_ev;
  retry_count_t               trip_retry;
  block_end_t                 block_end;
  logic                       tb_valid;
  logic      [ NumStages-1:0] progress;
  logic      [ NumStages-1:0] counting;
  logic      [ NumStages-1:0] trip;

  mnc_fault_events u_events (
    .state_i            (q),
    .dispatch_i         (dispatch),
    .disp_job_i         (disp_job),
    .disp_lost_i        (disp_lost),
    .disp_ok_i          (disp_ok),
    .disp_ordered_i     (disp_ordered),
    .record_post_i      (record_post),
    .load_cmd_taken_i   (load_taken),
    .load_done_valid_i  (load_done_valid),
    .load_done_i        (load_done),
    .wb_cmd_taken_i     (wb_taken),
    .wb_done_valid_i    (wb_done_valid),
    .wb_done_i          (wb_done),
    .dec_cmd_taken_i    (dec_taken),
    .dec_done_valid_i   (dec_done_valid),
    .dec_done_i         (dec_done),
    .unload_cmd_taken_i (unload_taken),
    .verdict_valid_i    (verdict_valid),
    .verdict_i          (verdict),
    .commit_taken_i     (commit_taken),
    .unload_done_valid_i(unload_done_valid),
    .unload_done_i      (unload_done),
    .state_o            (ev),
    .fault_o            (fault_ev),
    .log_o              (log_ev),
    .progress_o         (progress),
    .retry_o            (retry_ev),
    .unload_last_o      (unload_last),
    .block_retry_o      (block_retry_ev),
    .block_end_o        (block_end),
    .tb_valid_o         (tb_valid)
  );

  mnc_fault_issue #(
    .Cfg(Cfg)
  ) u_issue (
    .state_i    (ev),
    .voted_i    (q),
    .state_o    (issued),
    .slot_new_o (slot_new),
    .slot_free_o(slot_free)
  );

  // Stage watchdogs, with the limit of the oldest running job. Only the events of dispatch and
  // record post write a job's limit, so the limits after the events are those of the next cycle.
  logic                              wdog_job;
  logic [NumJobs-1:0][WdogWidth-1:0] wdog_limit;
  logic [NumJobs-1:0][WdogWidth-1:0] wdog_next_limit;

  always_comb begin
    wdog_job = q.oldest_job;
    if (q.job[q.oldest_job].phase != JobRun) begin
      wdog_job = !q.oldest_job;
    end
    for (int jj = 0; jj < NumJobs; jj++) begin
      wdog_limit[jj]      = q.job[jj].wdog_limit;
      wdog_next_limit[jj] = ev.job[jj].wdog_limit;
    end
  end

  // encode jobs, sequenced apart from the decode slots
  logic      [     NumJobs-1:0]      enc_finish;
  logic      [     NumJobs-1:0]      enc_fault;
  logic      [     NumJobs-1:0]      enc_fail;
  logic      [     CbWidth-1:0]      enc_fail_cb;
  logic      [     NumJobs-1:0][2:0] enc_retry;
  log_pend_t [NumEncStages-1:0]      enc_log;
  log_pend_t                         enc_job_log;
  logic                              enc_mismatch;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic enc_job(job_t job);
    return Cfg.HasEncoder && job.op;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // a decode block between its slot allocation and its load_done
  logic dec_loading;

  always_comb begin
    dec_loading = 1'b0;
    for (int ss = 0; ss < NumSlots; ss++) begin
      for (int hh = 0; hh < NumHalves; hh++) begin
        if (q.slot[ss].phase == SlotLoad && q.slot[ss].block[hh].valid
            && !q.slot[ss].block[hh].loaded) begin
          dec_loading = 1'b1;
        end
      end
    end
  end

  if (Cfg.HasEncoder) begin : g_enc
    mnc_fault_enc u_enc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_i            (q.job),
      .next_limit_i     (wdog_next_limit),
      .oldest_job_i     (q.oldest_job),
      .dec_loading_i    (dec_loading),
      .tbin_cmd_valid_o (tbin_cmd_valid_o),
      .tbin_cmd_ready_i (tbin_cmd_ready_i),
      .tbin_cmd_o       (tbin_cmd_o),
      .tbin_done_valid_i(tbin_done_valid_i),
      .tbin_done_ready_o(tbin_done_ready_o),
      .tbin_done_i      (tbin_done_i),
      .enc_cmd_valid_o  (enc_cmd_valid_o),
      .enc_cmd_ready_i  (enc_cmd_ready_i),
      .enc_cmd_o        (enc_cmd_o),
      .enc_done_valid_i (enc_done_valid_i),
      .enc_done_ready_o (enc_done_ready_o),
      .enc_done_i       (enc_done_i),
      .rm_cmd_valid_o   (rm_cmd_valid_o),
      .rm_cmd_ready_i   (rm_cmd_ready_i),
      .rm_cmd_o         (rm_cmd_o),
      .rm_done_valid_i  (rm_done_valid_i),
      .rm_done_ready_o  (rm_done_ready_o),
      .rm_done_i        (rm_done_i),
      .finish_o         (enc_finish),
      .fault_o          (enc_fault),
      .fail_valid_o     (enc_fail),
      .fail_cb_o        (enc_fail_cb),
      .retry_o          (enc_retry),
      .log_o            (enc_log),
      .job_log_o        (enc_job_log),
      .tmr_mismatch_o   (enc_mismatch)
    );
  end else begin : g_no_enc
    assign tbin_cmd_valid_o  = 1'b0;
    assign tbin_cmd_o        = '0;
    assign tbin_done_ready_o = 1'b1;
    assign enc_cmd_valid_o   = 1'b0;
    assign enc_cmd_o         = '0;
    assign enc_done_ready_o  = 1'b1;
    assign rm_cmd_valid_o    = 1'b0;
    assign rm_cmd_o          = '0;
    assign rm_done_ready_o   = 1'b1;
    assign enc_finish        = '0;
    assign enc_fault         = '0;
    assign enc_fail          = '0;
    assign enc_fail_cb       = '0;
    assign enc_retry         = '0;
    assign enc_log           = '0;
    assign enc_job_log       = '0;
    assign enc_mismatch      = 1'b0;

    logic unused_enc;
    assign unused_enc = ^{tbin_cmd_ready_i, tbin_done_valid_i, tbin_done_i, enc_cmd_ready_i,
                          enc_done_valid_i, enc_done_i, rm_cmd_ready_i, rm_done_valid_i,
                          rm_done_i, dec_loading};
  end

  // stage activity for the watchdogs
  always_comb begin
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

  end

  // The retries of a cycle are added to the block counts in the next cycle, which keeps the
  // adders off the report path. A block that retried is not committed in the next cycle, so its
  // slot is neither released nor allocated then, and a slot that an abort frees takes no count.
  // The sum keeps its carry for the limit compare, because a count saturated at 255 would never
  // pass a RETRY_LIMIT of 255.
  logic [NumSlots-1:0][NumHalves-1:0][StatWidth:0] block_retries;

  always_comb begin
    for (int ss = 0; ss < NumSlots; ss++) begin
      for (int hh = 0; hh < NumHalves; hh++) begin
        block_retries[ss][hh] = {1'b0, q.slot[ss].block[hh].retries};
        if (q.slot[ss].phase != SlotFree && q.slot[ss].block[hh].valid) begin
          block_retries[ss][hh] = {1'b0, q.slot[ss].block[hh].retries}
                               + (StatWidth + 1)'(q.retry_pend[ss][hh])
                               + (StatWidth + 1)'(q.trip_pend[ss][hh]);
        end
      end
    end
  end

  // The slots that an abort clears are found in the voted state. A slot that is released or
  // allocated in this cycle is left to the allocation, because a new slot never belongs to a job
  // in abort, and the stage events never free or occupy a slot.
  logic [NumSlots-1:0][NumJobs-1:0] abort_slot;

  always_comb begin
    for (int ss = 0; ss < NumSlots; ss++) begin
      for (int jj = 0; jj < NumJobs; jj++) begin
        abort_slot[ss][jj] = q.job[jj].phase == JobAbort && q.slot[ss].phase != SlotFree
                          && q.slot[ss].block[0].job == 1'(jj) && !slot_new[ss];
      end
    end
  end

  always_comb begin
    logic                j;
    logic                sl;
    logic                h;
    logic                found;
    logic                slot_done;
    logic [NumSlots-1:0] free_after;

    d          = issued;
    fault_req  = fault_ev | enc_fault;
    log_req    = '0;
    log_req[LogErr-1:0] = log_ev;
    retry_trip = '0;
    trip_retry = '0;
    upset      = 1'b0;
    j          = 1'b0;
    sl         = 1'b0;
    h          = 1'b0;
    found      = 1'b0;
    slot_done  = 1'b0;

    // A trip counts as a retry of the oldest block waiting in that stage, found in the voted
    // state. A trip needs a cycle without reports of its stage, and no other report ends the
    // wait of a block, so the block still waits after the events of this cycle.
    for (int st = StageLoad; st <= StageWb; st++) begin
      if (trip[st]) begin
        found = 1'b0;
        for (int k = 0; k < NumSlots * NumHalves; k++) begin
          if (!found && trip_waiting(q, st, (k / NumHalves == 0) ? q.older_slot : !q.older_slot,
                                     1'((k % NumHalves) != 0))) begin
            found = 1'b1;
            sl    = (k / NumHalves == 0) ? q.older_slot : !q.older_slot;
            h     = 1'((k % NumHalves) != 0);
          end
        end
        if (found) begin
          j = q.slot[sl].block[h].job;
          trip_retry[sl][h] = trip_retry[sl][h] + 1'b1;
          retry_trip[j] = retry_trip[j] + 1'b1;
          log_req[trip_log(st)] = make_log(
            q.job[j].tag,
            q.slot[sl].block[h].cb,
            (st == StageDec) ? UnitDec : UnitRatrec,
            FaultWatchdog
          );
        end
      end
    end

    // The retries of this cycle wait a cycle before they are added to the counts. The trips are
    // held apart from the stage reports, so that their increment stays off the report path.
    d.retry_pend = block_retry_ev;
    d.trip_pend  = trip_retry;
    for (int ss = 0; ss < NumSlots; ss++) begin
      for (int hh = 0; hh < NumHalves; hh++) begin
        if (!slot_new[ss]) begin
          d.slot[ss].block[hh].retries = saturate_count(block_retries[ss][hh]);
        end
      end
    end

    // A block past RETRY_LIMIT faults its job from the voted counts, a cycle after the retry,
    // which keeps the compares off the report path. Its slot cannot be released meanwhile.
    for (int k = 0; k < NumSlots * NumHalves; k++) begin
      sl = 1'(k / NumHalves);
      h  = 1'(k % NumHalves);
      j  = q.slot[sl].block[h].job;
      if (q.slot[sl].phase != SlotFree && q.slot[sl].block[h].valid
          && block_retries[sl][h] > {1'b0, q.job[j].retry_limit}
          && q.job[j].phase == JobRun && !q.fault_pend[j]) begin
        fault_req[j] = 1'b1;
        log_req[LogJob] =
          make_log(q.job[j].tag, q.slot[sl].block[h].cb, UnitFault, FaultRetries);
      end
    end

    // the unload stage charges the oldest running job of the voted state
    if (trip[StageUnload]) begin
      j = q.oldest_job;
      if (q.job[j].phase != JobRun || enc_job(q.job[j])) begin
        j = !j;
      end
      if (q.job[j].phase == JobRun && !enc_job(q.job[j])) begin
        retry_trip[j]         = retry_trip[j] + 1'b1;
        d.job[j].unload_trips = bump(q.job[j].unload_trips);
        log_req[LogUnload]    = make_log(q.job[j].tag, CbNone, UnitCrc, FaultWatchdog);
        if (unload_last[j]) begin
          fault_req[j]    = 1'b1;
          log_req[LogJob] = make_log(q.job[j].tag, CbNone, UnitFault, FaultRetries);
        end
      end
    end

    // Logged error events of the units, counted by the statistics. A job counts from its
    // dispatch until its record is taken, which the counting flags give without the events.
    for (int k = 0; k < NumErrSrcs; k++) begin
      if (err_i[k].valid && stats_counting[err_i[k].job] && err_i[k].uncorrectable) begin
        j = err_i[k].job;
        log_req[LogErr+k] = make_log(stats_clear[j] ? disp_job.tag : q.job[j].tag, CbNone,
                                     err_unit(k), err_i[k].kind);
      end
    end

    // encode stage events, and a retry limit only where the decode stages left the entry free
    log_req[LogEnc+:NumEncStages] = enc_log;
    if (!log_req[LogJob].valid) begin
      log_req[LogJob] = enc_job_log;
    end

    // masked upsets of this state
    if (tmr_mismatch || disp_mismatch || wdog_mismatch || log_mismatch || stats_mismatch
        || enc_mismatch || ports_mismatch) begin
      upset = 1'b1;
      if (!log_req[LogJob].valid) begin
        log_req[LogJob] = make_log('0, CbNone, UnitFault, FaultTmr);
      end
    end

    // halt
    if (halt_clear_i) begin
      d.halted = 1'b0;
    end

    // A fault takes effect in the cycle after its event, which keeps the retry counts and
    // report checks off the abort and slot release logic. The job cannot finish meanwhile.
    for (int jj = 0; jj < NumJobs; jj++) begin
      if (q.fault_pend[jj] && d.job[jj].phase == JobRun) begin
        d.job[jj].phase        = JobAbort;
        d.job[jj].status_fixed = 1'b1;
        d.job[jj].status       = StatusFault;
        d.job[jj].abort_age    = '0;
        d.halted               = 1'b1;
      end
      d.fault_pend[jj] = fault_req[jj] && d.job[jj].phase == JobRun;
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

    // An aborted job withdraws its waiting commands and frees its slots and buffers, from the
    // first cycle in which the units see the abort, because a unit may check that a command
    // stays valid until then. A command's slot is never new, so its owner is read from the
    // voted slots. Only a dispatch into the context can end the abort phase before this point,
    // and that is taken from the dispatch flag rather than the job state after the events.
    for (int jj = 0; jj < NumJobs; jj++) begin
      if (q.job[jj].phase == JobAbort && !stats_clear[jj]) begin
        if (q.job[jj].abort_age != '1) begin
          d.job[jj].abort_age = q.job[jj].abort_age + 1'b1;
        end
        if (d.load_pres.valid && q.slot[d.load_pres.slot].block[0].job == 1'(jj)) begin
          d.load_pres.valid = 1'b0;
        end
        if (d.wb_pres.valid && q.slot[d.wb_pres.slot].block[0].job == 1'(jj)) begin
          d.wb_pres.valid = 1'b0;
        end
        if (d.dec_pres.valid && q.slot[d.dec_pres.slot].block[0].job == 1'(jj)) begin
          d.dec_pres.valid = 1'b0;
        end
        if (d.unload_pres.valid && q.slot[d.unload_pres.slot].block[0].job == 1'(jj)) begin
          d.unload_pres.valid = 1'b0;
        end
        if (d.unload_wait.valid && q.slot[d.unload_wait.slot].block[0].job == 1'(jj)) begin
          d.unload_wait.valid = 1'b0;
        end
        if (d.commit_valid && d.commit.job == 1'(jj)) begin
          d.commit_valid = 1'b0;
        end
        for (int ss = 0; ss < NumSlots; ss++) begin
          if (abort_slot[ss][jj]) begin
            d.slot[ss] = '0;
          end
          for (int hh = 0; hh < NumHalves; hh++) begin
            if (d.hd_job[ss][hh] == 1'(jj)) begin
              d.hd_pending[ss][hh] = 1'b0;
            end
          end
        end
        // the units need a cycle to see the abort before their idle flag counts, and a unit
        // that stays busy past the job's watchdog limit is logged and left behind, so the
        // record still goes out
        if (q.job[jj].abort_age >= AgeWidth'(AbortMinAge)) begin
          if (idle_job_i[jj]) begin
            d.job[jj].phase = JobPost;
          end else if (q.job[jj].wdog_limit != '0 && q.job[jj].abort_age
                       >= AgeWidth'(AbortMinAge) + AgeWidth'(q.job[jj].wdog_limit)) begin
            d.job[jj].phase = JobPost;
            if (!log_req[LogJob].valid) begin
              log_req[LogJob] = make_log(q.job[jj].tag, CbNone, UnitFault, FaultWatchdog);
            end
          end
        end
      end
    end

    // A job finishes once the voted state shows every block committed, every write-back
    // answered and its slots released, a cycle after the last of these events, which keeps
    // the stage reports off the job phase.
    for (int jj = 0; jj < NumJobs; jj++) begin
      slot_done = 1'b1;
      for (int ss = 0; ss < NumSlots; ss++) begin
        if (q.slot[ss].phase != SlotFree && q.slot[ss].block[0].job == 1'(jj)) begin
          slot_done = 1'b0;
        end
      end
      if (enc_finish[jj] && d.job[jj].phase == JobRun) begin
        d.job[jj].out_done = 1'b1;
      end
      if (q.job[jj].phase == JobRun && d.job[jj].phase == JobRun
          && q.job[jj].next_cb == q.job[jj].num_cb && q.job[jj].final_count == q.job[jj].num_cb
          && q.job[jj].out_done && slot_done && !fault_req[jj]) begin
        d.job[jj].phase = JobPost;
      end
      if (d.job[jj].phase == JobRun && enc_job(d.job[jj]) && d.job[jj].out_done
          && !fault_req[jj]) begin
        d.job[jj].phase = JobPost;
      end
    end

    // The older slot pointer follows the oldest occupied slot. A slot is free after the
    // allocation or when an abort clears it, because the stage events never free a slot.
    for (int ss = 0; ss < NumSlots; ss++) begin
      free_after[ss] = slot_free[ss] || abort_slot[ss] != '0;
    end
    if (free_after[d.older_slot] && !free_after[!d.older_slot]) begin
      d.older_slot = !d.older_slot;
    end

    // the held store range starts at the first block not yet written back. It is found in the
    // voted state, a cycle after the wb_done, to keep the search off the event path, and it
    // stays put from the first cycle after an abort.
    for (int jj = 0; jj < NumJobs; jj++) begin
      if (q.job[jj].phase == JobRun || (q.job[jj].phase == JobAbort && q.job[jj].abort_age == '0)) begin
        found = 1'b0;
        d.job[jj].harq_held    = q.job[jj].next_harq;
        d.job[jj].harq_open_cb = q.job[jj].next_cb;
        for (int k = 0; k < NumSlots * NumHalves; k++) begin
          sl = (k / NumHalves == 0) ? q.older_slot : !q.older_slot;
          h  = 1'((k % NumHalves) != 0);
          if (!found && q.slot[sl].phase != SlotFree && q.slot[sl].block[h].valid
              && q.slot[sl].block[h].job == 1'(jj) && !q.slot[sl].block[h].wb_done) begin
            found                  = 1'b1;
            d.job[jj].harq_held    = q.slot[sl].block[h].harq_addr;
            d.job[jj].harq_open_cb = q.slot[sl].block[h].cb;
          end
        end
      end
    end

  end

  // stage watchdogs
  mnc_fault_wdog u_wdog (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .limit_i       (wdog_limit),
    .next_limit_i  (wdog_next_limit),
    .job_i         (wdog_job),
    .counting_i    (counting),
    .progress_i    (progress),
    .trip_o        (trip),
    .tmr_mismatch_o(wdog_mismatch)
  );

  // fault log entries, one waiting per source
  // results of the jobs
  logic       [NumJobs-1:0][NumRetrySrcs-1:0][2:0] retry_add;

  // a job counts from its dispatch until its record is taken
  assign upset_job = record_post ? !q.oldest_job : q.oldest_job;

  always_comb begin
    for (int jj = 0; jj < NumJobs; jj++) begin
      stats_clear[jj]    = dispatch && q.next_job == 1'(jj);
      stats_counting[jj] = stats_clear[jj]
                        || (q.job[jj].phase != JobIdle && !(record_post && q.oldest_job == 1'(jj)));
      retry_add[jj]      = {retry_ev[jj], retry_trip[jj], enc_retry[jj]};
    end
  end

  mnc_fault_stats #(
    .NumErrSrcs(NumErrSrcs)
  ) u_stats (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (stats_clear),
    .counting_i    (stats_counting),
    .retry_add_i   (retry_add),
    .block_end_i   (block_end),
    .tb_valid_i    (tb_valid),
    .tb_job_i      (unload_done.job),
    .tb_crc_ok_i   (unload_done.tb_crc_ok),
    .fail_valid_i  (enc_fail),
    .fail_cb_i     (enc_fail_cb),
    .upset_i       (upset),
    .upset_job_i   (upset_job),
    .err_i         (err_i),
    .stats_o       (stats),
    .settled_o     (stats_settled),
    .tmr_mismatch_o(stats_mismatch)
  );

  mnc_fault_log #(
    .NumSrcs(NumLogs)
  ) u_log (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .log_req_i     (log_req[NumLogs-1:0]),
    .log_valid_o   (log_valid_o),
    .log_o         (log_o),
    .tmr_mismatch_o(log_mismatch)
  );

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
  // a decoded slot whose blocks are all committed only waits for its write-back, and its
  // hard-decision buffer may already hold the next slot's decode
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic hd_in_use(slot_t slot);
    return slot.phase == SlotDecode || (slot.phase == SlotDecoded
      && ((slot.block[0].valid && !slot.block[0].committed)
          || (slot.block[1].valid && !slot.block[1].committed)));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  a_hd_buffers_distinct: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    hd_in_use(q.slot[0]) && hd_in_use(q.slot[1]) |-> q.slot[0].hd_buf != q.slot[1].hd_buf);
  a_dispatch_to_free_job: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    dispatch |-> q.job[q.next_job].phase == JobIdle);
  a_abort_held_0: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    abort_job_o[0] && !idle_job_i[0] && (q.job[0].wdog_limit == '0
      || q.job[0].abort_age < AgeWidth'(AbortMinAge) + AgeWidth'(q.job[0].wdog_limit))
    |=> abort_job_o[0]);
  a_abort_held_1: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    abort_job_o[1] && !idle_job_i[1] && (q.job[1].wdog_limit == '0
      || q.job[1].abort_age < AgeWidth'(AbortMinAge) + AgeWidth'(q.job[1].wdog_limit))
    |=> abort_job_o[1]);
  a_halt_after_fault: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    $rose(abort_job_o[0]) || $rose(abort_job_o[1]) |-> halted_o);
  a_unload_in_order: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    unload_cmd_valid_o |-> !q.unload_wait.valid && !q.commit_valid);

  // commands and records held by their unit
  c_load_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
    load_cmd_valid_o && !load_cmd_ready_i);
  c_wb_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
    wb_cmd_valid_o && !wb_cmd_ready_i);
  c_dec_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
    dec_cmd_valid_o && !dec_cmd_ready_i);
  c_unload_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
    unload_cmd_valid_o && !unload_cmd_ready_i);
  c_record_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid_o && !record_ready_i);

  // a write-back command taken in the cycle of the report on an earlier one
  c_wb_and_done: cover property (@(posedge clk_i) disable iff (!rst_ni)
    wb_cmd_valid_o && wb_cmd_ready_i && wb_done_valid_i);

  initial begin
    assert (Cfg.RingDepth >= NumJobs)
    else $fatal(1, "ring too small for the jobs in flight");
    assert (NumErrSrcs <= MaxErrSrcs)
    else $fatal(1, "error sources beyond the crc unit have no unit code");
  end
`endif
  // verilog_format: on

endmodule
