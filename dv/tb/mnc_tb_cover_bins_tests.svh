// smallest lifting size of each lifting set above the tiny ones
localparam int unsigned CoverSetZc[8] = '{8, 6, 10, 7, 9, 11, 13, 15};
localparam int unsigned CoverQm[5] = '{1, 2, 4, 6, 8};

// job j takes base graph and lifting set j mod 16, Qm j / 4 and rv j mod 4, so 20 jobs meet every
// pair of both crosses
function automatic mnc_desc_t cover_sweep_desc(input int unsigned index, input bit encode,
                                               input logic [15:0] tag);
  mnc_desc_t   desc;
  bit          bg;
  int unsigned zc;
  int unsigned k;
  int unsigned n;
  int unsigned kprime;
  int unsigned ncb;
  int unsigned qm;
  bg = (index % 16) / 8;
  zc = CoverSetZc[index%8];
  k = bg_k(bg, zc);
  n = bg_n(bg, zc);
  qm = CoverQm[index/4];
  kprime = (index % 2 == 1) ? k - zc : k;
  ncb = (index % 3 == 0) ? k + (n - k) / 2 : n;
  desc = make_desc(bg, zc, kprime, 1, e_for(ncb + 8 * zc, qm), qm, index % 4, ncb, 8, tag);
  desc.crc16 = kprime < 64;
  if (encode) begin
    // the transport block of an encode job must be a whole number of bytes
    desc.op = OpEncode;
    desc.kprime = KWidth'(kprime - (kprime - (desc.crc16 ? 16 : 24)) % 8);
    desc.filler = KWidth'(k - int'(desc.kprime));
  end
  return desc;
endfunction

// every base graph and lifting set, Qm and rv, fillers, a limited Ncb, each HARQ mode, both
// block modes and both ends of the iterations
task automatic test_cover_bins_decode();
  mnc_desc_t desc;
  bring_up(1'b1, 1'b1);
  for (int unsigned j = 0; j < 20; j++) begin
    run_job(cover_sweep_desc(j, 1'b0, 16'(16'hd000 + j)), j, 0, j % 4);
  end
  host.drain(2_000_000);

  for (int unsigned mode = 1; mode < 4; mode++) begin
    desc = job_at(harq_desc(2, mode, 16'(16'hd100 + mode)), 20 + mode);
    desc.harq_combine = mode[0];
    desc.harq_store = mode[1];
    for (int unsigned r = 0; r < 2; r++) begin
      for (int unsigned b = 0; b < int'(desc.ncb); b++) begin
        poke(harq_addr_of(desc) + 64'(r) * harq_stride(int'(desc.ncb)) + 64'(b), 8'd8);
      end
    end
    stage_input(desc, 0);
    host.push(desc);
  end
  host.drain(2_000_000);

  // dual pairs that stop early and that run to the limit, and a single block at the limit
  desc = make_desc(ModelBg2, 16, 160, 2, 480, 2, 0, 0, 8, 16'hd200);
  desc.dual_allowed = 1'b1;
  run_job(desc, 24, 0);
  desc.tag = 16'hd201;
  desc.early_term = 1'b0;
  run_job(desc, 25, 0);
  desc = small_bg2(16'hd202);
  desc.early_term = 1'b0;
  run_job(desc, 26, 0);
  run_job(small_bg2(16'hd203), 27, 1);
  host.drain(2_000_000);
  finish_test();
endtask

// encode jobs of the same sweep, each checked by decoding what it wrote
task automatic test_cover_bins_encode();
  require_codec_build();
  bring_up();
  for (int unsigned j = 0; j < 20; j++) begin
    mnc_desc_t       desc;
    mnc_tb_job       encode_job;
    mnc_tb_job       decode_job;
    byte unsigned    no_stream[$];
    longint unsigned llr_addr;
    longint unsigned out_addr;
    int unsigned     tb_bytes;
    int unsigned     wrong;

    desc = job_at(cover_sweep_desc(j, 1'b1, 16'(16'hd300 + j)), j);
    tb_bytes = (int'(desc.kprime) - (desc.crc16 ? 16 : 24)) / 8;
    for (int unsigned b = 0; b < tb_bytes; b++) poke(in_addr_of(desc) + 64'(b), 8'($urandom));
    host.push_encode_job(desc, j % 4, no_stream, encode_job);
    for (longint unsigned b = 0; b < (total_e(desc) + 7) / 8; b++) begin
      sb.free_range[out_addr_of(desc)+b] = 1'b1;
    end
    host.drain(1_000_000);

    llr_addr = InAddr + 64'(20 + j) * JobStride;
    out_addr = OutAddr + 64'(20 + j) * JobStride;
    for (longint unsigned b = 0; b < total_e(desc); b++) begin
      poke(llr_addr + b, u_mem.read_byte(out_addr_of(desc) + b / 8)[b%8] ? 8'(-20) : 8'd20);
    end
    host.push_job(decode_of(desc, llr_addr, out_addr, 16'(16'hd380 + j)), 0, 1'b1, decode_job);
    if (decode_job.model.record.status != StatusOk) begin
      sb.fail($sformatf("cover_bins_encode: the model does not decode encode job %0d (%s)", j,
                        decode_job.model.record.status.name()));
    end
    host.drain(1_000_000);
    wrong = 0;
    for (int unsigned b = 0; b < tb_bytes; b++) begin
      if (u_mem.read_byte(out_addr + 64'(b)) != u_mem.read_byte(in_addr_of(desc) + 64'(b))) wrong++;
    end
    if (wrong != 0) sb.fail($sformatf("cover_bins_encode: job %0d decoded with %0d bytes wrong", j, wrong));
  end
  finish_test();
endtask

// 18 encode jobs posted against a ring of 16 that is read only once it is full, the last one
// INVALID because it asks for HARQ combining
task automatic test_cover_bins_encode_ring();
  mnc_tb_codec_case item;
  mnc_tb_job        job;
  mnc_desc_t        desc;
  logic [31:0]      head;
  longint unsigned  start;
  require_codec_build();
  bring_up();
  item = load_codec_case("bg2_z3_crc16");
  for (int unsigned j = 0; j < 17; j++) push_encode(item, j, 16'(16'hd400 + j), j % 4, job);
  desc = place_encode(item, 17, 16'hd411);
  desc.harq_combine = 1'b1;
  host.push(desc, 1, 1'b0);
  start = cycle;
  do begin
    host.idle(64);
    host.apb_read(RegRingHead, head);
  end while ((head - 32'(host.ring_tail)) % RingPtrMod != Cfg.RingDepth && cycle - start < 500_000);
  if ((head - 32'(host.ring_tail)) % RingPtrMod != Cfg.RingDepth)
    sb.fail("cover_bins_encode_ring: the ring never held 16 records");
  host.drain(500_000);
  finish_test();
endtask

task automatic run_cover_bins_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "cover_bins_decode":      test_cover_bins_decode();
    "cover_bins_encode":      test_cover_bins_encode();
    "cover_bins_encode_ring": test_cover_bins_encode_ring();
    default:                  known = 1'b0;
  endcase
endtask
