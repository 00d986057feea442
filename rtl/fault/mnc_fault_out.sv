module mnc_fault_out
  import mnc_pkg::*;
  import mnc_fault_pkg::*;
(
  input  state_t                           state_i,
  input  job_stats_t     [    NumJobs-1:0] stats_i,
  input  logic           [    NumJobs-1:0] stats_settled_i,
  output logic                             load_cmd_valid_o,
  output mnc_blk_cmd_t                     load_cmd_o,
  output logic                             wb_cmd_valid_o,
  output mnc_blk_cmd_t                     wb_cmd_o,
  output logic                             dec_cmd_valid_o,
  output mnc_blk_cmd_t                     dec_cmd_o,
  output logic                             unload_cmd_valid_o,
  output mnc_blk_cmd_t                     unload_cmd_o,
  output logic                             commit_valid_o,
  output mnc_commit_t                      commit_o,
  output logic                             record_valid_o,
  output mnc_record_t                      record_o,
  output logic           [    NumJobs-1:0] abort_job_o,
  output logic                             halted_o,
  output logic                             busy_o
);

  // the outputs read only parts of the state and of the job contexts
  /* verilator lint_off UNUSEDSIGNAL */
  state_t q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign q = state_i;

  // stage commands
  block_t load_block;
  block_t wb_block;
  block_t dec_block;
  block_t unload_block;

  assign load_block = q.slot[q.load_pres.slot].block[q.load_pres.half];
  assign wb_block = q.slot[q.wb_pres.slot].block[q.wb_pres.half];
  assign dec_block = q.slot[q.dec_pres.slot].block[0];
  assign unload_block = q.slot[q.unload_pres.slot].block[q.unload_pres.half];

  assign load_cmd_valid_o = q.load_pres.valid;
  assign load_cmd_o = build_cmd(
    q.job[load_block.job],
    load_block,
    q.load_pres.slot,
    q.load_pres.half,
    q.slot[q.load_pres.slot].dual,
    1'b0
  );
  assign wb_cmd_valid_o = q.wb_pres.valid;
  assign wb_cmd_o = build_cmd(
    q.job[wb_block.job], wb_block, q.wb_pres.slot, q.wb_pres.half, q.slot[q.wb_pres.slot].dual, 1'b0
  );
  assign dec_cmd_valid_o = q.dec_pres.valid;
  assign dec_cmd_o = build_cmd(
    q.job[dec_block.job],
    dec_block,
    q.dec_pres.slot,
    1'b0,
    q.slot[q.dec_pres.slot].dual,
    q.slot[q.dec_pres.slot].hd_buf
  );
  assign unload_cmd_valid_o = q.unload_pres.valid;
  assign unload_cmd_o = build_cmd(
    q.job[unload_block.job],
    unload_block,
    q.unload_pres.slot,
    q.unload_pres.half,
    q.slot[q.unload_pres.slot].dual,
    q.slot[q.unload_pres.slot].hd_buf
  );
  assign commit_valid_o = q.commit_valid;
  assign commit_o = q.commit;

  assign halted_o = q.halted;

  always_comb begin
    busy_o = 1'b0;
    for (int j = 0; j < NumJobs; j++) begin
      abort_job_o[j] = q.job[j].phase == JobAbort;
      busy_o |= q.job[j].phase != JobIdle;
    end
  end

  // record of the oldest job, once its counts have taken the last retries and commits
  /* verilator lint_off UNUSEDSIGNAL */
  job_t oldest;
  /* verilator lint_on UNUSEDSIGNAL */

  assign oldest         = q.job[q.oldest_job];
  assign record_valid_o = oldest.phase == JobPost && stats_settled_i[q.oldest_job];
  assign record_o       = job_record(oldest, stats_i[q.oldest_job]);

endmodule
