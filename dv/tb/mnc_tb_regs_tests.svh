// voted configuration registers, in the order of their place in the flop list
localparam logic [11:0] CfgRegs[10] = '{
  RegCtrl, RegIrqEnable, RegIrqCoalesce, RegRetryLimit, RegWdogLimit, RegSchedBaseLo,
  RegSchedBaseHi, RegAlpha0, RegAlpha1, RegThresh
};
localparam logic [31:0] StatusCfgParity = 32'h8;
localparam int unsigned CfgErrStage = 10;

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

// A flip of any bit in any copy of the configuration registers is voted out and counted in
// TMR_MISMATCH while a job runs. The register keeps its value, nothing is logged or flagged,
// and the job completes correctly. A staging word with a parity error still refuses the push.
task automatic test_upset_cfg();
  mnc_desc_t   desc;
  mnc_tb_job   job;
  logic [31:0] kept;
  logic [31:0] value;
  bring_up();
  init_upset_places();
  host.apb_write(RegLogCount, 32'h0);
  host.apb_write(RegIrqStatus, 32'h3f);
  desc = job_at(small_bg2(16'h7c03), 0);
  stage_input(desc, 0);
  host.push_job(desc, 1, 1'b1, job);

  for (int unsigned r = 0; r < 30; r++) begin
    int unsigned reg_index;
    int unsigned copy;
    reg_index = r % 10;
    copy = r / 10;
    host.apb_read(CfgRegs[reg_index], kept);
    host.apb_write(RegTmrMismatch, 32'h0);
    flip_flop($sformatf("u_dut.u_regs.u_cfg.u_value.u_copy%0d.value_q", copy),
              32 * reg_index + $urandom_range(31, 0));
    host.idle(4);
    host.apb_check(CfgRegs[reg_index], kept);
    host.apb_read(RegTmrMismatch, value);
    if (value[15:0] == 16'd0) begin
      sb.fail($sformatf("copy %0d of register 0x%03h flipped: TMR_MISMATCH did not count", copy,
                        CfgRegs[reg_index]));
    end
    host.apb_check(RegStatus, 32'h0, StatusCfgParity);
    host.apb_check(RegCfgErr, 32'h0);
  end
  host.drain(500_000);
  host.apb_check(RegLogCount, 32'h0, 32'h0000_ffff);
  host.apb_check(RegIrqStatus, 32'h0, IrqFault);

  // a staging word with a parity error refuses the push until it is written again
  desc = job_at(small_bg2(16'h7c10), 1);
  stage_input(desc, 0);
  host.stage_desc(desc);
  flip_flop("u_dut.u_regs.u_cfg.stage_q", 32 * 4 + 7);
  host.apb_check(RegCfgErr, 32'(1) << CfgErrStage);
  host.apb_check(RegStatus, StatusCfgParity, StatusCfgParity);
  host.apb_write_error(RegDescPush, 32'h0);
  host.stage_desc(desc);
  host.apb_check(RegCfgErr, 32'h0);
  host.apb_check(RegStatus, 32'h0, StatusCfgParity);
  host.apb_write(RegDescPush, 32'h0);
  job = sb.predict(desc, 0, 1'b1);
  job.push_cycle = cycle;
  finish_test();
endtask

// The answer register of the queues, flipped while the answer is presented: in a descriptor
// bit, in the lost flag and in a parity bit. Each entry is read again from the queue RAM and
// completes normally, and each re-read is counted as a corrected queue read. A fourth entry
// whose RAM word has one flipped bit is corrected on its first read, and a flip of its answer
// register then makes it DESC_LOST, because the second read is not corrected.
task automatic test_upset_desc_answer();
  string       names[4];
  int unsigned bits[4];
  mnc_desc_t   desc;
  mnc_tb_job   jobs[4];
  int unsigned word;
  names = '{"u_dut.u_regs.u_queue.out_desc_q", "u_dut.u_regs.u_queue.out_lost_q",
            "u_dut.u_regs.u_queue.out_parity_q", "u_dut.u_regs.u_queue.out_desc_q"};
  bits = '{37, 0, 3, 200};
  bring_up();
  init_upset_places();
  host.set_ctrl(1'b0, 1'b1);
  for (int unsigned j = 0; j < 4; j++) begin
    desc = job_at(small_bg2(16'(16'h7d00 + j)), j);
    stage_input(desc, 0);
    clear_writes();
    host.push_job(desc, 2, 1'b1, jobs[j]);
    host.idle(2);
  end
  watch_writes = 1'b0;
  if (queue_writes.size() == 0) $fatal(1, "no queue RAM write seen for a push");
  word = queue_writes[0];
  ram_flip(RamQueue, word, 5);
  jobs[3].status = StatusDescLost;
  jobs[3].check_fields = 1'b0;
  jobs[3].tag_free = 1'b1;
  jobs[3].no_traffic = 1'b1;
  sb.release_data(jobs[3]);
  fork
    begin
      for (int unsigned j = 0; j < 4; j++) begin
        wait (u_dut.u_regs.u_queue.desc_valid_o === 1'b1);
        flip_flop(names[j], bits[j]);
        wait (u_dut.u_regs.u_queue.desc_valid_o === 1'b0);
      end
    end
  join_none
  host.set_ctrl(1'b1, 1'b1);
  host.drain(500_000);
  host.apb_check(RegEccQueue, 32'h0001_0004);
  host.apb_check(RegStatus, 32'h0, StatusRecordLost);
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
    "u_dut.u_regs.u_cfg.u_value.u_copy0.value_q",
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
