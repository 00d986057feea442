module mnc_regs_queue
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  localparam int unsigned LevelWidth = $clog2(Cfg.QueueDepth + 1)
) (
  input  logic                                             clk_i,
  input  logic                                             rst_ni,
  input  logic                                             push_i,
  input  logic            [QueueWidth-1:0]                 push_queue_i,
  input  mnc_desc_t                                        push_desc_i,
  output logic            [ NumQueues-1:0]                 full_o,
  output logic            [ NumQueues-1:0][LevelWidth-1:0] level_o,
  output logic            [ NumQueues-1:0][  SeqWidth-1:0] next_seq_o,
  output logic                                             pending_o,
  input  logic                                             desc_req_i,
  output logic                                             desc_valid_o,
  output mnc_desc_entry_t                                  desc_o,
  output logic                                             corrected_o,
  output logic                                             uncorrectable_o,
  output logic                                             tmr_mismatch_o
);

  localparam int unsigned DescBits = $bits(mnc_desc_t);
  localparam int unsigned CheckBits = secded_check_width(DescBits);
  localparam int unsigned IndexWidth = $clog2(Cfg.QueueDepth);
  localparam int unsigned RamDepth = NumQueues * Cfg.QueueDepth;
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);

  typedef logic [NumQueues-1:0][SeqWidth-1:0] counters_t;

  // an entry leaves its queue in the cycle of the request that reads it
  typedef struct packed {
    counters_t             pop_count;
    logic                  read_pending;
    logic                  out_valid;
    logic [QueueWidth-1:0] queue_index;
    logic [SeqWidth-1:0]   seq;
  } pop_state_t;

  counters_t                                push_count;
  counters_t                                push_count_next;
  pop_state_t                               pop_state;
  pop_state_t                               pop_state_next;
  logic                                     push_mismatch;
  logic                                     pop_mismatch;
  logic                                     read;

  logic       [NumQueues-1:0][SeqWidth-1:0] level_full;
  logic       [NumQueues-1:0]               nonempty;
  logic       [NumQueues-1:0]               held;

  // The slot of the entry just read is read again in the next cycle, so a push into it must
  // wait one cycle to avoid a write to the address being read.
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      level_full[q] = push_count[q] - pop_state.pop_count[q];
      nonempty[q]   = level_full[q] != '0;
      held[q]       = pop_state.read_pending && pop_state.queue_index == QueueWidth'(q);
      full_o[q]     = level_full[q] >= SeqWidth'(Cfg.QueueDepth) - SeqWidth'(held[q]);
      level_o[q]    = LevelWidth'(level_full[q]);
    end
  end

  assign next_seq_o = push_count;

  // highest priority queue with an entry
  logic [QueueWidth-1:0] read_queue;

  always_comb begin
    read_queue = '0;
    for (int q = NumQueues - 1; q >= 0; q--) begin
      if (nonempty[q]) begin
        read_queue = QueueWidth'(q);
      end
    end
  end

  assign read = desc_req_i && nonempty[read_queue];

  always_comb begin
    push_count_next = push_count;
    if (push_i) begin
      push_count_next[push_queue_i] = push_count[push_queue_i] + 1'b1;
    end
  end

  always_comb begin
    pop_state_next              = pop_state;
    pop_state_next.read_pending = read;
    pop_state_next.out_valid    = pop_state.read_pending;
    if (read) begin
      pop_state_next.queue_index           = read_queue;
      pop_state_next.seq                   = pop_state.pop_count[read_queue];
      pop_state_next.pop_count[read_queue] = pop_state.pop_count[read_queue] + 1'b1;
    end
  end

  mnc_tmr_reg #(
    .T(counters_t)
  ) u_push_count (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (push_i),
    .d_i       (push_count_next),
    .q_o       (push_count),
    .mismatch_o(push_mismatch)
  );

  mnc_tmr_reg #(
    .T(pop_state_t)
  ) u_pop_state (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (pop_state_next),
    .q_o       (pop_state),
    .mismatch_o(pop_mismatch)
  );

  assign tmr_mismatch_o = push_mismatch || pop_mismatch;

  // queue RAM
  logic [         CheckBits-1:0] push_check;
  logic [      RamAddrWidth-1:0] wr_addr;
  logic [      RamAddrWidth-1:0] rd_addr;
  logic                          rd_en;
  logic [DescBits+CheckBits-1:0] rd_word;

  mnc_secded_enc #(
    .DataWidth(DescBits)
  ) u_enc (
    .data_i (push_desc_i),
    .check_o(push_check)
  );

  assign wr_addr = {push_queue_i, push_count[push_queue_i][IndexWidth-1:0]};
  assign rd_en   = read || pop_state.read_pending;
  assign rd_addr = pop_state.read_pending ? {pop_state.queue_index, pop_state.seq[IndexWidth-1:0]}
                 : {read_queue, pop_state.pop_count[read_queue][IndexWidth-1:0]};

  mnc_ram_1r1w #(
    .Width(DescBits + CheckBits),
    .Depth(RamDepth)
  ) u_ram (
    .clk_i    (clk_i),
    .wr_en_i  (push_i),
    .wr_addr_i(wr_addr),
    .wr_data_i({push_check, push_desc_i}),
    .wr_mask_i(1'b1),
    .rd_en_i  (rd_en),
    .rd_addr_i(rd_addr),
    .rd_data_o(rd_word)
  );

  // answer, one cycle after the read
  localparam int unsigned DescWords32 = (DescBits + 31) / 32;

  typedef logic [DescWords32*32-1:0] desc_words_t;

  logic        [   DescBits-1:0] rd_desc;
  logic                          rd_corrected;
  logic                          rd_uncorrectable;
  mnc_desc_t                     out_desc_q;
  logic                          out_lost_q;
  logic                          out_clean_q;
  logic        [DescWords32-1:0] out_parity_q;
  desc_words_t                   rd_words;
  desc_words_t                   out_words;
  logic        [DescWords32-1:0] out_parity_err;
  logic                          out_bad;
  mnc_desc_t                     answer_desc;
  logic                          answer_lost;

  mnc_secded_dec #(
    .DataWidth(DescBits)
  ) u_dec (
    .data_i         (rd_word[DescBits-1:0]),
    .check_i        (rd_word[DescBits+:CheckBits]),
    .data_o         (rd_desc),
    .corrected_o    (rd_corrected),
    .uncorrectable_o(rd_uncorrectable)
  );

  // A lost entry carries no trustworthy field but its queue and sequence number. The answer
  // register keeps a parity bit per word. The entry is read from the RAM a second time in the
  // cycle after the first read, and on a parity mismatch the answer is taken from that read.
  // The second read bypasses the decoder to meet the clock, so it is used only when the first
  // read needed no correction, and otherwise the entry is reported lost.
  assign rd_words = desc_words_t'(rd_uncorrectable ? '0 : rd_desc);

  always_ff @(posedge clk_i) begin
    if (pop_state.read_pending) begin
      out_desc_q  <= mnc_desc_t'(rd_words[DescBits-1:0]);
      out_lost_q  <= rd_uncorrectable;
      out_clean_q <= !rd_corrected && !rd_uncorrectable;
      for (int w = 0; w < DescWords32; w++) begin
        out_parity_q[w] <= ^rd_words[32*w+:32] ^ (w == 0 && rd_uncorrectable);
      end
    end
  end

  assign out_words = desc_words_t'(out_desc_q);

  always_comb begin
    for (int w = 0; w < DescWords32; w++) begin
      out_parity_err[w] = (^out_words[32*w+:32] ^ (w == 0 && out_lost_q)) != out_parity_q[w];
    end
  end

  assign out_bad     = |out_parity_err;
  assign answer_desc = !out_bad ? out_desc_q
                     : mnc_desc_t'(rd_word[DescBits-1:0] & {DescBits{out_clean_q}});
  assign answer_lost = out_bad ? !out_clean_q : out_lost_q;

  assign desc_valid_o    = pop_state.out_valid;
  assign desc_o.desc     = answer_desc;
  assign desc_o.queue    = pop_state.queue_index;
  assign desc_o.seq      = pop_state.seq;
  assign desc_o.lost     = answer_lost;
  assign pending_o       = |nonempty;
  assign corrected_o     = (pop_state.read_pending && rd_corrected)
                        || (pop_state.out_valid && out_bad && out_clean_q);
  assign uncorrectable_o = (pop_state.read_pending && rd_uncorrectable)
                        || (pop_state.out_valid && out_bad && !out_clean_q && !out_lost_q);

  // verilog_format: off
`ifndef SYNTHESIS
  // checks start a cycle after reset, which keeps the reset pin purely asynchronous
  logic checks_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  a_no_push_when_full: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    push_i |-> !full_o[push_queue_i]);
  a_level_range: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    level_full[0] <= SeqWidth'(Cfg.QueueDepth) && level_full[1] <= SeqWidth'(Cfg.QueueDepth)
    && level_full[2] <= SeqWidth'(Cfg.QueueDepth) && level_full[3] <= SeqWidth'(Cfg.QueueDepth));
  a_answer_pulse: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    desc_valid_o |=> !desc_valid_o);
  a_read_strict_priority: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    read |-> (read_queue == '0) || !(|(nonempty & ((NumQueues'(1) << read_queue) - 1'b1))));
  a_push_read_apart: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    push_i && rd_en |-> wr_addr != rd_addr);
  a_one_request: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    desc_req_i |-> !pop_state.read_pending && !pop_state.out_valid);

  initial begin
    assert (Cfg.QueueDepth == (1 << IndexWidth))
    else $fatal(1, "queue depth must be a power of two");
    assert (Cfg.QueueDepth < (1 << SeqWidth))
    else $fatal(1, "sequence counter too narrow for the queue depth");
  end
`endif
  // verilog_format: on

endmodule
