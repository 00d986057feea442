// functional cover points, sampled from the APB port and the interrupt line

localparam int unsigned CoverNone = 99;

covergroup decode_job_cover with function sample (
    int unsigned bg, int unsigned lift_set, int unsigned qm, int unsigned rv, bit fillers,
    bit ncb_limited, int unsigned harq, bit dual);
  base_graph: coverpoint bg {bins bg1 = {0}; bins bg2 = {1};}
  lifting_set: coverpoint lift_set {
    bins ls0 = {0};
    bins ls1 = {1};
    bins ls2 = {2};
    bins ls3 = {3};
    bins ls4 = {4};
    bins ls5 = {5};
    bins ls6 = {6};
    bins ls7 = {7};
  }
  modulation: coverpoint qm {
    bins qm1 = {1};
    bins qm2 = {2};
    bins qm4 = {4};
    bins qm6 = {6};
    bins qm8 = {8};
  }
  redundancy_version: coverpoint rv {bins rv0 = {0}; bins rv1 = {1}; bins rv2 = {2}; bins rv3 = {3};}
  filler_bits: coverpoint fillers {bins none = {0}; bins present = {1};}
  circular_buffer: coverpoint ncb_limited {bins full = {0}; bins limited = {1};}
  harq_mode: coverpoint harq {bins none = {0}; bins combine = {1}; bins store = {2}; bins both = {3};}
  block_mode: coverpoint dual {bins single = {0}; bins dual = {1};}
  graph_x_set: cross base_graph, lifting_set;
  qm_x_rv: cross modulation, redundancy_version;
endgroup

covergroup encode_job_cover with function sample (
    int unsigned bg, int unsigned lift_set, int unsigned qm, int unsigned rv);
  base_graph: coverpoint bg {bins bg1 = {0}; bins bg2 = {1};}
  lifting_set: coverpoint lift_set {
    bins ls0 = {0};
    bins ls1 = {1};
    bins ls2 = {2};
    bins ls3 = {3};
    bins ls4 = {4};
    bins ls5 = {5};
    bins ls6 = {6};
    bins ls7 = {7};
  }
  modulation: coverpoint qm {
    bins qm1 = {1};
    bins qm2 = {2};
    bins qm4 = {4};
    bins qm6 = {6};
    bins qm8 = {8};
  }
  redundancy_version: coverpoint rv {bins rv0 = {0}; bins rv1 = {1}; bins rv2 = {2}; bins rv3 = {3};}
  graph_x_set: cross base_graph, lifting_set;
  qm_x_rv: cross modulation, redundancy_version;
endgroup

// iteration_end and dual are CoverNone for records of jobs that did not decode
covergroup record_cover with function sample (
    int unsigned status, int unsigned retries, int unsigned corrected, int unsigned uncorrectable,
    int unsigned iteration_end, int unsigned dual);
  record_status: coverpoint status {
    bins ok = {0};
    bins fail = {1};
    bins invalid = {2};
    bins fault = {3};
    bins aborted = {4};
    bins desc_lost = {5};
  }
  retry_count: coverpoint retries {bins zero = {0}; bins one = {1}; bins more = {[2:255]};}
  corrected_count: coverpoint corrected {bins zero = {0}; bins nonzero = {[1:255]};}
  uncorrectable_count: coverpoint uncorrectable {bins zero = {0}; bins nonzero = {[1:255]};}
  iterations: coverpoint iteration_end {bins early = {0}; bins limit = {1};}
  block_mode: coverpoint dual {bins single = {0}; bins dual = {1};}
  mode_x_iterations: cross block_mode, iterations;
endgroup

// encode records, with whether the ring held 16 records when the record was read
covergroup encode_record_cover with function sample (int unsigned status, bit from_full_ring);
  record_status: coverpoint status {
    bins ok = {0};
    bins invalid = {2};
    bins fault = {3};
    bins aborted = {4};
  }
  ring_state: coverpoint from_full_ring {bins full = {1};}
endgroup

covergroup queue_cover with function sample (int unsigned queue, bit full);
  priority_level: coverpoint queue {bins q0 = {0}; bins q1 = {1}; bins q2 = {2}; bins q3 = {3};}
  queue_state: coverpoint full {bins full = {1};}
endgroup

covergroup ring_cover with function sample (int unsigned fill);
  ring_fill: coverpoint fill {bins empty = {0}; bins partial = {[1:15]}; bins full = {16};}
endgroup

covergroup interrupt_cover with function sample (int unsigned cause);
  coalescing: coverpoint cause {bins by_count = {0}; bins by_time = {1};}
endgroup

decode_job_cover    decode_job_cg = new();
record_cover        record_cg = new();
queue_cover         queue_cg = new();
ring_cover          ring_cg = new();
interrupt_cover     interrupt_cg = new();
`ifdef MNC_TB_CODEC
encode_job_cover    encode_job_cg = new();
encode_record_cover encode_record_cg = new();
`endif

// lifting set index of TS 38.212 table 5.3.2-1, CoverNone for a size outside the table
function automatic int unsigned cover_lift_set(int unsigned zc);
  int unsigned odd;
  if (zc < 2 || zc > 384) return CoverNone;
  odd = zc;
  while (odd % 2 == 0) odd = odd / 2;
  case (odd)
    1: return 0;
    3: return 1;
    5: return 2;
    7: return 3;
    9: return 4;
    11: return 5;
    13: return 6;
    15: return 7;
    default: return CoverNone;
  endcase
endfunction

// the dispatch checks of the job control chapter
function automatic bit cover_desc_valid(logic [9:0][31:0] words);
  int unsigned op, zc, kprime, filler, ncb, qm, num_cb, e1_first, e0, e1, k, n;
  int          tb_bits;
  op       = words[0][0];
  qm       = words[0][8:5];
  zc       = words[1][8:0];
  kprime   = words[1][22:9];
  filler   = words[2][13:0];
  ncb      = words[2][28:14];
  num_cb   = words[3][7:0];
  e1_first = words[3][15:8];
  e0       = words[4][23:0];
  e1       = words[5][23:0];
  if (op == 1 && !Cfg.HasEncoder) return 1'b0;
  if (cover_lift_set(zc) == CoverNone || zc > Cfg.ZMax) return 1'b0;
  k = (words[0][1] == 1'b0) ? 22 * zc : 10 * zc;
  n = (words[0][1] == 1'b0) ? 66 * zc : 50 * zc;
  if (kprime + filler != k || ncb + 2 * zc < k || ncb > n) return 1'b0;
  if (!(qm inside {1, 2, 4, 6, 8})) return 1'b0;
  if (e0 < qm || e0 % qm != 0) return 1'b0;
  if (e1_first < num_cb && (e1 < qm || e1 % qm != 0)) return 1'b0;
  if (num_cb < 1 || num_cb > 254) return 1'b0;
  if (words[7][3:0] != 0) return 1'b0;
  if (op == 0) return words[0][14:9] != 0 && words[8][3:0] == 0;
  if (words[1][24:23] != 0 || (words[0][2] && num_cb != 1)) return 1'b0;
  tb_bits = int'(num_cb) * (int'(kprime) - ((num_cb > 1) ? 24 : 0)) - (words[0][2] ? 16 : 24);
  return tb_bits > 0 && tb_bits % 8 == 0;
endfunction

// port monitor state, cleared by reset as the registers are
logic [9:0][31:0] cover_stage;
logic [9:0][31:0] cover_pushed        [int unsigned];
bit               cover_pushed_dual   [int unsigned];
int unsigned      cover_push_seq      [4];
bit               cover_ctrl_dual;
logic [5:0]       cover_irq_enable;
int unsigned      cover_coalesce_count;
int unsigned      cover_coalesce_age;
int unsigned      cover_ring_head;
int unsigned      cover_ring_tail;
bit               cover_ring_was_full;
logic [3:0][31:0] cover_record_words  [16];
logic [3:0]       cover_record_seen   [16];
bit               cover_ptr_sampled   [32];
int unsigned      cover_done_base;
int unsigned      cover_done_lower;
int unsigned      cover_done_count;
bit               cover_done_pending;
bit               cover_irq_last;

function automatic void cover_reset();
  cover_stage = '0;
  cover_pushed.delete();
  cover_pushed_dual.delete();
  foreach (cover_push_seq[q]) cover_push_seq[q] = 0;
  cover_ctrl_dual      = 1'b0;
  cover_irq_enable     = '0;
  cover_coalesce_count = 1;
  cover_coalesce_age   = 0;
  cover_ring_head      = 0;
  cover_ring_tail      = 0;
  cover_ring_was_full  = 1'b0;
  foreach (cover_record_seen[i]) cover_record_seen[i] = '0;
  foreach (cover_ptr_sampled[p]) cover_ptr_sampled[p] = 1'b0;
  cover_done_base      = 0;
  cover_done_lower     = 0;
  cover_done_count     = 1;
  cover_done_pending   = 1'b0;
endfunction

initial cover_reset();

function automatic void cover_push(int unsigned queue);
  int unsigned key;
  int unsigned zc;
  bit          dual;
  key = 256 * queue + cover_push_seq[queue];
  cover_push_seq[queue] = (cover_push_seq[queue] + 1) % 256;
  zc = cover_stage[1][8:0];
  dual = cover_ctrl_dual && cover_stage[1][27] && zc <= Cfg.ZMax / 2 && cover_stage[3][7:0] >= 2;
  cover_pushed[key] = cover_stage;
  cover_pushed_dual[key] = dual;
  queue_cg.sample(queue, 1'b0);
  if (!cover_desc_valid(cover_stage)) return;
  if (cover_stage[0][0] == 1'b0) begin
    decode_job_cg.sample(cover_stage[0][1], cover_lift_set(zc), cover_stage[0][8:5],
                         cover_stage[0][4:3], cover_stage[2][13:0] != 0,
                         cover_stage[2][28:14] < ((cover_stage[0][1] == 1'b0) ? 66 : 50) * zc,
                         cover_stage[1][24:23] == 2'b11 ? 3 : cover_stage[1][24] ? 2 :
                         cover_stage[1][23] ? 1 : 0, dual);
  end
`ifdef MNC_TB_CODEC
  else begin
    encode_job_cg.sample(cover_stage[0][1], cover_lift_set(zc), cover_stage[0][8:5],
                         cover_stage[0][4:3]);
  end
`endif
endfunction

function automatic void cover_record(logic [3:0][31:0] words);
  int unsigned key;
  int unsigned status;
  int unsigned iteration_end;
  int unsigned dual;
  bit          encode;
  key = 256 * words[0][25:24] + words[0][23:16];
  status = words[0][31:28];
  encode = words[0][26];
  iteration_end = CoverNone;
  dual = CoverNone;
  if (cover_pushed.exists(key)) begin
    encode = cover_pushed[key][0][0];
    if (!encode && status inside {0, 1}) begin
      dual = cover_pushed_dual[key];
      if (words[1][7:0] < cover_pushed[key][0][14:9]) iteration_end = 0;
      else if (words[1][7:0] == cover_pushed[key][0][14:9]) iteration_end = 1;
    end
  end
  record_cg.sample(status, words[2][23:16], words[2][7:0], words[2][15:8], iteration_end, dual);
`ifdef MNC_TB_CODEC
  if (encode) encode_record_cg.sample(status, cover_ring_was_full);
`endif
endfunction

// a ring read counts once all four words of a posted, not yet freed record were read
function automatic void cover_ring_read(int unsigned index, int unsigned word, logic [31:0] data);
  int unsigned fill;
  int unsigned ptr;
  cover_record_words[index][word] = data;
  cover_record_seen[index][word] = 1'b1;
  if (cover_record_seen[index] != 4'hf) return;
  cover_record_seen[index] = '0;
  fill = (cover_ring_head - cover_ring_tail) % 32;
  for (int unsigned offset = 0; offset < fill && offset < 16; offset++) begin
    ptr = (cover_ring_tail + offset) % 32;
    if (ptr % 16 == index && !cover_ptr_sampled[ptr]) begin
      cover_ptr_sampled[ptr] = 1'b1;
      cover_record(cover_record_words[index]);
      return;
    end
  end
endfunction

// A completion interrupt is taken as set by the count when COUNT is 1 or the timer is off, and
// as set by the timer when fewer than COUNT records can have been posted since the previous one.
// The posted records are bounded by the RING_HEAD reads before the previous interrupt and after
// this one, so a case that the reads do not decide is left unsampled.
function automatic void cover_ring_head_read(int unsigned head);
  int unsigned fill;
  cover_ring_head = head % 32;
  fill = (cover_ring_head - cover_ring_tail) % 32;
  cover_ring_was_full = fill == 16;
  ring_cg.sample(fill);
  if (cover_done_pending) begin
    cover_done_pending = 1'b0;
    if ((cover_ring_head - cover_done_base) % 32 < cover_done_count) interrupt_cg.sample(1);
    cover_done_base = cover_done_lower;
  end
endfunction

function automatic void cover_done_raised();
  if (cover_done_pending) cover_done_base = cover_done_lower;
  cover_done_pending = 1'b0;
  cover_done_lower = cover_ring_head;
  if (cover_coalesce_count == 1 || cover_coalesce_age == 0) begin
    interrupt_cg.sample(0);
    cover_done_base = cover_done_lower;
  end else begin
    cover_done_pending = 1'b1;
    cover_done_count = cover_coalesce_count;
  end
endfunction

function automatic void cover_apb(logic [11:0] addr, bit write, logic [31:0] wdata,
                                  logic [31:0] rdata, bit error);
  if (write) begin
    if (addr == RegDescPush) begin
      if (!error) cover_push(wdata[1:0]);
      else queue_cg.sample(wdata[1:0], 1'b1);
    end
    if (error) return;
    if (addr >= RegDescStage && addr < RegDescStage + 40) cover_stage[(addr-RegDescStage)/4] = wdata;
    if (addr == RegCtrl) cover_ctrl_dual = wdata[2];
    if (addr == RegIrqEnable) cover_irq_enable = wdata[5:0];
    if (addr == RegIrqCoalesce) begin
      cover_coalesce_count = (wdata[4:0] == 0) ? 1 : (wdata[4:0] > 16) ? 16 : wdata[4:0];
      cover_coalesce_age = wdata[31:16];
    end
    if (addr == RegRingTail) begin
      while (cover_ring_tail != wdata[4:0]) begin
        cover_ptr_sampled[cover_ring_tail] = 1'b0;
        cover_ring_tail = (cover_ring_tail + 1) % 32;
      end
    end
    return;
  end
  if (error) return;
  if (addr == RegRingHead) cover_ring_head_read(rdata[4:0]);
  if (addr >= RegRingRecord && addr < RegRingRecord + 256) begin
    cover_ring_read((addr - RegRingRecord) / 16, ((addr - RegRingRecord) % 16) / 4, rdata);
  end
  if (addr == RegQueueStatus) begin
    for (int unsigned q = 0; q < 4; q++) if (rdata[8*q+:5] == 16) queue_cg.sample(q, 1'b1);
  end
endfunction

// transfers are taken where the host takes them, at the clocking block's edge
always @(apb_if.cb) begin
  if (!rst_n) begin
    cover_reset();
  end else if (apb_if.req.psel && apb_if.req.penable && apb_if.cb.resp.pready === 1'b1) begin
    cover_apb(apb_if.req.paddr, apb_if.req.pwrite, apb_if.req.pwdata, apb_if.cb.resp.prdata,
              apb_if.cb.resp.pslverr === 1'b1);
  end
end

// a rise of irq_o while only DONE is enabled is a completion interrupt
always @(negedge clk) begin
  if (!rst_n) begin
    cover_irq_last = 1'b0;
  end else begin
    if (irq === 1'b1 && !cover_irq_last && cover_irq_enable == 6'(IrqDone)) cover_done_raised();
    cover_irq_last = irq === 1'b1;
  end
end
