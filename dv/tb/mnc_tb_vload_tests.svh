// rate recovery under random and edge-case loads

// a stored region near both saturation limits, with -128 at every seventh byte when asked
function automatic void stage_regions_extreme(input mnc_desc_t desc, input bit with_min);
  for (int unsigned r = 0; r < int'(desc.num_cb); r++) begin
    longint unsigned region;
    region = harq_addr_of(desc) + 64'(r) * harq_stride(int'(desc.ncb));
    for (int unsigned k = 0; k < int'(desc.ncb); k++) begin
      int value;
      case ($urandom_range(3, 0))
        0: value = 127 - int'($urandom_range(9, 0));
        1: value = int'($urandom_range(9, 0)) - 127;
        default: value = int'($urandom_range(254, 0)) - 127;
      endcase
      if (with_min && k % 7 == 3) value = -128;
      poke(region + 64'(k), clip_llr(value));
    end
  end
endfunction

// LLRs of +-31 after ingress saturation, mostly positive, so repeated sums reach +127
function automatic void stage_saturating(input longint unsigned addr, input longint unsigned count);
  for (longint unsigned i = 0; i < count; i++) begin
    int value;
    value = $urandom_range(99, 0) < 70 ? 40 + int'($urandom_range(80, 0)) :
        -40 - int'($urandom_range(80, 0));
    poke(addr + i, clip_llr(value));
  end
endfunction

// kind 0 noisy zero codeword, 1 random LLRs, 2 saturating LLRs
function automatic void stage_load_input(input mnc_desc_t desc, input int unsigned kind);
  if (kind == 2) stage_saturating(in_addr_of(desc), total_e(desc));
  else stage_input(desc, kind);
endfunction

function automatic int unsigned load_k0(input mnc_desc_t desc);
  return k0_of(desc.bg, int'(desc.rv), int'(desc.ncb), int'(desc.zc));
endfunction

function automatic string load_text(input mnc_desc_t desc);
  int unsigned zc;
  int unsigned k;
  zc = int'(desc.zc);
  k  = bg_k(desc.bg, zc);
  return $sformatf(
      "tag %h BG%0d Zc %0d K' %0d F %0d Ncb %0d rv %0d k0 %0d Qm %0d C %0d E0 %0d E1 %0d from %0d, %s, combine %0d store %0d dual %0d",
      desc.tag, desc.bg ? 2 : 1, zc, desc.kprime, desc.filler, desc.ncb, desc.rv,
      load_k0(desc), desc.qm, desc.num_cb, desc.e0, desc.e1, desc.e1_first,
      desc.filler == 0 ? "no fillers" : $sformatf("fillers %0d..%0d", int'(desc.kprime) - 2 * zc,
                                                  k - 2 * zc - 1),
      desc.harq_combine, desc.harq_store, desc.dual_allowed);
endfunction

// one lifting size of the build, drawn from up to 16, up to 128 and above in equal shares
function automatic int unsigned random_lift(input int unsigned most);
  int unsigned pool[$];
  int unsigned band;
  band = $urandom_range(2, 0);
  for (int unsigned zc = 2; zc <= most; zc++) begin
    if (!lift_valid(zc)) continue;
    if ((band == 0 && zc <= 16) || (band == 1 && zc > 16 && zc <= 128) ||
        (band == 2 && zc > 128)) begin
      pool.push_back(zc);
    end
  end
  if (pool.size() == 0) return 2;
  return pool[$urandom_range(pool.size() - 1, 0)];
endfunction

// E of one block, a multiple of Qm from below one column to several passes of the buffer
function automatic int unsigned random_e(input int unsigned zc, input int unsigned ncb,
                                         input int unsigned filler, input int unsigned qm,
                                         input int unsigned most);
  int span;
  int e;
  span = int'(ncb - filler);
  case ($urandom_range(6, 0))
    0: e = int'($urandom_range(zc, 1));
    1: e = span + int'($urandom_range(4 * qm, 0)) - 2 * int'(qm);
    2: e = int'(ncb) + int'($urandom_range(4 * qm, 0)) - 2 * int'(qm);
    3: e = int'($urandom_range(ncb, 1));
    default: e = span * int'($urandom_range(4, 2)) + int'($urandom_range(span, 0));
  endcase
  if (e > int'(most)) e = int'(most) - int'($urandom_range(most / 4, 0));
  e = (e / int'(qm)) * int'(qm);
  if (e < int'(qm)) e = int'(qm);
  return e;
endfunction

// a decode descriptor within the check table of job control
function automatic mnc_desc_t random_load_desc(input logic [15:0] tag, input bit dual_batch);
  mnc_desc_t   desc;
  int unsigned qm_list[5] = '{1, 2, 4, 6, 8};
  int unsigned zc;
  int unsigned k;
  int unsigned n;
  int unsigned num_cb;
  int unsigned kmin;
  int unsigned kprime;
  int unsigned filler;
  int unsigned ncb;
  int unsigned low;
  int unsigned qm;
  int unsigned most;
  bit          bg;
  bit          dual;

  bg   = $urandom_range(1, 0);
  dual = dual_batch && $urandom_range(99, 0) < 60;
  zc   = random_lift(dual ? Cfg.ZMax / 2 : Cfg.ZMax);
  k    = bg_k(bg, zc);
  n    = bg_n(bg, zc);

  // blocks, fewer at large sizes
  case ($urandom_range(9, 0))
    0, 1, 2, 3: num_cb = 1;
    4, 5, 6, 7: num_cb = $urandom_range(3, 2);
    default:    num_cb = $urandom_range(6, 4);
  endcase
  if (zc > 128 && num_cb > 2) num_cb = 2;
  if (dual && num_cb < 2) num_cb = 2;
  if (k < 26) num_cb = 1;
  kmin = (num_cb > 1 && 2 * zc < 25) ? 25 : 2 * zc;

  // K', with fillers from none to nearly all
  case ($urandom_range(5, 0))
    0: kprime = k;
    1: kprime = 2 * zc;
    2: kprime = 2 * zc + 1;
    3: kprime = k - $urandom_range(3 * zc, 1);
    default: kprime = $urandom_range(k, kmin);
  endcase
  if (kprime < kmin) kprime = kmin;
  if (kprime > k) kprime = k;
  filler = k - kprime;

  // Ncb from the least the checks allow to N
  low = (k - 2 * zc > filler) ? k - 2 * zc : filler + 1;
  case ($urandom_range(5, 0))
    0, 1: ncb = n;
    2: ncb = filler + 1;
    3: ncb = k - 2 * zc;
    4: ncb = k - 2 * zc + $urandom_range(2 * zc, 1);
    default: ncb = $urandom_range(n, low);
  endcase
  if (ncb < low) ncb = low;
  if (ncb > n) ncb = n;

  qm   = qm_list[$urandom_range(4, 0)];
  most = 40_000 / num_cb;
  desc = make_desc(bg, zc, kprime, num_cb, random_e(zc, ncb, filler, qm, most), qm,
                   $urandom_range(3, 0), ncb, $urandom_range(6, 1), tag);
  desc.e1_first = CbWidth'($urandom_range(num_cb, 0));
  desc.e1 = EWidth'(random_e(zc, ncb, filler, qm, most));
  desc.crc16 = num_cb == 1 && $urandom_range(2, 0) == 0;
  desc.early_term = $urandom_range(4, 0) != 0;
  desc.dual_allowed = dual;
  return desc;
endfunction

// the edges of the stimulus, counted over a run
typedef enum int unsigned {
  EdgeK0Filler,
  EdgeFillersReachNcb,
  EdgeK0AmongReaching,
  EdgeFillersAtZero,
  EdgeNcbFillerPlusOne,
  EdgeNcbAboveFillers,
  EdgeShortE,
  EdgeRepeatTwice,
  EdgeNearSpan,
  EdgeNearNcb,
  EdgeCombine,
  EdgeChain,
  EdgeStore,
  EdgeDual,
  EdgeCount
} load_edge_e;

function automatic void count_edges(input mnc_desc_t desc, ref int unsigned tally[EdgeCount]);
  int unsigned zc;
  int unsigned first;
  int unsigned stop;
  int unsigned k0;
  int unsigned span;
  zc    = int'(desc.zc);
  first = int'(desc.kprime) - 2 * zc;
  stop  = bg_k(desc.bg, zc) - 2 * zc;
  k0    = load_k0(desc);
  span  = int'(desc.ncb) - int'(desc.filler);
  if (desc.filler != 0 && k0 >= first && k0 < stop) tally[EdgeK0Filler]++;
  if (desc.filler != 0 && int'(desc.ncb) == stop) tally[EdgeFillersReachNcb]++;
  if (desc.filler != 0 && int'(desc.ncb) == stop && k0 >= first && k0 < stop)
    tally[EdgeK0AmongReaching]++;
  if (desc.filler != 0 && first == 0) tally[EdgeFillersAtZero]++;
  if (int'(desc.ncb) == int'(desc.filler) + 1) tally[EdgeNcbFillerPlusOne]++;
  if (desc.filler != 0 && int'(desc.ncb) > stop && int'(desc.ncb) <= stop + 2 * zc)
    tally[EdgeNcbAboveFillers]++;
  for (int unsigned r = 0; r < int'(desc.num_cb); r++) begin
    int unsigned e;
    e = (r < int'(desc.e1_first)) ? int'(desc.e0) : int'(desc.e1);
    if (e < zc) tally[EdgeShortE]++;
    if (e > 2 * span) tally[EdgeRepeatTwice]++;
    if (e + 2 * int'(desc.qm) >= span && e <= span + 2 * int'(desc.qm)) tally[EdgeNearSpan]++;
    if (e + 2 * int'(desc.qm) >= int'(desc.ncb) && e <= int'(desc.ncb) + 2 * int'(desc.qm))
      tally[EdgeNearNcb]++;
  end
  if (desc.harq_combine) tally[EdgeCombine]++;
  if (desc.harq_store) tally[EdgeStore]++;
  if (desc.dual_allowed) tally[EdgeDual]++;
endfunction

// Decode jobs drawn at random in batches. Between batches the memory's read latency, ready and
// data gaps change, and dual mode is switched. A combining job either reads regions staged near
// saturation or combines onto the stored regions of an earlier job of the same code.
task automatic test_load_random();
  mnc_desc_t   desc;
  mnc_desc_t   stored[$];
  int unsigned tally[EdgeCount];
  int unsigned batches;
  int unsigned per_batch;
  int unsigned slot;
  batches   = 8;
  per_batch = 5;
  void'($value$plusargs("load_batches=%d", batches));
  void'($value$plusargs("load_jobs=%d", per_batch));
  foreach (tally[i]) tally[i] = 0;
  bring_up(1'b1, 1'b1);
  slot = 0;
  for (int unsigned batch = 0; batch < batches; batch++) begin
    bit          dual;
    int unsigned ready;
    int unsigned valid;
    dual  = batch % 2 == 0;
    ready = $urandom_range(100, 40);
    valid = $urandom_range(100, 25);
    host.set_ctrl(1'b1, batch % 4 != 3, dual);
    case (batch % 3)
      0: u_mem.set_latency(1, 128);
      1: u_mem.set_latency(1, 6);
      default: u_mem.set_latency(40, 400);
    endcase
    u_mem.set_backpressure(ready, valid);
    $display("load_random: batch %0d, dual %0d, overlap %0d, latency %0d to %0d, ready %0d %%, read valid %0d %%",
             batch, dual, batch % 4 != 3, u_mem.latency_min, u_mem.latency_max, ready, valid);

    for (int unsigned j = 0; j < per_batch; j++) begin
      int unsigned kind;
      bit          chained;
      mnc_desc_t   earlier;
      desc    = random_load_desc(16'(16'h7100 + slot), dual);
      chained = 1'b0;
      if (stored.size() != 0 && $urandom_range(3, 0) == 0) begin
        int unsigned qm_list[5] = '{1, 2, 4, 6, 8};
        int unsigned qm;
        earlier = stored[$urandom_range(stored.size() - 1, 0)];
        qm = qm_list[$urandom_range(4, 0)];
        desc = earlier;
        desc.tag = 16'(16'h7100 + slot);
        desc.rv = 2'($urandom_range(3, 0));
        desc.qm = 4'(qm);
        desc.e0 = EWidth'(random_e(int'(desc.zc), int'(desc.ncb), int'(desc.filler), qm,
                                   40_000 / int'(desc.num_cb)));
        desc.e1 = EWidth'(random_e(int'(desc.zc), int'(desc.ncb), int'(desc.filler), qm,
                                   40_000 / int'(desc.num_cb)));
        desc.dual_allowed = dual && int'(desc.zc) <= Cfg.ZMax / 2 && $urandom_range(1, 0);
        chained = 1'b1;
      end
      desc = job_at(desc, slot);
      desc.in_addr_lo = desc.in_addr_lo + 32'($urandom_range(15, 0));
      desc.harq_store = $urandom_range(99, 0) < 65;
      desc.harq_combine = chained || $urandom_range(99, 0) < 30;
      if (chained) begin
        set_addresses(desc, in_addr_of(desc), out_addr_of(desc), harq_addr_of(earlier));
        tally[EdgeChain]++;
      end else if (desc.harq_combine) begin
        stage_regions_extreme(desc, 1'b0);
      end
      kind = $urandom_range(99, 0) < 45 ? 0 : ($urandom_range(1, 0) ? 1 : 2);
      stage_load_input(desc, kind);
      count_edges(desc, tally);
      $display("load_random: job %0d kind %0d%s: %s", slot, kind, chained ? " chained" : "",
               load_text(desc));
      host.push(desc);
      if (desc.harq_store) begin
        // a later job that combines onto this code takes the newest region
        for (int i = stored.size() - 1; i >= 0; i--) begin
          if (stored[i].zc == desc.zc && stored[i].bg == desc.bg && stored[i].ncb == desc.ncb &&
              stored[i].kprime == desc.kprime && stored[i].num_cb == desc.num_cb)
            stored.delete(i);
        end
        stored.push_back(desc);
      end
      slot++;
    end
    host.drain(8_000_000);
  end

  $display("load_random: edges hit over %0d jobs:", slot);
  for (int unsigned i = 0; i < EdgeCount; i++) begin
    load_edge_e edge_kind;
    edge_kind = load_edge_e'(i);
    $display("load_random:   %s %0d", edge_kind.name(), tally[i]);
  end
  finish_test();
  $display("load_random: ended at cycle %0d", cycle);
endtask

// collects records until fewer than most jobs wait, so a test can push more than a queue holds
task automatic wait_for_room(input int unsigned most);
  int unsigned     count;
  longint unsigned start;
  start = host.cycle();
  while (sb.pending() >= most) begin
    host.collect_records(count);
    if (sb.pending() < most) break;
    if (host.cycle() - start > 4_000_000) begin
      sb.fail($sformatf("%0d jobs still wait after 4,000,000 cycles", sb.pending()));
      return;
    end
    host.idle(32);
  end
endtask

// one edge job: stored, optionally combined onto extreme regions, pushed at its own slot
task automatic push_edge(input mnc_desc_t desc, input int unsigned slot, input int unsigned kind,
                         input bit combine, input bit with_min);
  mnc_desc_t placed;
  wait_for_room(8);
  placed = job_at(desc, slot);
  placed.harq_store = 1'b1;
  placed.harq_combine = combine;
  if (combine) stage_regions_extreme(placed, with_min);
  stage_load_input(placed, kind);
  $display("edge job %0d kind %0d: %s", slot, kind, load_text(placed));
  host.push(placed);
endtask

// where k0 and the fillers meet the ends of the circular buffer
task automatic test_load_edge_fillers();
  mnc_desc_t desc;
  bring_up(1'b1, 1'b1);
  u_mem.set_backpressure(60, 50);

  // fillers 56..175 reach Ncb 176, k0 132 among them, five passes of 56 positions
  desc = make_desc(ModelBg2, 22, 100, 1, 300, 2, 3, 176, 4, 16'h7201);
  push_edge(desc, 0, 2, 1'b1, 1'b1);

  // k0 160 on the first filler, the fillers reaching Ncb 320
  desc = make_desc(ModelBg1, 16, 192, 1, 1000, 4, 2, 320, 4, 16'h7202);
  push_edge(desc, 1, 1, 1'b0, 1'b0);

  // k0 204 among fillers 150..239 of a full buffer, E equal to Ncb - F
  desc = make_desc(ModelBg1, 12, 174, 1, 702, 6, 1, 0, 4, 16'h7203);
  push_edge(desc, 2, 0, 1'b0, 1'b0);

  // Ncb 289 one above the fillers' end 288, k0 144 among the fillers
  desc = make_desc(ModelBg2, 36, 200, 1, 808, 8, 2, 289, 4, 16'h7204);
  push_edge(desc, 3, 2, 1'b1, 1'b0);

  // k0 160 on the first position after the fillers 80..159
  desc = make_desc(ModelBg2, 20, 120, 1, 1100, 2, 1, 625, 4, 16'h7205);
  push_edge(desc, 4, 0, 1'b0, 1'b0);

  // K' = 2 Zc, fillers from position 0, k0 0 a filler, the wrap resumes at F
  desc = make_desc(ModelBg1, 20, 40, 1, 2000, 4, 0, 0, 4, 16'h7206);
  push_edge(desc, 5, 0, 1'b0, 1'b0);

  // K' = 2 Zc and Ncb = F + 1, so position 80 is the only one and takes every value
  desc = make_desc(ModelBg2, 10, 20, 1, 70, 2, 3, 81, 2, 16'h7207);
  push_edge(desc, 6, 2, 1'b1, 1'b1);

  // K' = 2 Zc + 1 and Ncb = F + 1, so position 0 is the only one, k0 80 among the fillers
  desc = make_desc(ModelBg1, 8, 17, 1, 96, 8, 2, 160, 2, 16'h7208);
  push_edge(desc, 7, 1, 1'b1, 1'b0);

  // K' = 2 Zc in a dual-mode pair, k0 104 among the fillers 0..207
  desc = make_desc(ModelBg2, 26, 52, 2, 900, 6, 1, 400, 3, 16'h7209);
  desc.e1_first = 8'd1;
  desc.e1 = EWidth'(1002);
  desc.dual_allowed = 1'b1;
  push_edge(desc, 8, 0, 1'b1, 1'b0);

  // Zc 384: fillers 3232..7679 reach Ncb with k0 6144 among them, then K' = 2 Zc with Ncb
  // five above the fillers' end
  desc = make_desc(ModelBg1, 384, 4000, 1, 12000, 4, 3, 7680, 2, 16'h720a);
  push_edge(desc, 9, 1, 1'b0, 1'b0);
  desc = make_desc(ModelBg1, 384, 768, 1, 64, 8, 3, 7685, 2, 16'h720b);
  push_edge(desc, 10, 2, 1'b1, 1'b1);

  host.drain(4_000_000);
  finish_test();
  $display("%s: ended at cycle %0d", test_name, cycle);
endtask

// E against Ncb and Ncb - F, Qm 8 stream lengths off the beat, short blocks and repetition
task automatic test_load_edge_lengths();
  mnc_desc_t   desc;
  int unsigned slot;
  int unsigned e_list[3];
  bring_up(1'b1, 1'b1);
  u_mem.set_backpressure(60, 50);
  slot = 0;

  // E of Ncb - 1, Ncb and Ncb + 1 without fillers
  for (int i = -1; i <= 1; i++) begin
    desc = make_desc(ModelBg2, 36, 360, 1, 331 + i, 1, 1, 331, 3, 16'(16'h7301 + slot));
    push_edge(desc, slot, 0, i == 0, 1'b0);
    slot++;
  end

  // with 28 fillers and k0 480 just after them: E around Ncb - F = 972 and around Ncb
  e_list = '{971, 972, 973};
  foreach (e_list[i]) begin
    desc = make_desc(ModelBg1, 24, 500, 1, e_list[i], 1, 2, 1000, 3, 16'(16'h7301 + slot));
    push_edge(desc, slot, 1, 1'b0, 1'b0);
    slot++;
  end
  e_list = '{999, 1000, 1001};
  foreach (e_list[i]) begin
    desc = make_desc(ModelBg1, 24, 500, 1, e_list[i], 1, 2, 1000, 3, 16'(16'h7301 + slot));
    push_edge(desc, slot, 2, i == 1, 1'b0);
    slot++;
  end

  // Qm 2, 4 and 6 one symbol either side of Ncb - F = 2580
  e_list = '{2578, 2582, 2580};
  foreach (e_list[i]) begin
    desc = make_desc(ModelBg2, 52, 500, 1, e_list[i], i == 2 ? 4 : 2, 3, 0, 3,
                     16'(16'h7301 + slot));
    push_edge(desc, slot, 0, 1'b0, 1'b0);
    slot++;
  end
  desc = make_desc(ModelBg2, 52, 500, 1, 2586, 6, 0, 0, 3, 16'(16'h7301 + slot));
  push_edge(desc, slot, 0, 1'b0, 1'b0);
  slot++;

  // Qm 8 with E / Qm odd, so E is no multiple of 16 Qm and a stream is no whole number of beats,
  // and E / Qm a multiple of neither Zc nor the 32 lanes of a bank word
  e_list = '{808, 3400, 10184};
  foreach (e_list[i]) begin
    desc = make_desc(ModelBg1, 52, 1100, 1, e_list[i], 8, i + 1, 0, 3, 16'(16'h7301 + slot));
    push_edge(desc, slot, i == 0 ? 0 : 2, i == 2, 1'b0);
    slot++;
  end
  desc = make_desc(ModelBg1, 384, 8000, 1, 24008, 8, 2, 20000, 2, 16'(16'h7301 + slot));
  push_edge(desc, slot, 0, 1'b0, 1'b0);
  slot++;
  // two blocks at Qm 8, the second starting in the middle of a beat
  desc = make_desc(ModelBg2, 40, 380, 2, 616, 8, 1, 0, 3, 16'(16'h7301 + slot));
  desc.e1_first = 8'd1;
  desc.e1 = EWidth'(632);
  push_edge(desc, slot, 1, 1'b1, 1'b0);
  slot++;

  // repetition that wraps more than once: four passes and a bit of 80 positions with k0 84 among
  // the fillers, three and a half passes at Qm 6, and five at Qm 1
  desc = make_desc(ModelBg2, 12, 100, 1, 326, 2, 3, 100, 3, 16'(16'h7301 + slot));
  push_edge(desc, slot, 2, 1'b1, 1'b0);
  slot++;
  desc = make_desc(ModelBg1, 64, 1300, 1, 4872, 6, 3, 1500, 3, 16'(16'h7301 + slot));
  push_edge(desc, slot, 2, 1'b1, 1'b0);
  slot++;
  desc = make_desc(ModelBg2, 6, 50, 1, 5 * 50 + 3, 1, 2, 60, 3, 16'(16'h7301 + slot));
  push_edge(desc, slot, 2, 1'b1, 1'b1);
  slot++;

  // E below one column: 200 and 8 values at Zc 384 and Qm 8, one value at Zc 2
  desc = make_desc(ModelBg2, 384, 3000, 1, 200, 8, 0, 0, 2, 16'(16'h7301 + slot));
  push_edge(desc, slot, 0, 1'b0, 1'b0);
  slot++;
  desc = make_desc(ModelBg2, 384, 3000, 1, 8, 8, 1, 0, 2, 16'(16'h7301 + slot));
  push_edge(desc, slot, 1, 1'b1, 1'b0);
  slot++;
  desc = make_desc(ModelBg1, 2, 44, 1, 1, 1, 3, 0, 2, 16'(16'h7301 + slot));
  push_edge(desc, slot, 1, 1'b1, 1'b0);
  slot++;

  host.drain(4_000_000);
  finish_test();
  $display("%s: ended at cycle %0d", test_name, cycle);
endtask
