(* keep_hierarchy *)
module mnc_ratmatch_read
  import mnc_pkg::*;
#(
  parameter int unsigned BankAddrWidth = 7,
  localparam int unsigned WordWidth = 128,
  localparam int unsigned WordCheck = secded_check_width(WordWidth),
  localparam int unsigned RamWidth = WordWidth + WordCheck,
  localparam int unsigned MaxStreams = 8,
  localparam int unsigned ChunkBits = 32,
  localparam int unsigned OutBits = 32,
  localparam int unsigned OutCountWidth = $clog2(OutBits + 1)
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // block start, taken in any state
  input  logic                          start_i,
  input  logic [3:0]                    qm_i,
  input  logic [NcbWidth-1:0]           length_i,
  input  logic [NcbWidth-1:0]           first_pos_i,
  input  logic [NcbWidth-1:0]           step_i,
  input  logic [EWidth-1:0]             per_stream_i,
  output logic                          idle_o,

  // both banks, read data one cycle after the read
  output logic                          rd_en_o,
  output logic [1:0][BankAddrWidth-1:0] rd_addr_o,
  input  logic [1:0][RamWidth-1:0]      rd_data_i,
  output logic                          corrected_o,
  output logic                          uncorrectable_o,

  // interleaved bits, out_count_o of them in the low bits
  output logic                          out_valid_o,
  input  logic                          out_ready_i,
  output logic [OutBits-1:0]            out_bits_o,
  output logic [OutCountWidth-1:0]      out_count_o,
  output logic                          out_last_o
);

  localparam int unsigned QueueBits = 128;
  localparam int unsigned FillWidth = $clog2(QueueBits + 1);
  localparam int unsigned ChunkWidth = $clog2(ChunkBits + 1);
  localparam int unsigned StreamWidth = $clog2(MaxStreams);
  localparam int unsigned OffsetWidth = $clog2(WordWidth);
  localparam int unsigned GroupWidth = $clog2(OutBits + 1);

  typedef enum logic [1:0] {
    ReadIdle,
    ReadInit,
    ReadRun,
    ReadDrain
  } read_state_e;

  typedef struct packed {
    logic                   valid;
    logic [StreamWidth-1:0] stream;
    logic [ChunkWidth-1:0]  count;
    logic [OffsetWidth-1:0] offset;
    logic                   odd;
    logic                   need_second;
  } issue_t;

  read_state_e                                state_q;
  logic [3:0]                                 qm_q;
  logic [StreamWidth-1:0]                     streams_last_q;
  logic [NcbWidth-1:0]                        length_q;
  logic [NcbWidth-1:0]                        step_q;
  logic [StreamWidth-1:0]                     init_q;
  logic [StreamWidth-1:0]                     turn_q;
  logic [MaxStreams-1:0][NcbWidth-1:0]        pos_q;
  logic [MaxStreams-1:0][EWidth-1:0]          to_read_q;
  logic [MaxStreams-1:0][FillWidth-1:0]       reserved_q;
  logic [MaxStreams-1:0][FillWidth-1:0]       fill_q;
  logic [MaxStreams-1:0][QueueBits-1:0]       queue_q;
  logic [EWidth-1:0]                          to_pop_q;
  logic [GroupWidth-1:0]                      group_q;
  logic [GroupWidth-1:0]                      take_q;
  issue_t                                     r1_q;
  issue_t                                     r2_q;
  // offset and bank order are spent at the funnel
  // verilator lint_off UNUSEDSIGNAL
  issue_t                                     r3_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [1:0][WordWidth-1:0]                  words_q;
  logic [ChunkBits-1:0]                       chunk_q;
  logic [GroupWidth-1:0]                      start_group;
  logic [GroupWidth-1:0]                      start_take;

  // bits each stream gives per output group
  always_comb begin
    case (qm_i)
      4'd1:    start_group = GroupWidth'(32);
      4'd2:    start_group = GroupWidth'(16);
      4'd4:    start_group = GroupWidth'(8);
      4'd6:    start_group = GroupWidth'(5);
      default: start_group = GroupWidth'(4);
    endcase
    start_take = start_group;
    if (per_stream_i < EWidth'(start_group)) begin
      start_take = GroupWidth'(per_stream_i);
    end
  end

  // issue, one stream a cycle in turn
  logic [NcbWidth-1:0]      pos;
  logic [NcbWidth-1:0]      to_wrap;
  logic [ChunkWidth-1:0]    count;
  logic                     room;
  logic                     issue;
  logic [NcbWidth-1:0]      pos_next;
  logic [EWidth-1:0]        to_read_next;
  logic [ChunkWidth:0]      to_read_low;
  logic [EWidth-ChunkWidth-1:0] to_read_high_less;
  logic [NcbWidth-7-1:0]    word;
  logic [OffsetWidth-1:0]   offset;

  // the turn's position, share and room to the wrap are selected a cycle ahead, off the issue path
  logic [NcbWidth-1:0]    pos_sel_q;
  logic [NcbWidth-1:0]    to_wrap_sel_q;
  logic [EWidth-1:0]      to_read_sel_q;
  logic [StreamWidth-1:0] turn_next;

  assign turn_next = (turn_q == streams_last_q) ? '0 : turn_q + StreamWidth'(1);
  assign pos       = pos_sel_q;
  assign to_wrap = to_wrap_sel_q;
  assign offset  = pos[OffsetWidth-1:0];
  assign word    = pos[NcbWidth-1:OffsetWidth];

  // The chunk is a whole one or the last part of the share, and it ends the lap when the room
  // to the wrap is no longer. The position and room after either size are summed from the
  // registers beside the compares, so the compares only select at the end.
  logic                  read_full;
  logic [ChunkWidth-1:0] chunk;
  logic                  wrap;
  logic [NcbWidth-1:0]   pos_full;
  logic [NcbWidth-1:0]   pos_part;
  logic [NcbWidth-1:0]   to_wrap_full;
  logic [NcbWidth-1:0]   to_wrap_part;
  logic [NcbWidth-1:0]   to_wrap_next;

  assign read_full = to_read_sel_q[EWidth-1:ChunkWidth-1] != '0;
  assign chunk     = read_full ? ChunkWidth'(ChunkBits) :
      ChunkWidth'(to_read_sel_q[ChunkWidth-2:0]);
  assign wrap      = to_wrap[NcbWidth-1:ChunkWidth] == '0 && to_wrap[ChunkWidth-1:0] <= chunk;
  assign count     = wrap ? to_wrap[ChunkWidth-1:0] : chunk;

  assign pos_full     = pos + NcbWidth'(ChunkBits);
  assign pos_part     = pos + NcbWidth'(to_read_sel_q[ChunkWidth-2:0]);
  assign to_wrap_full = to_wrap - NcbWidth'(ChunkBits);
  assign to_wrap_part = to_wrap - NcbWidth'(to_read_sel_q[ChunkWidth-2:0]);
  assign pos_next     = wrap ? '0 : read_full ? pos_full : pos_part;
  assign to_wrap_next = wrap ? length_q : read_full ? to_wrap_full : to_wrap_part;

  assign room  = 32'(reserved_q[turn_q]) + ChunkBits <= QueueBits;
  assign issue = state_q == ReadRun && room && to_read_sel_q != '0;

  // the share left is split at the chunk width, and the borrow selects a high part that was
  // decremented ahead, so the borrow does not ripple through the whole share
  assign to_read_low       = {1'b0, to_read_sel_q[ChunkWidth-1:0]} - {1'b0, count};
  assign to_read_high_less = to_read_sel_q[EWidth-1:ChunkWidth] - 1'b1;
  assign to_read_next      = {to_read_low[ChunkWidth] ? to_read_high_less :
                              to_read_sel_q[EWidth-1:ChunkWidth], to_read_low[ChunkWidth-1:0]};

  // the word holding pos and the next one sit in opposite banks
  assign rd_en_o = issue;
  always_comb begin
    if (word[0]) begin
      rd_addr_o[1] = BankAddrWidth'(word >> 1);
      rd_addr_o[0] = BankAddrWidth'(word >> 1) + BankAddrWidth'(1);
    end else begin
      rd_addr_o[0] = BankAddrWidth'(word >> 1);
      rd_addr_o[1] = BankAddrWidth'(word >> 1);
    end
  end

  // check both words, order them, then funnel the chunk out
  logic [1:0][WordWidth-1:0] decoded;
  logic [1:0]                bank_corrected;
  logic [1:0]                bank_uncorrectable;
  logic [1:0]                bank_needed;

  for (genvar b = 0; b < 2; b++) begin : g_ecc
    mnc_secded_dec #(
      .DataWidth(WordWidth)
    ) u_ecc (
      .data_i         (rd_data_i[b][WordWidth-1:0]),
      .check_i        (rd_data_i[b][WordWidth+:WordCheck]),
      .data_o         (decoded[b]),
      .corrected_o    (bank_corrected[b]),
      .uncorrectable_o(bank_uncorrectable[b])
    );
  end

  // the second word is read always but checked only when the chunk reaches it
  always_comb begin
    bank_needed[0] = r1_q.valid && (!r1_q.odd || r1_q.need_second);
    bank_needed[1] = r1_q.valid && (r1_q.odd || r1_q.need_second);
  end

  assign corrected_o     = (bank_needed & bank_corrected) != '0;
  assign uncorrectable_o = (bank_needed & bank_uncorrectable) != '0;

  logic [ChunkBits-1:0]   funnel;
  logic [ChunkBits-1:0]   chunk_mask;

  assign funnel = ChunkBits'({words_q[1], words_q[0]} >> r2_q.offset);

  always_comb begin
    for (int unsigned j = 0; j < ChunkBits; j++) begin
      chunk_mask[j] = ChunkWidth'(j) < r2_q.count;
    end
  end

  // output groups once every stream holds its share. The group and the share of the next
  // pop are kept in registers, so the pop decision starts from flops alone.
  logic                    all_ready;
  logic                    pop;
  logic                    final_pop;
  logic [EWidth-1:0]       to_pop_after;
  logic [GroupWidth-1:0]   take_after;

  always_comb begin
    all_ready = 1'b1;
    for (int unsigned s = 0; s < MaxStreams; s++) begin
      if (StreamWidth'(s) <= streams_last_q && fill_q[s] < FillWidth'(take_q)) begin
        all_ready = 1'b0;
      end
    end
    to_pop_after = to_pop_q - EWidth'(take_q);
    take_after   = group_q;
    if (to_pop_after < EWidth'(group_q)) begin
      take_after = GroupWidth'(to_pop_after);
    end
  end

  assign out_valid_o = (state_q == ReadRun || state_q == ReadDrain) && to_pop_q != '0 && all_ready;
  assign pop         = out_valid_o && out_ready_i;
  assign final_pop   = pop && to_pop_q == EWidth'(take_q);
  assign out_last_o  = to_pop_q == EWidth'(take_q);
  assign out_count_o = OutCountWidth'(32'(take_q) * 32'(qm_q));

  // output bit j * Qm + i is bit j of stream i
  always_comb begin
    out_bits_o = '0;
    case (qm_q)
      4'd1: begin
        out_bits_o = queue_q[0][OutBits-1:0];
      end
      4'd2: begin
        for (int unsigned j = 0; j < 16; j++) begin
          for (int unsigned i = 0; i < 2; i++) begin
            out_bits_o[j*2+i] = queue_q[i][j];
          end
        end
      end
      4'd4: begin
        for (int unsigned j = 0; j < 8; j++) begin
          for (int unsigned i = 0; i < 4; i++) begin
            out_bits_o[j*4+i] = queue_q[i][j];
          end
        end
      end
      4'd6: begin
        for (int unsigned j = 0; j < 5; j++) begin
          for (int unsigned i = 0; i < 6; i++) begin
            out_bits_o[j*6+i] = queue_q[i][j];
          end
        end
      end
      default: begin
        for (int unsigned j = 0; j < 4; j++) begin
          for (int unsigned i = 0; i < 8; i++) begin
            out_bits_o[j*8+i] = queue_q[i][j];
          end
        end
      end
    endcase
  end

  // stream queues, appended behind the funnel and popped by whole groups. The chunk is
  // placed at the fill before the pop and the pop then shifts both, so the pop only selects
  // at the end of the path. The two placements differ only at the last pop of a block, after
  // which every chunk has arrived and the queue is not read again.
  logic [QueueBits-1:0]  append_bits;

  assign append_bits = QueueBits'(chunk_q) << fill_q[r3_q.stream];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ReadIdle;
      pos_sel_q      <= '0;
      to_wrap_sel_q  <= '0;
      to_read_sel_q  <= '0;
      qm_q           <= 4'd1;
      group_q        <= GroupWidth'(32);
      take_q         <= '0;
      streams_last_q <= '0;
      length_q       <= '0;
      step_q         <= '0;
      init_q         <= '0;
      turn_q         <= '0;
      pos_q          <= '0;
      to_read_q      <= '0;
      reserved_q     <= '0;
      fill_q         <= '0;
      queue_q        <= '0;
      to_pop_q       <= '0;
      r1_q           <= '0;
      r2_q           <= '0;
      r3_q           <= '0;
      words_q        <= '0;
      chunk_q        <= '0;
    end else if (start_i) begin
      // a start clears the whole reader, so a copy that an upset left running is in step again
      state_q        <= ReadInit;
      qm_q           <= qm_i;
      group_q        <= start_group;
      take_q         <= start_take;
      streams_last_q <= StreamWidth'(qm_i - 4'd1);
      length_q       <= length_i;
      step_q         <= step_i;
      init_q         <= '0;
      turn_q         <= '0;
      pos_q          <= '0;
      pos_q[0]       <= first_pos_i;
      pos_sel_q      <= '0;
      to_wrap_sel_q  <= '0;
      to_read_sel_q  <= '0;
      to_read_q      <= '0;
      reserved_q     <= '0;
      fill_q         <= '0;
      queue_q        <= '0;
      to_pop_q       <= per_stream_i;
      r1_q           <= '0;
      r2_q           <= '0;
      r3_q           <= '0;
      for (int unsigned s = 0; s < MaxStreams; s++) begin
        if (s < 32'(qm_i)) begin
          to_read_q[s] <= per_stream_i;
        end
      end
    end else begin
      r1_q       <= '0;
      r1_q.valid <= issue;
      if (issue) begin
        r1_q.stream      <= turn_q;
        r1_q.count       <= count;
        r1_q.offset      <= offset;
        r1_q.odd         <= word[0];
        r1_q.need_second <= 32'(offset) + 32'(count) > WordWidth;
      end
      r2_q <= r1_q;
      r3_q <= r2_q;
      if (r1_q.valid) begin
        words_q[0] <= r1_q.odd ? decoded[1] : decoded[0];
        words_q[1] <= r1_q.odd ? decoded[0] : decoded[1];
      end
      if (r2_q.valid) begin
        chunk_q <= funnel & chunk_mask;
      end

      case (state_q)
        ReadInit: begin
          pos_sel_q     <= pos_q[0];
          to_wrap_sel_q <= length_q - pos_q[0];
          to_read_sel_q <= to_read_q[0];
          // stream s + 1 starts E / Qm bits after stream s, modulo the buffer length
          if (init_q == streams_last_q) begin
            state_q <= ReadRun;
          end else begin
            pos_q[init_q+StreamWidth'(1)] <= (32'(pos_q[init_q]) + 32'(step_q) >= 32'(length_q)) ?
                pos_q[init_q] + step_q - length_q : pos_q[init_q] + step_q;
            init_q <= init_q + StreamWidth'(1);
          end
        end
        ReadRun: begin
          turn_q <= turn_next;
          if (issue) begin
            pos_q[turn_q]     <= pos_next;
            to_read_q[turn_q] <= to_read_next;
          end
          if (turn_next != turn_q) begin
            pos_sel_q     <= pos_q[turn_next];
            to_wrap_sel_q <= length_q - pos_q[turn_next];
            to_read_sel_q <= to_read_q[turn_next];
          end else if (issue) begin
            pos_sel_q     <= pos_next;
            to_wrap_sel_q <= to_wrap_next;
            to_read_sel_q <= to_read_next;
          end
          if (final_pop) begin
            state_q <= ReadDrain;
          end
        end
        ReadDrain: begin
          if (!r1_q.valid && !r2_q.valid && !r3_q.valid) begin
            state_q <= ReadIdle;
          end
        end
        default: begin
          state_q <= ReadIdle;
        end
      endcase

      // queue bookkeeping, pops and appends may meet on one stream
      for (int unsigned s = 0; s < MaxStreams; s++) begin
        logic [FillWidth-1:0] fill_next;
        logic [FillWidth-1:0] reserved_next;
        logic [QueueBits-1:0] queue_next;
        fill_next     = fill_q[s];
        reserved_next = reserved_q[s];
        queue_next    = queue_q[s];
        if (r3_q.valid && r3_q.stream == StreamWidth'(s)) begin
          fill_next  = fill_next + FillWidth'(r3_q.count);
          queue_next = queue_next | append_bits;
        end
        if (pop && StreamWidth'(s) <= streams_last_q) begin
          fill_next     = fill_next - FillWidth'(take_q);
          reserved_next = reserved_next - FillWidth'(take_q);
          queue_next    = queue_next >> group_q;
        end
        if (issue && turn_q == StreamWidth'(s)) begin
          reserved_next = reserved_next + FillWidth'(count);
        end
        fill_q[s]     <= fill_next;
        reserved_q[s] <= reserved_next;
        queue_q[s]    <= queue_next;
      end
      if (pop) begin
        to_pop_q <= to_pop_after;
        take_q   <= take_after;
      end
    end
  end

  assign idle_o = state_q == ReadIdle;

`ifndef SYNTHESIS
  a_reserved_room: assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> 32'(reserved_q[turn_q]) + 32'(count) <= QueueBits);
  a_selection_current: assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == ReadRun |-> pos_sel_q == pos_q[turn_q] && to_read_sel_q == to_read_q[turn_q] &&
      to_wrap_sel_q == length_q - pos_q[turn_q]);
  a_chunk_nonzero: assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> count != '0);
  a_chunk_size: assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> 32'(count) == ((32'(to_read_sel_q) < ChunkBits) ?
      ((32'(to_wrap) < 32'(to_read_sel_q)) ? 32'(to_wrap) : 32'(to_read_sel_q)) :
      ((32'(to_wrap) < ChunkBits) ? 32'(to_wrap) : ChunkBits)));
  a_chunk_next: assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> pos_next == ((to_wrap == NcbWidth'(count)) ? '0 : pos + NcbWidth'(count)) &&
      to_wrap_next == ((to_wrap == NcbWidth'(count)) ? length_q : to_wrap - NcbWidth'(count)));
  a_pos_in_buffer: assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> pos < length_q);
  a_out_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_bits_o));
  a_qm_legal: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && state_q == ReadIdle |-> qm_i inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8});
`endif

endmodule
