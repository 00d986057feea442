module mnc_fault_enc
  import mnc_pkg::*;
  import mnc_fault_pkg::*;
(
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  // the sequencer reads the code parameters and phase of the job contexts
  /* verilator lint_off UNUSEDSIGNAL */
  input  job_t             [     NumJobs-1:0]      job_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic             [     NumJobs-1:0][WdogWidth-1:0] next_limit_i,
  input  logic                                     oldest_job_i,
  input  logic                                     dec_loading_i,
  output logic                                     tbin_cmd_valid_o,
  input  logic                                     tbin_cmd_ready_i,
  output mnc_blk_cmd_t                             tbin_cmd_o,
  input  logic                                     tbin_done_valid_i,
  output logic                                     tbin_done_ready_o,
  input  mnc_load_done_t                           tbin_done_i,
  output logic                                     enc_cmd_valid_o,
  input  logic                                     enc_cmd_ready_i,
  output mnc_blk_cmd_t                             enc_cmd_o,
  input  logic                                     enc_done_valid_i,
  output logic                                     enc_done_ready_o,
  input  mnc_load_done_t                           enc_done_i,
  output logic                                     rm_cmd_valid_o,
  input  logic                                     rm_cmd_ready_i,
  output mnc_blk_cmd_t                             rm_cmd_o,
  input  logic                                     rm_done_valid_i,
  output logic                                     rm_done_ready_o,
  input  mnc_unload_done_t                         rm_done_i,
  output logic             [     NumJobs-1:0]      finish_o,
  output logic             [     NumJobs-1:0]      fault_o,
  output logic             [     NumJobs-1:0]      fail_valid_o,
  output logic             [     CbWidth-1:0]      fail_cb_o,
  output logic             [     NumJobs-1:0][2:0] retry_o,
  output log_pend_t        [NumEncStages-1:0]      log_o,
  output log_pend_t                                job_log_o,
  output logic                                     tmr_mismatch_o
);

  typedef struct packed {
    logic                    active;
    logic                    job;
    logic [CbWidth-1:0]      tbin_cb;
    logic                    tbin_pres;
    logic                    tbin_out;
    logic [CbWidth-1:0]      enc_cb;
    logic                    enc_pres;
    logic                    enc_out;
    logic [CbWidth-1:0]      rm_cb;
    logic                    rm_pres;
    logic                    rm_out;
    logic [StatWidth-1:0]    retries;
    logic [NumEncStages-1:0] tripped;
  } enc_state_t;

  // reports to job control, registered
  typedef struct packed {
    logic [NumJobs-1:0]           finish;
    logic [NumJobs-1:0]           fault;
    logic [NumJobs-1:0]           fail_valid;
    logic [CbWidth-1:0]           fail_cb;
    logic [NumJobs-1:0][2:0]      retry;
    log_pend_t [NumEncStages-1:0] log;
    log_pend_t                    job_log;
  } enc_report_t;

  enc_state_t  q;
  enc_state_t  d;
  enc_report_t report_q;
  enc_report_t report;
  logic        state_mismatch;
  logic        report_mismatch;
  logic        wdog_mismatch;

  mnc_tmr_reg #(
    .T(enc_state_t)
  ) u_state (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (d),
    .q_o       (q),
    .mismatch_o(state_mismatch)
  );

  // The reports leave through a register, so the stage matches, retry sums and limit compare
  // end here and job control sees every report one cycle late.
  mnc_tmr_reg #(
    .T(enc_report_t)
  ) u_report (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (report),
    .q_o       (report_q),
    .mismatch_o(report_mismatch)
  );

  assign finish_o       = report_q.finish;
  assign fault_o        = report_q.fault;
  assign fail_valid_o   = report_q.fail_valid;
  assign fail_cb_o      = report_q.fail_cb;
  assign retry_o        = report_q.retry;
  assign log_o          = report_q.log;
  assign job_log_o      = report_q.job_log;
  assign tmr_mismatch_o = state_mismatch || report_mismatch || wdog_mismatch;

  // the done records repeat fields that the sequencer already holds
  logic unused_fields;
  assign unused_fields = ^{tbin_done_i.slot, tbin_done_i.half, enc_done_i.slot, enc_done_i.half,
                           rm_done_i.hd_buf, rm_done_i.half, rm_done_i.job_last,
                           rm_done_i.tb_crc_ok};

  assign tbin_done_ready_o = 1'b1;
  assign enc_done_ready_o = 1'b1;
  assign rm_done_ready_o = 1'b1;

  // commands of the voted state
  job_t job;

  assign job = job_i[q.job];

  function automatic mnc_blk_cmd_t stage_cmd(job_t job_context, logic job_index,
                                             logic [CbWidth-1:0] cb);
    block_t block;
    block          = '0;
    block.valid    = 1'b1;
    block.job      = job_index;
    block.cb       = cb;
    block.e        = block_e(job_context, cb);
    block.llr_addr = job_context.next_llr;
    return build_cmd(job_context, block, 1'b0, 1'b0, 1'b0, 1'b0);
  endfunction

  assign tbin_cmd_valid_o = q.tbin_pres;
  assign tbin_cmd_o       = stage_cmd(job, q.job, q.tbin_cb);
  assign enc_cmd_valid_o  = q.enc_pres;
  assign enc_cmd_o        = stage_cmd(job, q.job, q.enc_cb);
  assign rm_cmd_valid_o   = q.rm_pres;
  assign rm_cmd_o         = stage_cmd(job, q.job, q.rm_cb);

  // stage watchdogs, one per stage, under the running job's limit
  logic [NumEncStages-1:0] counting;
  logic [NumEncStages-1:0] progress;
  logic [NumEncStages-1:0] restart;
  logic [NumEncStages-1:0] trip;

  assign counting[EncTbin] = q.active && (q.tbin_pres || q.tbin_out);
  assign counting[EncEnc]  = q.active && (q.enc_pres || q.enc_out);
  assign counting[EncRm]   = q.active && (q.rm_pres || q.rm_out);
  assign progress[EncTbin] = (q.tbin_pres && tbin_cmd_ready_i) || tbin_done_valid_i;
  assign progress[EncEnc]  = (q.enc_pres && enc_cmd_ready_i) || enc_done_valid_i;
  assign progress[EncRm]   = (q.rm_pres && rm_cmd_ready_i) || rm_done_valid_i;

  // a trip restarts every encode timer, because the three stages of a block wait on one
  // another and one stall would otherwise be counted by each of them
  assign restart = progress | {NumEncStages{q.tripped != '0}};

  logic [NumJobs-1:0][WdogWidth-1:0] limits;

  always_comb begin
    for (int jj = 0; jj < NumJobs; jj++) begin
      limits[jj] = job_i[jj].wdog_limit;
    end
  end

  mnc_fault_wdog #(
    .NumTimers(NumEncStages)
  ) u_wdog (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .limit_i       (limits),
    .next_limit_i  (next_limit_i),
    .job_i         (q.job),
    .counting_i    (counting),
    .progress_i    (restart),
    .trip_o        (trip),
    .tmr_mismatch_o(wdog_mismatch)
  );

  // a stage report that does not match the waiting command belongs to an aborted job
  logic tbin_match;
  logic enc_match;
  logic rm_match;
  logic running;

  assign running = q.active && job.phase == JobRun;
  assign tbin_match = running && tbin_done_valid_i && q.tbin_out && tbin_done_i.job == q.job
                   && tbin_done_i.cb == q.tbin_cb;
  assign enc_match  = running && enc_done_valid_i && q.enc_out && enc_done_i.job == q.job
                   && enc_done_i.cb == q.enc_cb;
  assign rm_match   = running && rm_done_valid_i && q.rm_out && rm_done_i.job == q.job
                   && rm_done_i.cb == q.rm_cb;

  always_comb begin
    logic                    faulted;
    logic      [        2:0] retry_count;
    logic      [StatWidth:0] retry_sum;
    logic      [CbWidth-1:0] retry_cb;
    logic                    start_ok;
    int unsigned             trip_stage;
    logic                    trip_found;
    logic                    start_job;
    logic      [CbWidth-1:0] stage_cb    [NumEncStages];
    mnc_unit_e               stage_unit  [NumEncStages];

    d                   = q;
    report              = '0;
    faulted             = 1'b0;
    retry_count         = '0;
    retry_cb            = q.rm_cb;
    start_ok            = 1'b0;
    trip_stage          = 0;
    trip_found          = 1'b0;
    start_job           = oldest_job_i;

    stage_cb[EncTbin]   = q.tbin_cb;
    stage_cb[EncEnc]    = q.enc_cb;
    stage_cb[EncRm]     = q.rm_cb;
    stage_unit[EncTbin] = UnitCrc;
    stage_unit[EncEnc]  = UnitEnc;
    stage_unit[EncRm]   = UnitRatmatch;

    // accepted commands
    if (q.tbin_pres && tbin_cmd_ready_i) begin
      d.tbin_pres = 1'b0;
      d.tbin_out  = 1'b1;
    end
    if (q.enc_pres && enc_cmd_ready_i) begin
      d.enc_pres = 1'b0;
      d.enc_out  = 1'b1;
    end
    if (q.rm_pres && rm_cmd_ready_i) begin
      d.rm_pres = 1'b0;
      d.rm_out  = 1'b1;
    end

    // stage reports. A bus error that the dma has already retried faults the job instead of
    // being written again, as for decode jobs.
    if (tbin_match) begin
      d.tbin_out = 1'b0;
      case (tbin_done_i.status)
        StageOk: d.tbin_cb = q.tbin_cb + 1'b1;
        StageRetry: begin
          if (tbin_done_i.kind != FaultSlvErr) begin
            retry_count = retry_count + 1'b1;
            retry_cb    = q.tbin_cb;
          end else begin
            faulted        = 1'b1;
            report.fail_cb = q.tbin_cb;
          end
          report.log[EncTbin] = make_log(job.tag, q.tbin_cb, UnitCrc, tbin_done_i.kind);
        end
        default: begin
          faulted             = 1'b1;
          report.fail_cb      = q.tbin_cb;
          report.log[EncTbin] = make_log(job.tag, q.tbin_cb, UnitCrc, tbin_done_i.kind);
        end
      endcase
    end

    if (enc_match) begin
      d.enc_out = 1'b0;
      case (enc_done_i.status)
        StageOk: d.enc_cb = q.enc_cb + 1'b1;
        StageRetry: begin
          retry_count        = retry_count + 1'b1;
          retry_cb           = q.enc_cb;
          report.log[EncEnc] = make_log(job.tag, q.enc_cb, UnitEnc, enc_done_i.kind);
        end
        default: begin
          faulted            = 1'b1;
          report.fail_cb     = q.enc_cb;
          report.log[EncEnc] = make_log(job.tag, q.enc_cb, UnitEnc, enc_done_i.kind);
        end
      endcase
    end

    if (rm_match) begin
      d.rm_out = 1'b0;
      case (rm_done_i.status)
        StageOk: d.rm_cb = q.rm_cb + 1'b1;
        StageRetry: begin
          if (rm_done_i.kind != FaultSlvErr) begin
            retry_count = retry_count + 1'b1;
            retry_cb    = q.rm_cb;
          end else begin
            faulted        = 1'b1;
            report.fail_cb = q.rm_cb;
          end
          report.log[EncRm] = make_log(job.tag, q.rm_cb, UnitRatmatch, rm_done_i.kind);
        end
        default: begin
          // The rate matcher has lost the block, and the encoder still keeps its codeword, so
          // the block is sent through both again. A done record of the first delivery that
          // is still on its way then no longer matches and is dropped.
          retry_count       = retry_count + 1'b1;
          retry_cb          = q.rm_cb;
          d.enc_cb          = q.rm_cb;
          d.enc_out         = 1'b0;
          report.log[EncRm] = make_log(job.tag, q.rm_cb, UnitRatmatch, rm_done_i.kind);
        end
      endcase
    end

    // a trip counts a retry of the job a cycle later, if the stage still waits, which keeps
    // the timer compare off the path to the fault. The stage keeps its command, and only the
    // first stage of the trips of one cycle is counted.
    d.tripped = running ? trip : '0;
    for (int st = NumEncStages - 1; st >= 0; st--) begin
      if (running && q.tripped[st] && counting[st]) begin
        trip_stage = st;
        trip_found = 1'b1;
      end
    end
    if (trip_found) begin
      retry_count            = retry_count + 1'b1;
      retry_cb               = stage_cb[trip_stage];
      report.log[trip_stage] = make_log(job.tag, stage_cb[trip_stage], stage_unit[trip_stage],
                                        FaultWatchdog);
    end

    // the sum is compared before it saturates, so that a RETRY_LIMIT of 255 can be passed
    retry_sum = {1'b0, q.retries} + (StatWidth + 1)'(retry_count);
    d.retries = saturate_count(retry_sum);
    if (running) begin
      report.retry[q.job] = retry_count;
    end
    if (running && retry_count != '0 && retry_sum > {1'b0, job.retry_limit} && !faulted) begin
      faulted        = 1'b1;
      report.fail_cb = retry_cb;
      report.job_log = make_log(job.tag, retry_cb, UnitFault, FaultRetries);
    end

    // issue in block order, the rate matcher's command never after the encoder's
    if (running && !faulted) begin
      // A block's TB input waits while a decode block loads, because its reads on the shared
      // DMA would lengthen the decoder's load.
      if (!d.tbin_pres && !d.tbin_out && d.tbin_cb != job.num_cb && !dec_loading_i) begin
        d.tbin_pres = 1'b1;
      end
      if (!d.rm_pres && !d.rm_out && d.rm_cb != job.num_cb
          && (d.rm_cb < d.tbin_cb || (d.rm_cb == d.tbin_cb && d.tbin_out))) begin
        d.rm_pres = 1'b1;
      end
      // The encode command also waits for the block's TB input to be done, so that it always
      // finds the block loaded. A command ahead of its block could otherwise be answered by a
      // codeword that the encoder kept from an earlier job with the same job and block number.
      if (!d.enc_pres && !d.enc_out && d.enc_cb != job.num_cb && d.enc_cb < d.tbin_cb
          && (d.enc_cb < d.rm_cb || (d.enc_cb == d.rm_cb && d.rm_out))) begin
        d.enc_pres = 1'b1;
      end
    end

    if (running && faulted) begin
      report.fault[q.job]      = 1'b1;
      report.fail_valid[q.job] = 1'b1;
    end

    // every block rate-matched, with its writes answered
    if (running && d.tbin_cb == job.num_cb && d.enc_cb == job.num_cb && d.rm_cb == job.num_cb) begin
      report.finish[q.job] = 1'b1;
      d                    = '0;
    end

    // an aborted job is dropped a cycle after the abort rises, as the decode stages do
    if (q.active && job.phase != JobRun) begin
      d = '0;
    end

    // The next encode job, the oldest first, and a fenced one after the earlier job's record.
    // A job whose finish waits in the report register is not started again.
    if (!q.active) begin
      for (int k = 0; k < NumJobs; k++) begin
        if (!start_ok && job_i[start_job].phase == JobRun && job_i[start_job].op
            && !job_i[start_job].out_done && !report_q.finish[start_job]
            && (start_job == oldest_job_i || !job_i[start_job].fence
                || job_i[!start_job].phase inside {JobIdle, JobPost})) begin
          start_ok = 1'b1;
        end else if (!start_ok) begin
          start_job = !start_job;
        end
      end
      if (start_ok) begin
        d        = '0;
        d.active = 1'b1;
        d.job    = start_job;
      end
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  logic checks_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  // a command is withdrawn only when its job is no longer running
  a_tbin_cmd_stable: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    tbin_cmd_valid_o && !tbin_cmd_ready_i && running
    |=> (tbin_cmd_valid_o && $stable(tbin_cmd_o)) || !running);
  a_enc_cmd_stable: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    enc_cmd_valid_o && !enc_cmd_ready_i && running
    |=> (enc_cmd_valid_o && $stable(enc_cmd_o)) || !running);
  a_rm_cmd_stable: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    rm_cmd_valid_o && !rm_cmd_ready_i && running
    |=> (rm_cmd_valid_o && $stable(rm_cmd_o)) || !running);
  a_rm_before_enc: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    enc_cmd_valid_o |-> q.rm_cb > q.enc_cb || (q.rm_cb == q.enc_cb && q.rm_out));
  a_tbin_before_enc: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    enc_cmd_valid_o |-> q.tbin_cb > q.enc_cb);
  a_one_encode_job: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    q.active |-> job_i[q.job].op);
  a_no_start_after_finish: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    !q.active && d.active |-> !report_q.finish[d.job]);

  // commands held by their encode stage
  c_tbin_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tbin_cmd_valid_o && !tbin_cmd_ready_i);
  c_enc_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
    enc_cmd_valid_o && !enc_cmd_ready_i);
  c_rm_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
    rm_cmd_valid_o && !rm_cmd_ready_i);

  // the encode command sent again after a lost block, beside the first delivery's report
  c_enc_and_done: cover property (@(posedge clk_i) disable iff (!rst_ni)
    enc_cmd_valid_o && enc_cmd_ready_i && enc_done_valid_i);
`endif
  // verilog_format: on

endmodule
