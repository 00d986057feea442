// RAM models, by index
localparam int unsigned RamQueue = 0;
localparam int unsigned RamRing = 1;
localparam int unsigned RamLog = 2;
localparam int unsigned RamDmaRead = 3;
localparam int unsigned RamDmaWrite = 4;
localparam int unsigned RamChannel = 5;
localparam int unsigned ChannelBanks = 12;
localparam int unsigned RamSched = RamChannel + 2 * ChannelBanks;
localparam int unsigned RamP = RamSched + 1;
localparam int unsigned RamRecord = RamSched + 2;
localparam int unsigned RamSign = RamSched + 3;
localparam int unsigned RamQ = RamSched + 4;
localparam int unsigned RamHardDecision = RamSched + 5;

// triplicated registers, by index, each with three copies
localparam int unsigned TmrPushCount = 0;
localparam int unsigned TmrPopState = 1;
localparam int unsigned TmrRingPointers = 2;
localparam int unsigned TmrLogPointers = 3;
localparam int unsigned TmrJobControl = 4;
localparam int unsigned TmrSchedHeld = 5;
localparam int unsigned TmrCrcBlock = 6;
localparam int unsigned TmrCrcStream = 7;
localparam int unsigned TmrCrcJobs = 8;
localparam int unsigned TmrCrcRequest = 9;

localparam int unsigned MaxTmrWidth = 4096;

typedef struct {
  string       name;
  bit          is_ram;
  int unsigned first;
  int unsigned count;
} upset_place_t;

typedef struct {
  int unsigned     place;
  int unsigned     index;
  int unsigned     copy;
  int unsigned     word;
  int unsigned     bit_index;
  longint unsigned cycle;
} upset_t;

`define MNC_TB_RAM_FLIP(index, path) \
  index: path.flip_bit(word, bit_index);

`define MNC_TB_RAM_SIZE(index, path) \
  index: begin \
    words = $size(path.mem); \
    width = $bits(path.mem[0]); \
  end

`define MNC_TB_CHANNEL(macro, slot, bank) \
  `macro(RamChannel + slot * ChannelBanks + bank, u_dut.u_ratrec.u_buf.g_slot[slot].g_bank[bank].u_ram)

`define MNC_TB_CHANNEL_SLOT(macro, slot) \
  `MNC_TB_CHANNEL(macro, slot, 0) `MNC_TB_CHANNEL(macro, slot, 1) `MNC_TB_CHANNEL(macro, slot, 2) \
  `MNC_TB_CHANNEL(macro, slot, 3) `MNC_TB_CHANNEL(macro, slot, 4) `MNC_TB_CHANNEL(macro, slot, 5) \
  `MNC_TB_CHANNEL(macro, slot, 6) `MNC_TB_CHANNEL(macro, slot, 7) `MNC_TB_CHANNEL(macro, slot, 8) \
  `MNC_TB_CHANNEL(macro, slot, 9) `MNC_TB_CHANNEL(macro, slot, 10) `MNC_TB_CHANNEL(macro, slot, 11)

`define MNC_TB_RAM_CASES(macro) \
  `macro(RamQueue, u_dut.u_regs.u_queue.u_ram) \
  `macro(RamRing, u_dut.u_regs.u_ring.u_ram) \
  `macro(RamLog, u_dut.u_regs.u_log.u_ram) \
  `macro(RamDmaRead, u_dut.u_dma.u_rd.u_buffer) \
  `macro(RamDmaWrite, u_dut.u_dma.u_wr.u_buffer) \
  `MNC_TB_CHANNEL_SLOT(macro, 0) \
  `MNC_TB_CHANNEL_SLOT(macro, 1) \
  `macro(RamSched, u_dut.u_sched.u_ram) \
  `macro(RamP, u_dut.u_dec.u_dp.u_p_ram) \
  `macro(RamRecord, u_dut.u_dec.u_dp.u_rec_ram) \
  `macro(RamSign, u_dut.u_dec.u_dp.u_sign_ram) \
  `macro(RamQ, u_dut.u_dec.u_dp.u_q_ram) \
  `macro(RamHardDecision, u_dut.u_crc.u_hd_buf.u_ram)

function automatic void ram_size(input int unsigned index, output int unsigned words,
                                 output int unsigned width);
  words = 0;
  width = 0;
  case (index)
    `MNC_TB_RAM_CASES(MNC_TB_RAM_SIZE)
    default: $fatal(1, "no RAM model %0d", index);
  endcase
endfunction

function automatic void ram_flip(input int unsigned index, input int unsigned word,
                                 input int unsigned bit_index);
  case (index)
    `MNC_TB_RAM_CASES(MNC_TB_RAM_FLIP)
    default: $fatal(1, "no RAM model %0d", index);
  endcase
endfunction

// a copy is forced to the flipped value and released at once, so it holds that value until
// its next clock edge reloads it from the vote, as a real upset would
`define MNC_TB_TMR_FLIP(case_index, path) \
  case_index: begin \
    tmr_flip_value = MaxTmrWidth'(path.value_q); \
    tmr_flip_value[bit_index] = ~tmr_flip_value[bit_index]; \
    force path.value_q = tmr_flip_value; \
    release path.value_q; \
  end

`define MNC_TB_TMR_WIDTH(case_index, path) \
  case_index: width = $bits(path.value_q);

`define MNC_TB_TMR(macro, reg_index, path) \
  `macro(3 * reg_index, path.u_copy0) \
  `macro(3 * reg_index + 1, path.u_copy1) \
  `macro(3 * reg_index + 2, path.u_copy2)

`define MNC_TB_TMR_CASES(macro) \
  `MNC_TB_TMR(macro, TmrPushCount, u_dut.u_regs.u_queue.u_push_count) \
  `MNC_TB_TMR(macro, TmrPopState, u_dut.u_regs.u_queue.u_pop_state) \
  `MNC_TB_TMR(macro, TmrRingPointers, u_dut.u_regs.u_ring.u_pointers) \
  `MNC_TB_TMR(macro, TmrLogPointers, u_dut.u_regs.u_log.u_pointers) \
  `MNC_TB_TMR(macro, TmrJobControl, u_dut.u_fault.u_state) \
  `MNC_TB_TMR(macro, TmrSchedHeld, u_dut.u_sched.u_held) \
  `MNC_TB_TMR(macro, TmrCrcBlock, u_dut.u_crc.u_block_tmr) \
  `MNC_TB_TMR(macro, TmrCrcStream, u_dut.u_crc.u_stream_tmr) \
  `MNC_TB_TMR(macro, TmrCrcJobs, u_dut.u_crc.u_jobs_tmr) \
  `MNC_TB_TMR(macro, TmrCrcRequest, u_dut.u_crc.u_request_tmr)

function automatic int unsigned tmr_width(input int unsigned reg_index);
  int unsigned width;
  width = 0;
  case (3 * reg_index)
    `MNC_TB_TMR_CASES(MNC_TB_TMR_WIDTH)
    default: $fatal(1, "no triplicated register %0d", reg_index);
  endcase
  if (width > MaxTmrWidth) $fatal(1, "triplicated register %0d is %0d bits wide", reg_index, width);
  return width;
endfunction

logic [MaxTmrWidth-1:0] tmr_flip_value;

task automatic tmr_flip(input int unsigned reg_index, input int unsigned copy,
                        input int unsigned bit_index);
  case (3 * reg_index + copy)
    `MNC_TB_TMR_CASES(MNC_TB_TMR_FLIP)
    default: $fatal(1, "no triplicated register %0d copy %0d", reg_index, copy);
  endcase
endtask

`undef MNC_TB_RAM_FLIP
`undef MNC_TB_RAM_SIZE
`undef MNC_TB_CHANNEL
`undef MNC_TB_CHANNEL_SLOT
`undef MNC_TB_RAM_CASES
`undef MNC_TB_TMR_FLIP
`undef MNC_TB_TMR_WIDTH
`undef MNC_TB_TMR
`undef MNC_TB_TMR_CASES

// places an upset can hit, each drawn with equal weight
upset_place_t upset_places[$];

function automatic void init_upset_places();
  upset_places.delete();
  upset_places.push_back('{"queue RAM", 1'b1, RamQueue, 1});
  upset_places.push_back('{"ring RAM", 1'b1, RamRing, 1});
  upset_places.push_back('{"log RAM", 1'b1, RamLog, 1});
  upset_places.push_back('{"DMA read buffer", 1'b1, RamDmaRead, 1});
  upset_places.push_back('{"DMA write buffer", 1'b1, RamDmaWrite, 1});
  upset_places.push_back('{"channel buffers", 1'b1, RamChannel, 2 * ChannelBanks});
  upset_places.push_back('{"schedule RAM", 1'b1, RamSched, 1});
  upset_places.push_back('{"P RAM", 1'b1, RamP, 1});
  upset_places.push_back('{"check-node record RAM", 1'b1, RamRecord, 1});
  upset_places.push_back('{"check-node sign RAM", 1'b1, RamSign, 1});
  upset_places.push_back('{"Q FIFO RAM", 1'b1, RamQ, 1});
  upset_places.push_back('{"hard-decision buffer", 1'b1, RamHardDecision, 1});
  upset_places.push_back('{"queue push counts", 1'b0, TmrPushCount, 1});
  upset_places.push_back('{"queue pop state", 1'b0, TmrPopState, 1});
  upset_places.push_back('{"ring pointers", 1'b0, TmrRingPointers, 1});
  upset_places.push_back('{"log pointers", 1'b0, TmrLogPointers, 1});
  upset_places.push_back('{"job control", 1'b0, TmrJobControl, 1});
  upset_places.push_back('{"schedule held state", 1'b0, TmrSchedHeld, 1});
  upset_places.push_back('{"CRC block state", 1'b0, TmrCrcBlock, 1});
  upset_places.push_back('{"CRC stream state", 1'b0, TmrCrcStream, 1});
  upset_places.push_back('{"CRC job state", 1'b0, TmrCrcJobs, 1});
  upset_places.push_back('{"CRC write request", 1'b0, TmrCrcRequest, 1});
endfunction

function automatic int find_upset_place(input string name);
  foreach (upset_places[i]) if (upset_places[i].name == name) return i;
  return -1;
endfunction

// draws the word, bit and copy of an upset in one place
function automatic upset_t draw_upset(input int unsigned place);
  upset_t      upset;
  int unsigned words;
  int unsigned width;
  upset.place = place;
  upset.index = upset_places[place].first + $urandom_range(upset_places[place].count - 1, 0);
  upset.copy  = 0;
  upset.word  = 0;
  if (upset_places[place].is_ram) begin
    ram_size(upset.index, words, width);
    upset.word = $urandom_range(words - 1, 0);
  end else begin
    upset.copy = $urandom_range(2, 0);
    width = tmr_width(upset.index);
  end
  upset.bit_index = $urandom_range(width - 1, 0);
  return upset;
endfunction

task automatic apply_upset(input upset_t upset);
  if (upset_places[upset.place].is_ram) ram_flip(upset.index, upset.word, upset.bit_index);
  else tmr_flip(upset.index, upset.copy, upset.bit_index);
endtask

function automatic string upset_text(input upset_t upset);
  if (upset_places[upset.place].is_ram) begin
    return $sformatf("%s (RAM %0d) word %0d bit %0d at cycle %0d", upset_places[upset.place].name,
                     upset.index, upset.word, upset.bit_index, upset.cycle);
  end
  return $sformatf("%s copy %0d bit %0d at cycle %0d", upset_places[upset.place].name, upset.copy,
                   upset.bit_index, upset.cycle);
endfunction

// flips the bit just after a falling edge
task automatic inject_now(inout upset_t upset);
  @(negedge clk);
  upset.cycle = cycle;
  apply_upset(upset);
endtask
