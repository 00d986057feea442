// decoder done records, seen on the ports of the decoder instance
mnc_dec_done_t dec_done_seen[$];

always @(posedge clk) begin
  if (rst_n && u_dut.u_dec.done_valid_o === 1'b1 && u_dut.u_dec.done_ready_i === 1'b1) begin
    dec_done_seen.push_back(u_dut.u_dec.done_o);
  end
end

// one job of two blocks decoded as a pair, block `early` from a noisy zero codeword and the
// other from random LLRs, so one half stops early and the other runs to max_iter; blocks of
// different lengths activate different extension layers in the two halves
task automatic dual_early_job(input bit bg, input int unsigned zc, input int unsigned e0,
                              input int unsigned e1, input int unsigned max_iter,
                              input int unsigned early,
                              input int unsigned slot, input int mean, input int spread,
                              input logic [15:0] tag, output mnc_tb_job job);
  mnc_desc_t       desc;
  longint unsigned addr;
  int unsigned     e       [2];
  e    = '{e0, e1};
  desc = make_desc(bg, zc, (bg_k(bg, zc) - 48) / 8 * 8 + 24, 2, e0, 2, 0, 0, max_iter, tag);
  desc.dual_allowed = 1'b1;
  desc.e1_first = 8'd1;
  desc.e1 = EWidth'(e1);
  desc = job_at(desc, slot);
  addr = in_addr_of(desc);
  for (int unsigned r = 0; r < 2; r++) begin
    if (r == early) stage_zero_codeword(addr, 64'(e[r]), mean, spread);
    else stage_random_llrs(addr, 64'(e[r]), 40);
    addr += 64'(e[r]);
  end
  host.push_job(desc, 0, 1'b1, job);
endtask

// the model must see one half stop early and the other run on, or the test proves nothing
function automatic void check_dual_early_model(input mnc_tb_job job, input int unsigned early);
  mnc_model_blk fast;
  mnc_model_blk slow;
  int unsigned  split;
  fast = job.model.blks[early];
  slow = job.model.blks[1-early];
  $display("dual_early tag %h: model block %0d %0d iterations converged %0d, block %0d %0d iterations converged %0d",
           job.desc.tag, early, fast.iters, fast.converged, 1 - early, slow.iters, slow.converged);
  if (!fast.converged || fast.iters >= int'(job.desc.max_iter) || !fast.crc_ok) begin
    sb.fail($sformatf("tag %h: block %0d is not predicted to stop early", job.desc.tag, early));
  end
  if (slow.converged || slow.iters != int'(job.desc.max_iter)) begin
    sb.fail($sformatf("tag %h: block %0d is not predicted to run to its limit", job.desc.tag,
                      1 - early));
  end
  split = 0;
  foreach (job.model.dec.one_half[i]) split += job.model.dec.one_half[i];
  $display("dual_early tag %h: stream of %0d layers, %0d active in one half only", job.desc.tag,
           job.model.dec.stream.size(), split);
  if (job.desc.e0 != job.desc.e1 && split == 0) begin
    sb.fail($sformatf("tag %h: blocks of different lengths share every layer", job.desc.tag));
  end
endfunction

// the pair's done record, per half, against the model's blocks, in job order
function automatic void check_dual_early_done(input mnc_tb_job job);
  mnc_dec_done_t done;
  bit            found;
  found = 1'b0;
  while (dec_done_seen.size() != 0 && !found) begin
    done  = dec_done_seen.pop_front();
    found = done.dual && done.status == StageOk;
  end
  if (!found) begin
    sb.fail($sformatf("tag %h: no dual-mode done record from the decoder", job.desc.tag));
    return;
  end
  for (int unsigned h = 0; h < 2; h++) begin
    if (int'(done.iters[h]) != job.model.blks[h].iters ||
        done.converged[h] != job.model.blks[h].converged) begin
      sb.fail($sformatf("tag %h half %0d: decoder %0d iterations converged %0d, model %0d and %0d",
                        job.desc.tag, h, done.iters[h], done.converged[h],
                        job.model.blks[h].iters, job.model.blks[h].converged));
    end
  end
endfunction

// the early block's record fields and its output bytes, which must be the zero block sent
function automatic void check_dual_early_output(input mnc_tb_job job, input int unsigned early);
  int unsigned     bytes;
  int unsigned     wrong;
  longint unsigned base;
  if (job.seen != 1) begin
    sb.fail($sformatf("tag %h posted %0d records", job.desc.tag, job.seen));
    return;
  end
  if (int'(job.record.total_iter) != job.model.blks[early].iters + int'(job.desc.max_iter) ||
      int'(job.record.max_iter_used) != int'(job.desc.max_iter) ||
      job.record.unconverged != 1 || int'(job.record.first_fail_cb) != 1 - early ||
      job.record.status != StatusFail) begin
    sb.fail($sformatf("tag %h: record %s", job.desc.tag, record_text(job.record)));
  end
  bytes = (int'(job.desc.kprime) - 24) / 8;
  base  = mnc_model_job::addr_of(job.desc.out_addr_hi, job.desc.out_addr_lo) + 64'(early * bytes);
  wrong = 0;
  for (int unsigned b = 0; b < bytes; b++) begin
    if (u_mem.read_byte(base + 64'(b)) != 8'h00) wrong++;
  end
  if (wrong != 0) begin
    sb.fail($sformatf("tag %h: %0d of %0d output bytes of the early block %0d are not zero",
                      job.desc.tag, wrong, bytes, early));
  end
  $display("dual_early tag %h: record %s, early block %0d output %0d bytes, %0d wrong",
           job.desc.tag, record_text(job.record), early, bytes, wrong);
endfunction

// dual-block mode where one block of the pair terminates early and the other runs to its limit
task automatic test_dual_early();
  mnc_tb_job jobs[3];
  int unsigned early[3] = '{0, 1, 0};
  bring_up(1'b1, 1'b1);
  dec_done_seen.delete();

  // lower half early, upper half early, then a small lifting size
  dual_early_job(ModelBg2, 96, 1200, 2400, 8, early[0], 0, 16, 13, 16'h1701, jobs[0]);
  dual_early_job(ModelBg1, 64, 1600, 2600, 6, early[1], 1, 14, 15, 16'h1702, jobs[1]);
  dual_early_job(ModelBg2, 15, 300, 300, 5, early[2], 2, 24, 4, 16'h1703, jobs[2]);
  foreach (jobs[i]) check_dual_early_model(jobs[i], early[i]);
  host.drain(2_000_000);
  foreach (jobs[i]) begin
    check_dual_early_done(jobs[i]);
    check_dual_early_output(jobs[i], early[i]);
  end
  finish_test();
endtask

// read classes and cycles per iteration of single-block jobs, the decoder's counts against the
// model's cycle model
class dec_paths_expect;
  string       label;
  bit          bg;
  int unsigned limit;
  int unsigned iterations;
  int unsigned fresh   [$];
  int unsigned forward [$];
  int unsigned residue [$];
  int unsigned stalled [$];
  longint      cycles  [$];
endclass

dec_paths_expect dec_paths_queue[$];
int unsigned     dec_paths_seen;
int unsigned     dec_paths_sample[6];
int unsigned     dec_paths_worst[2];
int unsigned     dec_paths_counted[2];

function automatic void check_dec_paths(input int unsigned sample[6]);
  dec_paths_expect expect_item;
  int unsigned     t;
  string           text;
  if (dec_paths_queue.size() == 0) begin
    sb.fail($sformatf("decoder counts of iteration %0d without an expected decode", sample[0]));
    return;
  end
  expect_item = dec_paths_queue[0];
  t = sample[0] - 1;
  if (t >= expect_item.cycles.size()) begin
    sb.fail($sformatf("%s: decoder counts of iteration %0d", expect_item.label, sample[0]));
    return;
  end
  text = $sformatf("%0d cycles, reads %0d fresh, %0d forwarded, %0d residue, %0d stalled",
                   sample[5], sample[1], sample[2], sample[3], sample[4]);
  $display("decoder paths %s iteration %0d: %s%s", expect_item.label, sample[0], text,
           (expect_item.limit != 0) ?
           $sformatf(", target %0d %s", expect_item.limit,
                     sample[5] <= expect_item.limit ? "met" : "MISSED") : "");
  if (expect_item.limit != 0) begin
    if (dec_paths_counted[expect_item.bg] == 0 || sample[5] > dec_paths_worst[expect_item.bg]) begin
      dec_paths_worst[expect_item.bg] = sample[5];
    end
    dec_paths_counted[expect_item.bg]++;
  end
  if (sample[1] != expect_item.fresh[t] || sample[2] != expect_item.forward[t] ||
      sample[3] != expect_item.residue[t] || sample[4] != expect_item.stalled[t] ||
      longint'(sample[5]) != expect_item.cycles[t]) begin
    sb.fail($sformatf(
            "%s iteration %0d: model %0d cycles, reads %0d fresh, %0d forwarded, %0d residue, %0d stalled",
            expect_item.label, sample[0], expect_item.cycles[t], expect_item.fresh[t],
            expect_item.forward[t], expect_item.residue[t], expect_item.stalled[t]));
  end
  dec_paths_seen++;
  if (sample[0] == expect_item.iterations) void'(dec_paths_queue.pop_front());
endfunction

always @(posedge clk) begin
  int unsigned sample[6];
  sample = '{u_dut.u_dec.u_ctl.u_paths.path_last.iteration, u_dut.u_dec.u_ctl.u_paths.path_last.fresh,
             u_dut.u_dec.u_ctl.u_paths.path_last.forward, u_dut.u_dec.u_ctl.u_paths.path_last.residue,
             u_dut.u_dec.u_ctl.u_paths.path_last.stalled, u_dut.u_dec.u_ctl.u_paths.path_last.cycles};
  if (rst_n && sample != dec_paths_sample && sample[0] != 0 && test_name == "dec_paths") begin
    check_dec_paths(sample);
  end
  dec_paths_sample = sample;
end

task automatic test_dec_paths();
  int unsigned     sizes[2] = '{384, 16};
  int unsigned     iterations;
  mnc_desc_t       desc;
  mnc_tb_job       job;
  dec_paths_expect expect_item;
  bit              met;
  bring_up(1'b0);
  dec_paths_seen = 0;
  dec_paths_worst = '{default: 0};
  dec_paths_counted = '{default: 0};
  iterations = 4;
  for (int bg = 0; bg < 2; bg++) begin
    foreach (sizes[i]) begin
      desc = make_desc(bg[0], sizes[i], bg_k(bg[0], sizes[i]), 1, bg_n(bg[0], sizes[i]), 2, 0, 0,
                       iterations, 16'(32'h1800 + 2 * bg + i));
      desc.early_term = 1'b0;
      desc = job_at(desc, 2 * bg + i);
      stage_input(desc, 1);
      host.push_job(desc, 0, 1'b1, job);
      expect_item = new();
      expect_item.label = $sformatf("BG%0d Zc %0d", bg + 1, sizes[i]);
      expect_item.bg = bg[0];
      expect_item.limit = (sizes[i] != 384) ? 0 : iteration_budget(bg[0]);
      expect_item.iterations = iterations;
      expect_item.fresh = job.model.dec.seq.num_fresh;
      expect_item.forward = job.model.dec.seq.num_forward;
      expect_item.residue = job.model.dec.seq.num_residue;
      expect_item.stalled = job.model.dec.seq.num_stalled;
      expect_item.cycles = job.model.dec.seq.cycles;
      if (job.model.dec.stream.size() != sched_layers(bg[0])) begin
        sb.fail($sformatf("%s: %0d of %0d layers active", expect_item.label,
                          job.model.dec.stream.size(), sched_layers(bg[0])));
      end
      dec_paths_queue.push_back(expect_item);
      host.drain(2_000_000);
    end
  end

  // worst iteration of the decoder's counts at Zc 384, both base graphs printed first
  met = 1'b1;
  for (int bg = 0; bg < 2; bg++) begin
    met &= judge_figure($sformatf("cycles per iteration BG%0d Zc 384, worst of %0d decoder counts",
                                  bg + 1, dec_paths_counted[bg]), dec_paths_counted[bg] != 0,
                        real'(dec_paths_worst[bg]), real'(iteration_budget(bg[0])), 1'b1,
                        "cycles");
  end
  if (dec_paths_seen != 4 * iterations) begin
    sb.fail($sformatf("decoder counts seen for %0d iterations, expected %0d", dec_paths_seen,
                      4 * iterations));
  end
  if (!met) sb.fail("cycles per iteration at Zc 384 missed or not measured");
  finish_test();
endtask

function automatic int unsigned sched_layers(input bit bg);
  return sb.sched.num_layers(bg);
endfunction

// One dual-mode pair of two blocks of different lengths from noisy zero codewords. The channel
// mean is raised until the model has the two blocks stop in different iterations, so the
// decoder writes one half of its RAM words while the other half holds a stopped block.
task automatic dual_split_job(input bit bg, input int unsigned zc, input int unsigned e0,
                              input int unsigned e1, input int unsigned slot,
                              input logic [15:0] tag);
  mnc_desc_t    desc;
  mnc_model_job trial;
  bit           split;
  desc = make_desc(bg, zc, (bg_k(bg, zc) - 48) / 8 * 8 + 24, 2, e0, 2, 0, 0, 8, tag);
  desc.dual_allowed = 1'b1;
  desc.e1_first = 8'd1;
  desc.e1 = EWidth'(e1);
  desc = job_at(desc, slot);
  split = 1'b0;
  for (int mean = 1; mean <= 12 && !split; mean++) begin
    stage_zero_codeword(in_addr_of(desc), total_e(desc), mean, 14);
    trial = new(Cfg.ZMax);
    trial.run(desc, sb.ctrl, sb.sched, sb.exp_mem);
    split = trial.blks[0].iters != trial.blks[1].iters;
    if (split) begin
      $display("dual_split tag %h: Zc %0d, channel mean %0d, blocks stop after %0d and %0d",
               tag, zc, mean, trial.blks[0].iters, trial.blks[1].iters);
    end
  end
  if (!split) $fatal(1, "tag %h: no channel mean gave blocks that stop apart", tag);
  if (!trial.pairs_blocks()) $fatal(1, "tag %h: the model does not pair the blocks", tag);
  host.push(desc);
endtask

task automatic test_dual_split();
  bring_up(1'b1, 1'b1);
  dual_split_job(ModelBg2, 8, 2000, 1250, 0, 16'h1e01);
  dual_split_job(ModelBg1, 24, 2000, 1248, 1, 16'h1e02);
  dual_split_job(ModelBg2, 48, 2000, 1250, 2, 16'h1e03);
  host.drain(2_000_000);
  finish_test();
endtask
