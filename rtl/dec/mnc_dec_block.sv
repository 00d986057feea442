module mnc_dec_block
  import mnc_pkg::*;
  import mnc_dec_pkg::*;
#(
  parameter int unsigned TimeWidth = 10
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  // job control
  input  logic                        cmd_valid_i,
  output logic                        cmd_ready_o,
  input  mnc_blk_cmd_t                cmd_i,
  output logic                        done_valid_o,
  input  logic                        done_ready_i,
  output mnc_dec_done_t               done_o,
  input  logic [1:0]                  abort_job_i,
  output logic [1:0]                  idle_job_o,
  output mnc_err_t                    err_o,
  // schedule
  output logic                        sched_cmd_valid_o,
  input  logic                        sched_cmd_ready_i,
  output mnc_sched_cmd_t              sched_cmd_o,
  output logic                        sched_stop_o,
  // block state
  output mnc_dec_state_e              state_o,
  output mnc_dec_block_t              cmd_o,
  output logic [TimeWidth-1:0]        now_o,
  output logic                        start_o,
  output logic                        flush_o,
  // ends of the decode
  input  logic [7:0]                  parity_i,
  input  logic                        check_err_i,
  input  logic                        sched_err_i,
  input  logic                        ch_err_i,
  input  logic                        finish_i,
  input  logic                        ro_done_i,
  input  logic [1:0]                  converged_i,
  input  logic [1:0][IterWidth-1:0]   iters_i,
  // alpha of the next normalization
  input  logic [NumDegClasses-1:0][NumAlphaBins-1:0][AlphaWidth-1:0] alpha_table_i,
  input  logic                        alpha_set_i,
  input  logic [1:0]                  alpha_class_i,
  input  logic [1:0][1:0]             bin_next_i,
  output logic [1:0][AlphaWidth-1:0]  alpha_o
);

  // block state, triplicated because the done record is read from it
  typedef struct packed {
    mnc_dec_state_e             state;
    mnc_dec_block_t             cmd;
    logic                       abort_pending;
    logic                       start;
    logic                       done_fault;
    mnc_fault_e                 done_kind;
    logic [1:0]                 converged;
    logic [1:0][IterWidth-1:0]  iters;
    logic [TimeWidth-1:0]       now;
    logic [1:0][AlphaWidth-1:0] alpha;
  } control_t;

  control_t             ctl_q;
  control_t             ctl_d;
  logic                 ctl_mismatch;
  mnc_dec_state_e       state_q;
  mnc_dec_block_t       cmd_q;
  logic                 block_start;
  logic                 check_err_q;

  mnc_tmr_reg #(
    .T(control_t)
  ) u_control (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (ctl_d),
    .q_o       (ctl_q),
    .mismatch_o(ctl_mismatch)
  );

  assign state_q = ctl_q.state;
  assign cmd_q   = ctl_q.cmd;
  assign state_o = state_q;
  assign cmd_o   = cmd_q;
  assign now_o   = ctl_q.now;
  assign start_o = block_start;
  assign alpha_o = ctl_q.alpha;

  // block command
  logic cmd_fire;
  logic abort_now;

  assign cmd_ready_o = state_q == StIdle && !abort_job_i[cmd_i.job];
  assign cmd_fire    = cmd_valid_i && cmd_ready_o;
  assign block_start = state_q == StStart && ctl_q.start;
  assign abort_now   = state_q != StIdle && abort_job_i[cmd_q.job];

  assign sched_cmd_valid_o = state_q == StStart;
  assign sched_cmd_o.job   = cmd_q.job;
  assign sched_cmd_o.bg    = cmd_q.bg;
  assign sched_cmd_o.zc    = cmd_q.zc;
  assign sched_cmd_o.dual  = cmd_q.dual;
  assign sched_stop_o      = !(state_q == StStart || state_q == StRun);

  for (genvar j = 0; j < 2; j++) begin : g_idle
    assign idle_job_o[j] = state_q == StIdle || cmd_q.job != 1'(j);
  end

  // faults
  // Memory parity ends the decode in the cycle of the read. The checks of the
  // flops (copies that disagree, stage and datapath register parity) are
  // registered and held until the next block starts, and a hold seen before
  // the done handshake turns the record into a retry.
  logic       fault;
  mnc_fault_e fault_kind;
  logic       parity_fault;
  logic       decoding;

  assign decoding     = state_q inside {StRun, StReadout};
  assign parity_fault = parity_i != '0;

  always_comb begin
    fault = decoding && (parity_fault || check_err_q || sched_err_i || ch_err_i);
    if (parity_fault) begin
      fault_kind = FaultParity;
    end else if (check_err_q) begin
      fault_kind = FaultSelfCheck;
    end else if (sched_err_i) begin
      fault_kind = FaultSchedErr;
    end else begin
      fault_kind = FaultEccUncorr;
    end
  end

  assign flush_o = abort_now || fault || (state_q == StRun && finish_i) || block_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_err_q <= 1'b0;
    end else if (block_start) begin
      check_err_q <= 1'b0;
    end else if (check_err_i) begin
      check_err_q <= 1'b1;
    end
  end

  // block state
  always_comb begin
    ctl_d       = ctl_q;
    ctl_d.start = cmd_fire;
    ctl_d.now   = ctl_q.now + TimeWidth'(1);

    if (cmd_fire) begin
      ctl_d.cmd = '{
        job: cmd_i.job,
        cb: cmd_i.cb,
        bg: cmd_i.bg,
        zc: cmd_i.zc,
        max_iter: cmd_i.max_iter,
        early_term: cmd_i.early_term,
        slot: cmd_i.slot,
        dual: cmd_i.dual,
        hd_buf: cmd_i.hd_buf
      };
    end

    // The alpha of a layer is registered when its last edge is one stage
    // before the check-node update, from the bin that holds in the next
    // cycle, because it fans out to every lane's normalization. Full mode
    // takes half 0's bin for every lane.
    if (alpha_set_i) begin
      ctl_d.alpha[0] = alpha_table_i[alpha_class_i][bin_next_i[0]];
      ctl_d.alpha[1] = alpha_table_i[alpha_class_i][cmd_q.dual ? bin_next_i[1] : bin_next_i[0]];
    end

    // the results are final once the block has stopped
    if (decoding) begin
      ctl_d.converged = cmd_q.dual ? converged_i : {1'b0, converged_i[0]};
      ctl_d.iters     = iters_i;
    end

    unique case (state_q)
      StIdle: begin
        if (cmd_fire) begin
          ctl_d.state         = StStart;
          ctl_d.abort_pending = 1'b0;
          ctl_d.done_fault    = 1'b0;
          ctl_d.done_kind     = FaultNone;
        end
      end
      StStart: begin
        // the schedule command is never withdrawn, so an abort waits for its handshake
        if (abort_job_i[cmd_q.job]) begin
          ctl_d.abort_pending = 1'b1;
        end
        if (sched_cmd_ready_i) begin
          ctl_d.state = (ctl_q.abort_pending || abort_job_i[cmd_q.job]) ? StIdle : StRun;
        end
      end
      StRun, StReadout: begin
        if (abort_now) begin
          ctl_d.state = StIdle;
        end else if (fault) begin
          ctl_d.state      = StDone;
          ctl_d.done_fault = 1'b1;
          ctl_d.done_kind  = fault_kind;
        end else if (state_q == StRun && finish_i) begin
          ctl_d.state = StReadout;
        end else if (state_q == StReadout && ro_done_i) begin
          ctl_d.state = StDone;
        end
      end
      StDone: begin
        if (abort_now || done_ready_i) begin
          ctl_d.state = StIdle;
        end
      end
      default: ctl_d.state = StIdle;
    endcase
  end


  logic unused_cmd;

  assign unused_cmd = ^cmd_i;

  // done record
  logic check_late;

  assign check_late   = check_err_q && !ctl_q.done_fault;
  assign done_valid_o = state_q == StDone && !abort_now;

  always_comb begin
    done_o           = '0;
    done_o.job       = cmd_q.job;
    done_o.cb        = cmd_q.cb;
    done_o.slot      = cmd_q.slot;
    done_o.dual      = cmd_q.dual;
    done_o.status    = (ctl_q.done_fault || check_late) ? StageRetry : StageOk;
    done_o.kind      = ctl_q.done_fault ? ctl_q.done_kind
                     : check_late ? FaultSelfCheck : FaultNone;
    done_o.converged = ctl_q.converged;
    done_o.iters     = ctl_q.iters;
  end

  // error events, memory parity as uncorrectable and outvoted block state as corrected
  logic [3:0]               parity_count;
  logic [ErrCountWidth-1:0] parity_more;

  always_comb begin
    parity_count = '0;
    for (int unsigned k = 0; k < 8; k++) begin
      parity_count += 4'(parity_i[k]);
    end
    parity_more = (parity_count > 4'(2 ** ErrCountWidth)) ? '1 : ErrCountWidth'(parity_count - 4'd1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o                    <= '0;
      err_o.job                <= cmd_q.job;
      err_o.valid              <= fault && parity_fault || ctl_mismatch;
      err_o.uncorrectable      <= fault && parity_fault;
      err_o.corrected          <= ctl_mismatch;
      err_o.more_uncorrectable <= (fault && parity_fault) ? parity_more : '0;
      if (fault && parity_fault) begin
        err_o.kind <= FaultParity;
      end else if (ctl_mismatch) begin
        err_o.kind <= FaultTmr;
      end
    end
  end

`ifndef SYNTHESIS
  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_cmd_valid_o && !sched_cmd_ready_i |=> $stable(sched_cmd_o) && sched_cmd_valid_o);
  a_done_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_now)
    done_valid_o && !done_ready_i |=> $stable(done_o) && done_valid_o);
  a_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_ready_i |=> !done_valid_o);
  // the copies and the parity bits agree whenever nothing was upset
  a_no_check_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decoding |-> !check_err_i);
  a_no_tmr_mismatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ctl_mismatch);

  // schedule command held off
  c_sched_cmd_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sched_cmd_valid_o && !sched_cmd_ready_i);
`endif

endmodule
