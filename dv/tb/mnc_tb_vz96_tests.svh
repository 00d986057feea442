// dual-block pairing in the 96-lane build

typedef struct packed {
  bit          bg;
  int unsigned zc;
  int unsigned num_cb;
  int unsigned e0;
  int unsigned e1;
  bit          dual_allowed;
  bit          combine;
} pairing_shape_t;

// Zc 24, 40 and 48 lie at or below ZMax/2 and pair, Zc 52, 64 and 96 lie above and decode
// singly, as does the Zc 40 job without DUAL_ALLOWED. Block 1 gets 6400 LLRs, so that its load
// takes 25 bursts and its last AR comes several hundred cycles after the load starts.
localparam int unsigned PairingShapes = 7;
localparam pairing_shape_t PairingShape[PairingShapes] = '{
    '{ModelBg2, 40, 3, 1400, 6400, 1'b1, 1'b0},
    '{ModelBg1, 48, 4, 6400, 6400, 1'b1, 1'b1},
    '{ModelBg2, 52, 2, 1800, 6400, 1'b1, 1'b1},
    '{ModelBg1, 64, 2, 6400, 6400, 1'b1, 1'b0},
    '{ModelBg2, 96, 3, 6400, 6400, 1'b1, 1'b0},
    '{ModelBg2, 40, 2, 6400, 6400, 1'b0, 1'b0},
    '{ModelBg1, 24, 2, 1200, 6400, 1'b1, 1'b0}
};

function automatic mnc_desc_t pairing_desc(input pairing_shape_t shape, input bit store,
                                           input int unsigned slot, input logic [15:0] tag);
  mnc_desc_t desc;
  desc = make_desc(shape.bg, shape.zc, bg_k(shape.bg, shape.zc) - 16, shape.num_cb, shape.e1, 2, 0,
                   0, 8, tag);
  desc.e0 = EWidth'(shape.e0);
  desc.e1_first = 8'd1;
  desc.dual_allowed = shape.dual_allowed;
  desc.harq_store = store;
  desc.harq_combine = store && shape.combine;
  return job_at(desc, slot);
endfunction

// A combining job adds its LLRs to regions that hold an earlier reception of the same zero
// codeword, so that every job decodes.
function automatic void stage_pairing_input(input mnc_desc_t desc);
  stage_zero_codeword(in_addr_of(desc), total_e(desc), 7, 9);
  if (!desc.harq_combine) return;
  for (int unsigned r = 0; r < int'(desc.num_cb); r++) begin
    stage_zero_codeword(harq_addr_of(desc) + 64'(r) * harq_stride(int'(desc.ncb)), 64'(desc.ncb), 5,
                        9);
  end
endfunction

function automatic bit pairs_by_spec(input mnc_desc_t desc, input bit dual_en);
  return dual_en && desc.dual_allowed && int'(desc.zc) <= int'(Cfg.ZMax) / 2;
endfunction

function automatic longint unsigned block_in_addr(input mnc_desc_t desc, input int unsigned cb);
  longint unsigned addr;
  addr = in_addr_of(desc);
  for (int unsigned r = 0; r < cb; r++) addr += (r < int'(desc.e1_first)) ? desc.e0 : desc.e1;
  return addr;
endfunction

function automatic longint unsigned last_read_in(input longint unsigned lo,
                                                 input longint unsigned hi);
  longint unsigned last;
  last = 0;
  foreach (u_mem.ar_log[i]) begin
    if (u_mem.ar_log[i] >= lo && u_mem.ar_log[i] <= hi && u_mem.ar_cycle_log[i] > last)
      last = u_mem.ar_cycle_log[i];
  end
  return last;
endfunction

function automatic longint unsigned first_write_in(input longint unsigned lo,
                                                   input longint unsigned hi);
  longint unsigned first;
  first = '1;
  foreach (u_mem.write_log[i]) begin
    if (u_mem.write_log[i].addr >= lo && u_mem.write_log[i].addr <= hi &&
        u_mem.write_log[i].aw_cycle < first)
      first = u_mem.write_log[i].aw_cycle;
  end
  return first;
endfunction

// With CTRL.OVERLAP clear a block is loaded only after the block before it has left, unless
// the two share a slot. Block b + 1 therefore makes its last read before the first write of
// block b's output exactly when b and b + 1 are a pair. Block b's output request starts at the
// word that holds stream bit b L, L = K' - 24, and is issued before its data. The next block's
// first burst can start on the beat that holds the end of block b + 1, so that beat is left out.
function automatic void check_pairing(input mnc_tb_job job, input bit expected);
  mnc_desc_t       desc;
  int unsigned     emitted;
  longint unsigned out_end;
  desc = job.desc;
  emitted = int'(desc.kprime) - ((desc.num_cb > 1) ? 24 : 0);
  out_end = out_addr_of(desc) + (64'(desc.num_cb) * 64'(emitted) + 7) / 8 - 1;

  if (job.model != null && job.model.pairs_blocks() != expected) begin
    sb.fail($sformatf(
            "tag %h, Zc %0d: the model %s the blocks, the rule Zc <= ZMax/2 = %0d %s",
            desc.tag,
            desc.zc,
            job.model.pairs_blocks() ? "pairs" : "does not pair",
            Cfg.ZMax / 2,
            expected ? "pairs them" : "does not"
            ));
  end

  for (int unsigned b = 0; b + 1 < int'(desc.num_cb); b += 2) begin
    longint unsigned upper_lo;
    longint unsigned last_read;
    longint unsigned first_write;
    bit              paired;
    upper_lo = block_in_addr(desc, b + 1);
    last_read = last_read_in(upper_lo, (block_in_addr(desc, b + 2) & ~64'hf) - 1);
    first_write = first_write_in(out_addr_of(desc) + 16 * ((64'(b) * 64'(emitted)) / 128), out_end);
    if (last_read == 0 || first_write == '1) begin
      sb.fail($sformatf(
              "tag %h: no read of block %0d or no output write of block %0d", desc.tag, b + 1, b));
      continue;
    end
    paired = last_read < first_write;
    $display(
        "%s: tag %h Zc %0d blocks %0d and %0d: last read of %0d at %0d, first write of %0d at %0d, %s, expected %s",
        run_name, desc.tag, desc.zc, b, b + 1, b + 1, last_read, b, first_write,
        paired ? "paired" : "single", expected ? "paired" : "single");
    if (paired != expected) begin
      sb.fail($sformatf(
              "tag %h Zc %0d: blocks %0d and %0d were decoded %s, expected %s",
              desc.tag,
              desc.zc,
              b,
              b + 1,
              paired ? "as a pair" : "singly",
              expected ? "as a pair" : "singly"
              ));
    end
  end
endfunction

// One job at a time with overlap clear, so that the order of its loads and its output shows
// whether blocks were paired. Every record, output and region is compared with the model.
task automatic run_pairing(input bit store, input int unsigned first = 0,
                           input int unsigned last = PairingShapes - 1);
  mnc_desc_t desc;
  mnc_tb_job job;
  require_zmax96(run_name);
  bring_up(1'b0, 1'b1);
  for (int unsigned i = first; i <= last; i++) begin
    desc = pairing_desc(PairingShape[i], store, i, 16'(16'h9a00 + 16 * store + i));
    stage_pairing_input(desc);
    host.push_job(desc, 0, 1'b1, job);
    host.drain(2_000_000);
    if (job.model.record.status != StatusOk)
      sb.fail($sformatf("tag %h: the model does not decode the job", desc.tag));
    check_pairing(job, pairs_by_spec(desc, 1'b1));
  end
  finish_test();
endtask

task automatic test_zmax96_dual_pairing();
  run_pairing(1'b0);
endtask

task automatic test_zmax96_dual_harq();
  run_pairing(1'b1);
endtask

// Zc 48 and Zc 52 only, on either side of ZMax/2, both combining and storing
task automatic test_zmax96_dual_boundary();
  run_pairing(1'b1, 1, 2);
endtask

// The same shapes pushed at once with overlap set, every other one storing its regions, and
// against the model only, because loads and outputs then overlap in either mode.
task automatic test_zmax96_dual_overlap();
  mnc_desc_t desc;
  mnc_tb_job job;
  require_zmax96(run_name);
  bring_up(1'b1, 1'b1);
  for (int unsigned i = 0; i < PairingShapes; i++) begin
    desc = pairing_desc(PairingShape[i], i % 2 == 0, i, 16'(16'h9a40 + i));
    stage_pairing_input(desc);
    host.push_job(desc, i % 3, 1'b1, job);
    if (job.model.pairs_blocks() != pairs_by_spec(desc, 1'b1))
      sb.fail($sformatf("tag %h, Zc %0d: the model pairs against Zc <= ZMax/2", desc.tag, desc.zc));
  end
  host.drain(4_000_000);
  foreach (sb.posted[i]) $display("%s: %s", run_name, record_text(sb.posted[i].record));
  finish_test();
endtask
