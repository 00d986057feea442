// every modulation order with fillers, on both base graphs, one with rv2 and a limited Ncb
task automatic test_fillers_qm();
  mnc_desc_t   desc;
  int unsigned qm_list[5] = '{1, 2, 4, 6, 8};
  bring_up();
  foreach (qm_list[i]) begin
    int unsigned qm;
    int unsigned zc;
    qm = qm_list[i];
    if (i % 2 == 0) begin
      zc   = 24 + 8 * i;
      desc = make_desc(ModelBg1, zc, 22 * zc - 3 * zc - 5, 1, e_for(70 * zc, qm), qm, 0, 0, 8,
                       16'(16'h2a00 + i));
    end else begin
      zc   = i == 1 ? 26 : 36;
      desc = make_desc(ModelBg2, zc, 10 * zc - 2 * zc - 3, 1, e_for(30 * zc + 11, qm), qm, 2,
                       10 * zc + 9 * zc, 8, 16'(16'h2a00 + i));
    end
    run_job(desc, i, 0);
  end

  // two blocks of unequal E, where the second block starts mid-beat
  desc = make_desc(ModelBg2, 36, 10 * 36 - 50, 2, e_for(1000, 6), 6, 1, 0, 8, 16'h2a10);
  desc.e1_first = 8'd1;
  desc.e1 = EWidth'(e_for(1206, 6));
  run_job(desc, 5, 0);
  host.drain(2_000_000);
  finish_test();
endtask

// A stores a region from LLRs that cannot decode, so its blocks fail. B combines onto that
// region with another redundancy version and stores the sum, and C combines onto B's sum.
task automatic test_harq_after_fail();
  mnc_desc_t desc[3];
  bring_up();
  desc[0] = job_at(harq_desc(2, 0, 16'h1b00), 0);
  desc[0].harq_store = 1'b1;
  stage_harq(desc[0]);
  stage_input(desc[0], 1);
  host.push(desc[0]);
  host.drain(1_000_000);
  if (sb.posted.size() != 0 && sb.posted[$].model.record.status == StatusOk)
    sb.fail("the job with random LLRs was expected to fail its CRCs");

  desc[1] = job_at(harq_desc(2, 2, 16'h1b01), 1);
  set_addresses(desc[1], in_addr_of(desc[1]), out_addr_of(desc[1]), harq_addr_of(desc[0]));
  desc[1].harq_combine = 1'b1;
  desc[1].harq_store = 1'b1;
  stage_input(desc[1], 0);
  host.push(desc[1]);
  host.drain(1_000_000);

  desc[2] = job_at(harq_desc(2, 3, 16'h1b02), 2);
  set_addresses(desc[2], in_addr_of(desc[2]), out_addr_of(desc[2]), harq_addr_of(desc[0]));
  desc[2].harq_combine = 1'b1;
  stage_input(desc[2], 0);
  host.push(desc[2]);
  host.drain(1_000_000);
  foreach (sb.posted[i]) begin
    $display("harq_after_fail: %s", record_text(sb.posted[i].model.record));
  end
  finish_test();
endtask

// Dual-block pairs in which one block cannot decode. The failing block runs to its iteration
// limit beside a block that converges early, in the first and in the second half of a pair.
task automatic test_dual_fail();
  mnc_desc_t       desc;
  longint unsigned first;
  bring_up(1'b1, 1'b1);
  for (int unsigned bad = 0; bad < 3; bad++) begin
    desc = make_desc(ModelBg2, 64, 10 * 64 - 24, 3, 1600, 2, 0, 0, 6, 16'(16'h1c00 + bad));
    desc.dual_allowed = 1'b1;
    desc = job_at(desc, bad);
    stage_input(desc, 0);
    first = in_addr_of(desc) + 64'(bad) * 64'(desc.e0);
    stage_random_llrs(first, 64'(desc.e0), 40);
    host.push(desc, bad);
  end

  // a pair of BG1 blocks, the second one failing
  desc = make_desc(ModelBg1, 48, 22 * 48 - 40, 2, 3200, 4, 0, 0, 5, 16'h1c10);
  desc.dual_allowed = 1'b1;
  desc = job_at(desc, 3);
  stage_input(desc, 0);
  stage_random_llrs(in_addr_of(desc) + 64'(desc.e0), 64'(desc.e1), 40);
  host.push(desc, 3);
  host.drain(4_000_000);
  foreach (sb.posted[i]) begin
    $display("dual_fail: %s", record_text(sb.posted[i].model.record));
    if (sb.posted[i].model.record.cb_crc_fail == 0)
      sb.fail($sformatf("job %h was expected to have a failing block", sb.posted[i].desc.tag));
  end
  finish_test();
endtask

// An rv0 job stores its region at Zc 384 and Qm 8, and rv2 and rv3 jobs combine onto it, the
// rv2 job storing the sum, all under the memory's random latency and backpressure
task automatic test_harq_zc384_qm8();
  mnc_desc_t desc[3];
  int unsigned rv_list[3] = '{0, 2, 3};
  int unsigned e_list[3] = '{12000, 9600, 7200};
  bring_up();
  foreach (desc[i]) begin
    desc[i] = make_desc(ModelBg1, 384, 22 * 384 - 200, 1, e_list[i], 8, rv_list[i], 0, 8,
                        16'(16'h1d00 + i));
    desc[i] = job_at(desc[i], i);
    if (i == 0) stage_harq(desc[0]);
    else set_addresses(desc[i], in_addr_of(desc[i]), out_addr_of(desc[i]), harq_addr_of(desc[0]));
    desc[i].harq_combine = i != 0;
    desc[i].harq_store = i != 2;
    stage_input(desc[i], 0);
    host.push(desc[i]);
  end
  host.drain(4_000_000);
  foreach (sb.posted[i]) begin
    $display("harq_zc384_qm8: %s", record_text(sb.posted[i].model.record));
  end
  finish_test();
endtask
