module mnc_fault_stats
  import mnc_pkg::*;
  import mnc_fault_pkg::*;
#(
  parameter int unsigned NumErrSrcs = 5
) (
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  input  logic       [   NumJobs-1:0]                        clear_i,
  input  logic       [   NumJobs-1:0]                        counting_i,
  input  logic       [   NumJobs-1:0][NumRetrySrcs-1:0][2:0] retry_add_i,
  input  block_end_t                                         block_end_i,
  input  logic                                               tb_valid_i,
  input  logic                                               tb_job_i,
  input  logic                                               tb_crc_ok_i,
  input  logic       [   NumJobs-1:0]                        fail_valid_i,
  input  logic       [   CbWidth-1:0]                        fail_cb_i,
  input  logic                                               upset_i,
  input  logic                                               upset_job_i,
  input  mnc_err_t   [NumErrSrcs-1:0]                        err_i,
  output job_stats_t [   NumJobs-1:0]                        stats_o,
  output logic       [   NumJobs-1:0]                        settled_o,
  output logic                                               tmr_mismatch_o
);

  localparam int unsigned AddWidth = ErrCountWidth + 4;

  typedef job_stats_t [NumJobs-1:0] stats_state_t;

  // the retries, memory errors and final commits of a cycle, counted in the next cycle
  typedef struct packed {
    logic [NumJobs-1:0][NumRetrySrcs-1:0][2:0] retry_add;
    logic [NumJobs-1:0][AddWidth-1:0]          corrected_add;
    logic [NumJobs-1:0][AddWidth-1:0]          uncorrectable_add;
    block_end_t                                block_end;
  } lag_state_t;

  stats_state_t q;
  stats_state_t d;
  lag_state_t   lag_q;
  lag_state_t   lag_d;
  logic         state_mismatch;
  logic         lag_mismatch;

  logic [NumJobs-1:0][AddWidth-1:0] corrected_add;
  logic [NumJobs-1:0][AddWidth-1:0] uncorrectable_add;
  logic [NumJobs-1:0][AddWidth-1:0] retry_total;

  mnc_tmr_reg #(
    .T(stats_state_t)
  ) u_state (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (d),
    .q_o       (q),
    .mismatch_o(state_mismatch)
  );

  mnc_tmr_reg #(
    .T(lag_state_t)
  ) u_lag (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (lag_d),
    .q_o       (lag_q),
    .mismatch_o(lag_mismatch)
  );

  assign tmr_mismatch_o = state_mismatch || lag_mismatch;
  assign stats_o        = q;

  assign lag_d.retry_add = retry_add_i;
  assign lag_d.block_end = block_end_i;

  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      lag_d.corrected_add[j]     = counting_i[j] ? corrected_add[j] : '0;
      lag_d.uncorrectable_add[j] = counting_i[j] ? uncorrectable_add[j] : '0;
    end
  end

  // a job's counts are final once no retry, error or commit of the job waits in the lag register
  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      settled_o[j] = lag_q.retry_add[j] == '0 && lag_q.corrected_add[j] == '0
                  && lag_q.uncorrectable_add[j] == '0
                  && !(lag_q.block_end.valid && lag_q.block_end.job == 1'(j));
    end
  end

  function automatic logic [StatWidth-1:0] add_sat(logic [StatWidth-1:0] value,
                                                   logic [AddWidth-1:0] amount);
    logic [StatWidth:0] sum;
    sum = {1'b0, value} + (StatWidth + 1)'(amount);
    return sum[StatWidth] ? '1 : sum[StatWidth-1:0];
  endfunction

  // Memory-error events of the units, every event of a cycle counted. The sums wait in the lag
  // register, because the error reports leave the units late, and the counting flag of the job
  // selects them at the end, because it follows the dispatch and record handshakes.
  always_comb begin
    corrected_add     = '0;
    uncorrectable_add = '0;
    for (int k = 0; k < NumErrSrcs; k++) begin
      for (int j = 0; j < NumJobs; j++) begin
        if (err_i[k].valid && err_i[k].job == 1'(j)) begin
          corrected_add[j] = corrected_add[j] + AddWidth'(err_i[k].corrected)
                           + AddWidth'(err_i[k].more_corrected);
          uncorrectable_add[j] = uncorrectable_add[j] + AddWidth'(err_i[k].uncorrectable)
                               + AddWidth'(err_i[k].more_uncorrectable);
        end
      end
    end
    for (int j = 0; j < NumJobs; j++) begin
      if (upset_i && upset_job_i == 1'(j)) begin
        corrected_add[j] = corrected_add[j] + 1'b1;
      end
    end
  end

  always_comb begin
    retry_total = '0;
    for (int j = 0; j < NumJobs; j++) begin
      for (int r = 0; r < NumRetrySrcs; r++) begin
        retry_total[j] = retry_total[j] + AddWidth'(lag_q.retry_add[j][r]);
      end
    end
  end

  // A job is cleared at its dispatch without waiting for the lag register, because the context
  // was idle for the cycles before and no count of the former job is left in it.
  always_comb begin
    block_end_t block_end;
    block_end = lag_q.block_end;
    d = q;
    for (int j = 0; j < NumJobs; j++) begin
      if (clear_i[j]) begin
        d[j]               = '0;
        d[j].first_fail_cb = CbNone;
      end

      d[j].retries       = add_sat(d[j].retries, retry_total[j]);
      d[j].corrected     = add_sat(d[j].corrected, lag_q.corrected_add[j]);
      d[j].uncorrectable = add_sat(d[j].uncorrectable, lag_q.uncorrectable_add[j]);

      // a block's final commit
      if (block_end.valid && block_end.job == 1'(j)) begin
        d[j].total_iter = (q[j].total_iter > TotalWidth'('1) - TotalWidth'(block_end.iters))
                        ? '1
                        : q[j].total_iter + TotalWidth'(block_end.iters);
        if (StatWidth'(block_end.iters) > q[j].max_iter_used) begin
          d[j].max_iter_used = StatWidth'(block_end.iters);
        end
        if (!block_end.crc_ok) begin
          d[j].cb_crc_fail = bump(q[j].cb_crc_fail);
        end
        if (!block_end.converged) begin
          d[j].unconverged = bump(q[j].unconverged);
        end
        if ((!block_end.crc_ok || !block_end.converged) && q[j].first_fail_cb == CbNone) begin
          d[j].first_fail_cb = block_end.cb;
        end
      end

      // the block that ended an encode job
      if (fail_valid_i[j] && d[j].first_fail_cb == CbNone) begin
        d[j].first_fail_cb = fail_cb_i;
      end

      if (tb_valid_i && tb_job_i == 1'(j)) begin
        d[j].tb_crc_ok = tb_crc_ok_i;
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

  a_no_end_at_clear: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    block_end_i.valid |-> !clear_i[block_end_i.job]);
  a_no_lag_at_clear_0: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    clear_i[0] |-> settled_o[0]);
  a_no_lag_at_clear_1: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    clear_i[1] |-> settled_o[1]);
`endif
  // verilog_format: on

endmodule
