// Directed upsets of the protected state of rate recovery and the schedule unit. Each upset is
// forced for one clock at the cycle in which the state is used.

// compares the job's HARQ regions with the model and returns the count of wrong bytes
function automatic int unsigned harq_wrong(input mnc_tb_job job, output int unsigned compared);
  int unsigned wrong;
  wrong    = 0;
  compared = 0;
  foreach (job.model.harq_out[addr]) begin
    compared++;
    if (u_mem.read_byte(addr) != job.model.harq_out[addr] || !u_mem.written.exists(addr)) wrong++;
  end
  return wrong;
endfunction

typedef logic [31:0][7:0] protect_gran_t;

protect_gran_t protect_gran;
logic [127:0]  protect_beat;

// A corrected bank word of a combining load is upset at its write stage. The load ends RETRY,
// the block is loaded again, and output and region equal the model.
task automatic test_upset_rmw_word();
  mnc_desc_t   desc;
  mnc_tb_job   job;
  int unsigned wrong;
  int unsigned compared;
  bring_up();
  desc = job_at(harq_desc(1, 2, 16'h7f00), 0);
  desc.harq_combine = 1'b1;
  desc.harq_store = 1'b1;
  stage_harq(desc);
  stage_input(desc, 0);
  host.push_job(desc, 0, 1'b1, job);
  job.retries_free = 1'b1;

  while (u_dut.u_ratrec.state_q != mnc_ratrec_pkg::StRun) @(negedge clk);
  repeat (20) @(negedge clk);
  while (u_dut.u_ratrec.u_buf.w_valid_q !== 1'b1) @(negedge clk);
  protect_gran = u_dut.u_ratrec.u_buf.w_base_q ^ (protect_gran_t'(1) << 13);
  force u_dut.u_ratrec.u_buf.w_base_q = protect_gran;
  @(posedge clk);
  @(negedge clk);
  release u_dut.u_ratrec.u_buf.w_base_q;
  $display("upset_rmw_word: bank word bit 13 flipped at cycle %0d", cycle);

  host.drain(1_000_000);
  wrong = harq_wrong(job, compared);
  $display("upset_rmw_word: %s, %0d of %0d HARQ bytes differ", record_text(job.record), wrong,
           compared);
  if (job.record.status != StatusOk) sb.fail("the job did not end OK");
  if (job.record.retries != 1) sb.fail($sformatf("retries %0d, expected 1", job.record.retries));
  if (compared == 0 || wrong != 0) sb.fail("the HARQ region differs from the model");
  finish_test();
endtask

// A byte of a write-back beat is upset before it leaves. The write-back ends RETRY, is sent
// again, and the region equals the model.
task automatic test_upset_wb_funnel();
  mnc_desc_t   desc;
  mnc_tb_job   job;
  int unsigned wrong;
  int unsigned compared;
  bring_up();
  desc = job_at(harq_desc(2, 0, 16'h7f10), 0);
  desc.harq_store = 1'b1;
  stage_input(desc, 0);
  host.push_job(desc, 0, 1'b1, job);
  job.retries_free = 1'b1;

  while (u_dut.u_ratrec.u_wb.out_valid_q !== 1'b1) @(negedge clk);
  repeat (3) @(negedge clk);
  while (u_dut.u_ratrec.u_wb.out_valid_q !== 1'b1) @(negedge clk);
  protect_beat = u_dut.u_ratrec.u_wb.out_data_q ^ (128'(1) << 70);
  force u_dut.u_ratrec.u_wb.out_data_q = protect_beat;
  @(posedge clk);
  @(negedge clk);
  release u_dut.u_ratrec.u_wb.out_data_q;
  $display("upset_wb_funnel: beat bit 70 flipped at cycle %0d", cycle);

  host.drain(1_000_000);
  wrong = harq_wrong(job, compared);
  $display("upset_wb_funnel: %s, %0d of %0d HARQ bytes differ", record_text(job.record), wrong,
           compared);
  if (job.record.status != job.model.record.status) sb.fail("the status differs from the model's");
  if (job.record.retries != 1) sb.fail($sformatf("retries %0d, expected 1", job.record.retries));
  if (compared == 0 || wrong != 0) sb.fail("the HARQ region differs from the model");
  finish_test();
endtask

// A schedule word with one flipped bit is read by the decoder's stream, and the data of its
// repair is upset in the cycle of the write. The repair is dropped, the job ends OK without a
// retry, and the scrubber later writes the word correctly.
task automatic test_upset_sched_repair();
  mnc_desc_t              desc;
  mnc_tb_job              job;
  int unsigned            word;
  logic [MaxTmrWidth-1:0] saved;
  bit                     dropped;
  logic [157:0]           repair_data;
  bring_up();
  desc = job_at(upset_job(0, 16'h7f20), 0);
  stage_input(desc, 0);
  word  = 3;
  saved = ram_word(RamSched, word);
  ram_flip(RamSched, word, 21);
  host.push_job(desc, 0, 1'b1, job);
  job.corrected_free = 1'b1;
  job.check_fields = 1'b0;

  while (!(u_dut.u_sched.repair_pending_q === 1'b1 && u_dut.u_sched.load_wr_valid === 1'b0))
    @(negedge clk);
  repair_data = u_dut.u_sched.repair_data_q ^ (158'(1) << 100);
  force u_dut.u_sched.repair_data_q = repair_data;
  #1;
  dropped = u_dut.u_sched.ram_we !== 1'b1;
  @(posedge clk);
  @(negedge clk);
  release u_dut.u_sched.repair_data_q;
  $display("upset_sched_repair: repair of word %0d upset at cycle %0d, %s", word, cycle,
           dropped ? "dropped" : "written");

  host.drain(1_000_000);
  $display("upset_sched_repair: %s", record_text(job.record));
  if (!dropped) sb.fail("the upset repair was written");
  if (job.record.status != StatusOk) sb.fail("the job did not end OK");
  if (job.record.retries != 0) sb.fail($sformatf("retries %0d, expected 0", job.record.retries));
  for (int unsigned c = 0; c < 30_000; c++) begin
    if (ram_word(RamSched, word) === saved) break;
    @(negedge clk);
  end
  if (ram_word(RamSched, word) !== saved)
    sb.fail($sformatf("schedule word %0d was not repaired by the scrubber", word));
  finish_test();
endtask

typedef logic [mnc_ratrec_pkg::NumStreams-1:0][15:0][Cfg.ChWidth:0] protect_split_t;

protect_split_t protect_split;

// ends a directed upset job: the job must end OK with exactly one retry
task automatic expect_one_retry(input string name, input mnc_tb_job job);
  host.drain(2_000_000);
  $display("%s: %s", name, record_text(job.record));
  if (job.record.status != StatusOk) sb.fail($sformatf("%s: the job did not end OK", name));
  if (job.record.retries != 1) begin
    sb.fail($sformatf("%s: retries %0d, expected 1", name, job.record.retries));
  end
endtask

// Two loads of the rate-recovery split are upset. The first takes a value whose bit 0 and
// parity are both flipped at the split output, as a transient in the saturation would leave it,
// and the second a flipped bit of the checking copy while it waits for the engines. Each load
// ends RETRY and the job's output equals the model.
task automatic test_upset_split();
  mnc_desc_t desc;
  mnc_tb_job job;
  bring_up();

  if ($bits(protect_split) != $bits(u_dut.u_ratrec.gather_vals)) begin
    $fatal(1, "upset_split: the split output is %0d bits wide", $bits(u_dut.u_ratrec.gather_vals));
  end

  desc = job_at(upset_job(1, 16'h7f30), 0);
  stage_input(desc, 0);
  host.push_job(desc, 0, 1'b1, job);
  job.retries_free = 1'b1;
  while (u_dut.u_ratrec.state_q != mnc_ratrec_pkg::StRun) @(negedge clk);
  repeat (5) @(negedge clk);
  while (u_dut.u_ratrec.split_load !== 1'b1) @(negedge clk);
  protect_split = u_dut.u_ratrec.gather_vals;
  protect_split[0][0][0]           = ~protect_split[0][0][0];
  protect_split[0][0][Cfg.ChWidth] = ~protect_split[0][0][Cfg.ChWidth];
  force u_dut.u_ratrec.gather_vals = protect_split;
  @(posedge clk);
  @(negedge clk);
  release u_dut.u_ratrec.gather_vals;
  if (u_dut.u_ratrec.split_q.vals[0][0] !== protect_split[0][0]) begin
    sb.fail("the upset split value was not registered");
  end
  $display("upset_split: split value and parity flipped at cycle %0d", cycle);
  expect_one_retry("upset_split", job);

  desc = job_at(upset_job(1, 16'h7f31), 1);
  stage_input(desc, 0);
  host.push_job(desc, 0, 1'b1, job);
  job.retries_free = 1'b1;
  while (u_dut.u_ratrec.state_q != mnc_ratrec_pkg::StRun) @(negedge clk);
  repeat (5) @(negedge clk);
  while (u_dut.u_ratrec.split_valid !== 1'b1) @(negedge clk);
  protect_split = u_dut.u_ratrec.split_copy_q.vals;
  protect_split[0][0][2] = ~protect_split[0][0][2];
  force u_dut.u_ratrec.split_copy_q.vals = protect_split;
  @(posedge clk);
  @(negedge clk);
  release u_dut.u_ratrec.split_copy_q.vals;
  $display("upset_split: checking copy bit 2 flipped at cycle %0d", cycle);
  expect_one_retry("upset_split", job);
  finish_test();
endtask

// Two emit passes of the output stage are upset. In the first, one bit of the shared CRC
// engines' next state is flipped while they advance the TB CRC over an accepted word, and in the
// second one bit of the checking copy's register. Each pass is repeated from the TB CRC
// checkpoint, and the job ends OK with the model's output.
task automatic test_upset_tb_crc();
  // code of StEmit in the CRC unit's state, because Verilator stops on an enumeration item
  // that is named through the hierarchy
  localparam logic [2:0] CrcEmit = 3'd4;
  mnc_desc_t   desc;
  mnc_tb_job   job;
  logic [23:0] crc_flip;
  bring_up();

  desc = job_at(upset_job(1, 16'h7f40), 0);
  stage_input(desc, 0);
  host.push_job(desc, 0, 1'b1, job);
  job.retries_free = 1'b1;
  while (u_dut.u_crc.block_q.state != CrcEmit) @(negedge clk);
  while (u_dut.u_crc.data_fire !== 1'b1) @(negedge clk);
  crc_flip = u_dut.u_crc.crc_next ^ 24'h000020;
  force u_dut.u_crc.crc_next = crc_flip;
  @(posedge clk);
  @(negedge clk);
  release u_dut.u_crc.crc_next;
  if (u_dut.u_crc.stream_q.tb_crc !== crc_flip) sb.fail("the upset TB CRC was not registered");
  $display("upset_tb_crc: shared engine bit 5 flipped at cycle %0d", cycle);
  expect_one_retry("upset_tb_crc", job);

  desc = job_at(upset_job(1, 16'h7f41), 1);
  stage_input(desc, 0);
  host.push_job(desc, 0, 1'b1, job);
  job.retries_free = 1'b1;
  while (u_dut.u_crc.block_q.state != CrcEmit) @(negedge clk);
  while (u_dut.u_crc.data_fire !== 1'b1) @(negedge clk);
  @(negedge clk);
  crc_flip = u_dut.u_crc.u_check_shadow.state_q ^ 24'h001000;
  force u_dut.u_crc.u_check_shadow.state_q = crc_flip;
  @(posedge clk);
  @(negedge clk);
  release u_dut.u_crc.u_check_shadow.state_q;
  $display("upset_tb_crc: checking copy bit 12 flipped at cycle %0d", cycle);
  expect_one_retry("upset_tb_crc", job);
  finish_test();
endtask
