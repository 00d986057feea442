// configuration registers in CFG_ERR bit order
localparam logic [11:0] CfgRegs[10] = '{
  RegCtrl, RegIrqEnable, RegIrqCoalesce, RegRetryLimit, RegWdogLimit, RegSchedBaseLo,
  RegSchedBaseHi, RegAlpha0, RegAlpha1, RegThresh
};
localparam logic [31:0] CfgResets[10] = '{
  32'h0, 32'h0, 32'h1, 32'h2, 32'h0010_0000, 32'h0, 32'h0, 32'hEEEE_EEEE, 32'hEEEE_EEEE,
  32'h0060_2008
};
localparam logic [31:0] StatusCfgParity = 32'h8;
localparam int unsigned CfgErrStage = 10;

// the last value software wrote to each configuration register, as software keeps it
logic [31:0] cfg_shadow[10];
int unsigned cfg_repairs;

initial cfg_repairs = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (cfg_shadow[i]) cfg_shadow[i] = CfgResets[i];
  end else if (apb_if.req.psel && apb_if.req.penable && apb_if.req.pwrite &&
               apb_if.resp.pready === 1'b1 && apb_if.resp.pslverr === 1'b0) begin
    foreach (CfgRegs[i]) if (apb_if.req.paddr == CfgRegs[i]) cfg_shadow[i] = apb_if.req.pwdata;
  end
end

// what software does on STATUS.CFG_PARITY: rewrite every register that CFG_ERR names
task automatic cfg_repair();
  logic [31:0] status;
  logic [31:0] errors;
  host.apb_read(RegStatus, status);
  if ((status & StatusCfgParity) == 0) return;
  host.apb_read(RegCfgErr, errors);
  foreach (CfgRegs[i]) begin
    if (errors[i]) begin
      host.apb_write(CfgRegs[i], cfg_shadow[i]);
      cfg_repairs++;
      $display("tb: CFG_ERR 0x%03h at cycle %0d, register 0x%03h written again", errors, cycle,
               CfgRegs[i]);
    end
  end
endtask

// flips one bit of a generated flop place, named as in the flop list
task automatic flip_flop(input string name, input int unsigned bit_index);
  upset_t upset;
  int     place;
  place = find_upset_place(name);
  if (place < 0) $fatal(1, "no flop place %s in the generated list", name);
  upset.place     = place;
  upset.index     = upset_places[place].first;
  upset.copy      = 0;
  upset.word      = 0;
  upset.bit_index = bit_index;
  upset.held      = 1'b1;
  upset.known     = 1'b1;
  inject_now(upset);
  if (!upset.held) sb.fail($sformatf("the injector did not reach %s", upset_text(upset)));
  $display("tb: %s", upset_text(upset));
endtask

// newest fault log entry
task automatic last_log_entry(output logic [31:0] entry, output int unsigned count);
  logic [31:0] value;
  host.apb_read(RegLogCount, value);
  count = 32'(value[15:0]);
  host.apb_read(RegLogEntry + 12'(4 * ((value[19:16] + 4'hF) & 4'hF)), entry);
endtask

// a flip of every configuration register and of its parity bit is flagged, logged and cleared
// by a rewrite, and a queued job waits for the rewrite and then runs correctly
task automatic test_upset_cfg();
  mnc_desc_t   desc;
  mnc_tb_job   job;
  logic [31:0] value;
  logic [31:0] entry;
  int unsigned count;
  int unsigned last_count;
  bring_up();
  init_upset_places();
  host.apb_write(RegLogCount, 32'h0);
  last_count = 0;

  for (int unsigned r = 0; r < 11; r++) begin
    int unsigned reg_index;
    reg_index = r % 10;
    if (r < 10) flip_flop("u_dut.u_regs.u_cfg.cfg_q", 32 * reg_index + $urandom_range(31, 0));
    else flip_flop("u_dut.u_regs.u_cfg.cfg_parity_q", reg_index);
    host.idle(4);
    host.apb_check(RegStatus, StatusCfgParity, StatusCfgParity);
    host.apb_check(RegCfgErr, 32'(1) << reg_index);
    host.apb_check(RegIrqStatus, IrqFault, IrqFault);
    last_log_entry(entry, count);
    if (count != last_count + 1) sb.fail($sformatf("LOG_COUNT %0d, expected %0d", count, last_count + 1));
    if (entry[3:0] != 4'(FaultCfgParity) || entry[7:4] != 4'(UnitRegs) ||
        entry[15:8] != 8'(reg_index) || entry[31:16] != 0) begin
      sb.fail($sformatf("log entry 0x%08h after a flip of register %0d", entry, reg_index));
    end
    last_count = count;

    // the held dispatch, shown once with a job waiting in a queue
    if (r == 3) begin
      desc = job_at(small_bg2(16'h7c03), 0);
      stage_input(desc, 0);
      host.push_job(desc, 1, 1'b1, job);
      host.idle(3000);
      host.apb_read(RegQueueStatus, value);
      if (value[12:8] != 5'd1) sb.fail($sformatf("QUEUE_STATUS 0x%08h, the job left its queue", value));
      host.apb_read(RegRingHead, value);
      if (value[4:0] != 5'(host.ring_tail)) sb.fail("a record was posted while dispatch was held");
    end

    cfg_repair();
    host.apb_check(RegStatus, 32'h0, StatusCfgParity);
    host.apb_check(RegCfgErr, 32'h0);
    host.apb_write(RegIrqStatus, IrqFault);
    if (r == 3) host.drain(500_000);
  end
  if (cfg_repairs != 11) sb.fail($sformatf("%0d registers rewritten, expected 11", cfg_repairs));

  // a staging word with a parity error refuses the push until it is written again
  desc = job_at(small_bg2(16'h7c10), 1);
  stage_input(desc, 0);
  host.stage_desc(desc);
  flip_flop("u_dut.u_regs.u_cfg.stage_q", 32 * 4 + 7);
  host.apb_check(RegCfgErr, 32'(1) << CfgErrStage);
  host.apb_write_error(RegDescPush, 32'h0);
  host.stage_desc(desc);
  host.apb_check(RegCfgErr, 32'h0);
  host.apb_write(RegDescPush, 32'h0);
  job = sb.predict(desc, 0, 1'b1);
  job.push_cycle = cycle;
  finish_test();
endtask

// the answer register of the queues: a flip while the answer is presented gives DESC_LOST with
// the entry's queue and sequence number, and the next job runs
task automatic test_upset_desc_answer();
  mnc_desc_t   desc;
  mnc_tb_job   jobs[2];
  logic [31:0] value;
  bring_up();
  init_upset_places();
  host.set_ctrl(1'b0, 1'b1);
  for (int unsigned j = 0; j < 2; j++) begin
    desc = job_at(small_bg2(16'(16'h7d00 + j)), j);
    stage_input(desc, 0);
    host.push_job(desc, 2, 1'b1, jobs[j]);
  end
  jobs[0].status = StatusDescLost;
  jobs[0].check_fields = 1'b0;
  jobs[0].tag_free = 1'b1;
  jobs[0].no_traffic = 1'b1;
  sb.release_data(jobs[0]);
  fork
    begin
      wait (u_dut.u_regs.u_queue.desc_valid_o === 1'b1);
      flip_flop("u_dut.u_regs.u_queue.out_desc_q", 37);
    end
  join_none
  host.set_ctrl(1'b1, 1'b1);
  host.drain(500_000);
  host.apb_read(RegEccQueue, value);
  if (value[31:16] != 16'd1) sb.fail($sformatf("ECC_QUEUE 0x%08h, expected one uncorrectable read", value));
  $display("upset_desc_answer: lost record %s", record_text(jobs[0].record));
  host.apb_write(RegHaltClear, 32'h1);
  finish_test();
endtask

// one copy of each triplicated register class of the register unit, flipped while jobs run:
// every upset is counted in TMR_MISMATCH and nothing else changes
task automatic test_upset_regs_tmr();
  string       names[$];
  mnc_desc_t   desc;
  mnc_tb_job   job;
  logic [31:0] value;
  names = '{
    "u_dut.u_regs.u_cfg.u_reported.u_copy0.value_q",
    "u_dut.u_regs.u_status.u_flags.u_copy1.value_q",
    "u_dut.u_regs.u_status.u_coalesce.u_copy2.value_q",
    "u_dut.u_regs.u_status.u_counters.u_copy0.value_q",
    "u_dut.u_regs.u_read_state.u_copy1.value_q",
    "u_dut.u_regs.u_log.u_forward.u_copy2.value_q"
  };
  bring_up();
  init_upset_places();
  host.apb_write(RegIrqCoalesce, 32'h0004_0003);
  foreach (names[i]) begin
    int place;
    place = find_upset_place(names[i]);
    if (place < 0) $fatal(1, "no flop place %s in the generated list", names[i]);
    host.apb_write(RegTmrMismatch, 32'h0);
    desc = job_at(small_bg2(16'(16'h7e00 + i)), i % 8);
    stage_input(desc, 0);
    host.push_job(desc, i % NumQueues, 1'b1, job);
    host.idle(200);
    flip_flop(names[i], $urandom_range(int'(upset_places[place].bits) - 1, 0));
    host.drain(500_000);
    host.apb_read(RegTmrMismatch, value);
    if (value[15:0] == 0) sb.fail($sformatf("a flip of %s was not counted", names[i]));
  end
  host.apb_check(RegStatus, 32'h0, StatusCfgParity | StatusRecordLost);
  finish_test();
endtask
