// directed cases

localparam string DirectedCases = "dv/tests/cases/directed";

// a clean case of the directed folder at a job slot, with its LLRs in memory
function automatic mnc_desc_t stage_directed(input string name, input int unsigned slot,
                                             input logic [15:0] tag, output mnc_model_case item);
  mnc_desc_t desc;
  item = new();
  if (item.load(DirectedCases, name) != 0)
    $fatal(1, "cannot read case %s in %s", name, DirectedCases);
  desc = item.desc(InAddr + 64'(slot) * JobStride, OutAddr + 64'(slot) * JobStride,
                   HarqAddr + 64'(slot) * JobStride);
  desc.tag = tag;
  for (int unsigned b = 0; b < item.get("llr_bytes"); b++)
    poke(in_addr_of(desc) + 64'(b), item.llr[b]);
  return desc;
endfunction

// a clean case must decode in the model, and the output must be the transmitted block
function automatic void check_transmitted(input mnc_model_case item, input mnc_tb_job job);
  int unsigned wrong;
  $display("%s: model %s, output %s", item.name, record_text(job.model.record),
           job.seen != 0 ? record_text(job.record) : "no record");
  if (job.model.record.status != StatusOk) begin
    sb.fail($sformatf("the model does not decode the clean case %s", item.name));
    return;
  end
  wrong = 0;
  for (int unsigned b = 0; b < item.get("out_bytes"); b++) begin
    if (u_mem.read_byte(out_addr_of(job.desc) + 64'(b)) != item.tb[b]) wrong++;
  end
  if (wrong != 0) begin
    sb.fail($sformatf("%s: %0d output bytes differ from the transmitted block", item.name,
                      wrong));
  end
endfunction

function automatic void require_zmax96(input string name);
  if (Cfg.ZMax != 96)
    $fatal(1, "%s runs in the 96-lane build only, this build has ZMax %0d", name, Cfg.ZMax);
endfunction

// BG1 at Zc 8, so positions 110 and 111 share a bank word with lanes 0 to 5 of column 15
task automatic test_zmax96_bank_rmw();
  mnc_model_case item;
  mnc_desc_t     desc;
  mnc_tb_job     job;
  require_zmax96("zmax96_bank_rmw");
  bring_up();
  desc = stage_directed("bg1_z8_clean", 0, 16'h9601, item);
  host.push_job(desc, 0, 1'b1, job);
  host.drain(200_000);
  check_transmitted(item, job);
  finish_test();
endtask

// Region 0 against the combining rule worked out here for rv 0 without fillers or repetition,
// where input value p lands on position n of the deinterleaver
function automatic void check_rv0_region(input mnc_desc_t desc, input byte unsigned start[$]);
  int unsigned e;
  int unsigned qm;
  int unsigned ncb;
  int unsigned wrong;
  int          value[$];
  e   = int'(desc.e0);
  qm  = int'(desc.qm);
  ncb = int'(desc.ncb);
  if (desc.rv != 0 || desc.filler != 0 || e > ncb || start.size() != ncb)
    $fatal(1, "check_rv0_region takes rv 0, no fillers, E up to Ncb and Ncb start values");
  foreach (start[k]) value.push_back(int'($signed(start[k])));
  for (int unsigned p = 0; p < e; p++) begin
    int unsigned n;
    int          llr;
    n = (p % qm) * (e / qm) + p / qm;
    llr = int'($signed(u_mem.read_byte(in_addr_of(desc) + 64'(p))));
    value[n] = sat(value[n] + sat(llr, 31), 127);
  end
  wrong = 0;
  for (int unsigned k = 0; k < ncb; k++) begin
    byte unsigned seen;
    seen = u_mem.read_byte(harq_addr_of(desc) + 64'(k));
    if (int'($signed(seen)) != value[k]) begin
      wrong++;
      if (wrong <= MaxMismatches) begin
        sb.fail($sformatf("HARQ position %0d holds %0d, the combining rule gives %0d", k,
                          $signed(seen), value[k]));
      end
    end
  end
  if (wrong != 0)
    sb.fail($sformatf("%0d of %0d HARQ positions differ from the combining rule", wrong, ncb));
endfunction

// a BG2 block at Zc 8 with HARQ_STORE, the 160 received positions stored and the rest zero
task automatic test_zmax96_harq_store();
  mnc_model_case item;
  mnc_desc_t     desc;
  mnc_tb_job     job;
  byte unsigned  zeros[$];
  require_zmax96("zmax96_harq_store");
  bring_up();
  desc = stage_directed("bg2_z8_clean", 0, 16'h9602, item);
  desc.harq_store = 1'b1;
  host.push_job(desc, 0, 1'b1, job);
  host.drain(200_000);
  check_transmitted(item, job);
  for (int unsigned k = 0; k < int'(desc.ncb); k++) zeros.push_back(8'h00);
  check_rv0_region(desc, zeros);
  finish_test();
endtask

// the same block combined onto a preloaded region near saturation, and the sum stored
task automatic test_zmax96_harq_combine();
  mnc_model_case item;
  mnc_desc_t     desc;
  mnc_tb_job     job;
  byte unsigned  start[$];
  require_zmax96("zmax96_harq_combine");
  bring_up();
  desc = stage_directed("bg2_z8_clean", 0, 16'h9603, item);
  desc.harq_combine = 1'b1;
  desc.harq_store = 1'b1;
  stage_harq_regions(desc);
  for (int unsigned k = 0; k < int'(desc.ncb); k++)
    start.push_back(u_mem.read_byte(harq_addr_of(desc) + 64'(k)));
  host.push_job(desc, 0, 1'b1, job);
  host.drain(200_000);
  $display("zmax96_harq_combine: model %s, output %s", record_text(job.model.record),
           job.seen != 0 ? record_text(job.record) : "no record");
  check_rv0_region(desc, start);
  finish_test();
endtask

// Zc 384 blocks with HARQ_STORE whose second deinterleaver stream starts at k0 + E / Qm of
// 32768 or more: rv 3 with Qm 2 and Qm 4, and rv 2
task automatic test_ncb_rv3_z384_wrap();
  string         names[3] = '{"bg1_z384_rv3_qm2", "bg1_z384_rv3_qm4", "bg1_z384_rv2_qm2"};
  mnc_model_case item[3];
  mnc_tb_job     job[3];
  mnc_desc_t     desc;
  bring_up(1'b1);
  foreach (names[i]) begin
    desc = stage_directed(names[i], i, 16'(16'h3840 + i), item[i]);
    desc.harq_store = 1'b1;
    host.push_job(desc, 0, 1'b1, job[i]);
  end
  host.drain(4_000_000);
  foreach (job[i]) check_transmitted(item[i], job[i]);
  finish_test();
endtask

// the stored region of a one-block HARQ_STORE job against the model's
function automatic void check_model_region(input mnc_model_case item, input mnc_tb_job job);
  int unsigned ncb;
  int unsigned wrong;
  int unsigned missing;
  ncb = int'(job.desc.ncb);
  $display("%s: model %s, output %s", item.name, record_text(job.model.record),
           job.seen != 0 ? record_text(job.record) : "no record");
  if (job.seen != 0 && job.record.status == StatusInvalid)
    sb.fail($sformatf("%s: the descriptor was refused as INVALID", item.name));
  wrong   = 0;
  missing = 0;
  for (int unsigned k = 0; k < ncb; k++) begin
    longint unsigned addr;
    byte unsigned    seen;
    addr = harq_addr_of(job.desc) + 64'(k);
    seen = u_mem.read_byte(addr);
    if (!job.model.harq_out.exists(addr)) begin
      missing++;
    end else if (seen != job.model.harq_out[addr]) begin
      wrong++;
      if (wrong <= MaxMismatches) begin
        sb.fail($sformatf("%s: HARQ position %0d holds %0d, the model gives %0d", item.name, k,
                          $signed(seen), $signed(job.model.harq_out[addr])));
      end
    end
  end
  if (missing != 0)
    sb.fail($sformatf("%s: the model stored %0d of %0d positions", item.name, ncb - missing, ncb));
  if (wrong != 0)
    sb.fail($sformatf("%s: %0d of %0d HARQ positions differ from the model", item.name, wrong,
                      ncb));
endfunction

// Ncb = K - 2 Zc with HARQ_STORE, so the fillers reach Ncb and k0 is a filler position: BG2 Zc 22
// rv 3, BG1 Zc 8 rv 3 and BG2 Zc 10 rv 2. The buffer holds no parity bit, so the blocks are not
// expected to decode, and the record and the region follow the model.
task automatic test_ncb_fillers_wrap();
  string names[3] = '{"bg2_z22_ncb_fillers_rv3", "bg1_z8_ncb_fillers_rv3",
                      "bg2_z10_ncb_fillers_rv2"};
  mnc_model_case item[3];
  mnc_tb_job     job[3];
  mnc_desc_t     desc;
  bring_up();
  foreach (names[i]) begin
    desc = stage_directed(names[i], i, 16'(16'h1760 + i), item[i]);
    desc.harq_store = 1'b1;
    host.push_job(desc, 0, 1'b1, job[i]);
  end
  host.drain(500_000);
  foreach (job[i]) check_model_region(item[i], job[i]);
  finish_test();
endtask

// K' = 2 Zc, so the fillers start at position 0 and a stream that wraps at Ncb resumes at F:
// BG2 Zc 16 rv 0 stored, the same block at rv 2 combined onto a staged region and stored, and
// BG1 Zc 24 rv 3 with Ncb 1000 stored
task automatic test_kprime_2zc();
  string         names[3] = '{"bg2_z16_kprime32_rv0", "bg2_z16_kprime32_rv2",
                              "bg1_z24_kprime48_rv3"};
  mnc_model_case item[3];
  mnc_tb_job     job[3];
  mnc_desc_t     desc;
  bring_up();
  foreach (names[i]) begin
    desc = stage_directed(names[i], i, 16'(16'h2c20 + i), item[i]);
    desc.harq_store = 1'b1;
    if (i == 1) begin
      desc.harq_combine = 1'b1;
      stage_harq_regions(desc);
    end
    host.push_job(desc, 0, 1'b1, job[i]);
  end
  host.drain(500_000);
  foreach (job[i]) check_model_region(item[i], job[i]);
  check_transmitted(item[0], job[0]);
  check_transmitted(item[2], job[2]);
  finish_test();
endtask

// Job A (HARQ_STORE, three blocks) faults on a DECERR of block 1's LLR read while block 0 is
// written back, and job B, pushed right after, loads into the slot that A released. Reads take
// 40 cycles (+abort_latency=N), which puts the error a few bursts into block 0's write-back. The
// window is checked on the write channel: the region's first AW comes before the error and its
// last AW after it.
task automatic test_harq_abort_reload();
  mnc_desc_t       first;
  mnc_desc_t       second;
  mnc_tb_job       faulted;
  mnc_tb_job       job;
  longint unsigned block_e;
  int unsigned     latency;
  // static, because a Verilator build stops at its start on a null pointer where a wait in a
  // fork reads an automatic variable
  static longint unsigned region_low;
  static longint unsigned region_high;
  static longint unsigned second_low;
  static longint unsigned second_high;
  static longint unsigned first_aw;
  static longint unsigned last_aw;
  static longint unsigned error_cycle;
  static longint unsigned load_cycle;
  latency = 40;
  void'($value$plusargs("abort_latency=%d", latency));
  bring_up(1'b1);
  u_mem.set_fixed_latency(latency);

  block_e = 704;
  first = job_at(make_desc(ModelBg1, 16, 352, 3, int'(block_e), 2, 0, 0, 3, 16'h5a00), 0);
  first.harq_store = 1'b1;
  stage_input(first, 0);
  second = job_at(make_desc(ModelBg2, 8, 80, 2, 200, 2, 0, 0, 8, 16'h5a01), 1);
  stage_input(second, 0);
  u_mem.inject_error(in_addr_of(first) + block_e, in_addr_of(first) + block_e + 15, 1, 1'b1, 1'b0,
                     AxiRespDecErr);

  // write-back of region 0, the error and B's first read, seen on the ports
  region_low  = harq_addr_of(first);
  region_high = region_low + harq_stride(int'(first.ncb)) - 1;
  second_low  = in_addr_of(second);
  second_high = second_low + total_e(second) - 1;
  first_aw    = 0;
  last_aw     = 0;
  error_cycle = 0;
  load_cycle  = 0;
  fork
    forever begin
      @(posedge clk);
      if (axi_req.aw_valid === 1'b1 && axi_resp.aw_ready === 1'b1 &&
          longint'(axi_req.aw.addr) >= region_low && longint'(axi_req.aw.addr) <= region_high) begin
        if (first_aw == 0) first_aw = cycle;
        last_aw = cycle;
      end
      if (error_cycle == 0 && axi_resp.r_valid === 1'b1 && axi_req.r_ready === 1'b1 &&
          axi_resp.r.resp === AxiRespDecErr)
        error_cycle = cycle;
      if (load_cycle == 0 && axi_req.ar_valid === 1'b1 && axi_resp.ar_ready === 1'b1 &&
          longint'(axi_req.ar.addr) >= second_low && longint'(axi_req.ar.addr) <= second_high)
        load_cycle = cycle;
    end
  join_none

  host.push_job(first, 0, 1'b1, faulted);
  faulted.status = StatusFault;
  faulted.check_fields = 1'b0;
  sb.release_data(faulted);
  host.push_job(second, 0, 1'b1, job);
  host.drain(1_000_000);
  $display("harq_abort_reload: region 0 AW from %0d to %0d, DECERR at %0d, B's first read at %0d",
           first_aw, last_aw, error_cycle, load_cycle);

  if (error_cycle == 0) sb.fail("block 1's LLR read was never answered with DECERR");
  else if (first_aw == 0 || first_aw > error_cycle || last_aw < error_cycle)
    sb.fail("the DECERR did not fall within block 0's write-back on the write channel");
  if (faulted.seen != 0) begin
    $display("harq_abort_reload: A %s", record_text(faulted.record));
    if (faulted.record.harq_incomplete != 0)
      sb.fail($sformatf("HARQ_INCOMPLETE %0d, expected 0 as block 0 had no write-back done",
                        faulted.record.harq_incomplete));
  end
  if (u_mem.errors_pending() != 0) sb.fail("the injected DECERR was never taken");
  finish_test();
endtask
