// RAM models, by index
localparam int unsigned RamQueue = 0;
localparam int unsigned RamRing = 1;
localparam int unsigned RamLog = 2;
localparam int unsigned RamDmaRead = 3;
localparam int unsigned RamDmaWrite = 4;
localparam int unsigned RamChannel = 5;
`ifdef MNC_TB_ZMAX96
localparam int unsigned ChannelBanks = 4;
`else
localparam int unsigned ChannelBanks = 12;
`endif
localparam int unsigned RamSched = RamChannel + 2 * ChannelBanks;
localparam int unsigned RamP = RamSched + 1;
localparam int unsigned RamRecord = RamSched + 2;
localparam int unsigned RamSign = RamSched + 3;
localparam int unsigned RamQ = RamSched + 4;
localparam int unsigned RamResidue = RamSched + 5;
localparam int unsigned RamHardDecision = RamSched + 6;
localparam int unsigned RamEncBuffer = RamSched + 7;
localparam int unsigned RamPacked = RamSched + 9;
localparam int unsigned RamAttach = RamSched + 11;
`ifdef MNC_TB_CODEC
localparam int unsigned RamLast = RamAttach;
`else
localparam int unsigned RamLast = RamHardDecision;
`endif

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

typedef enum int unsigned {
  PlaceRam,
  PlaceTmr,
  PlaceFlop
} place_kind_e;

// a flop place is a run of flop bits in one variable
typedef struct {
  string           name;
  string           unit;
  place_kind_e     kind;
  int unsigned     first;
  int unsigned     count;
  int unsigned     low;
  longint unsigned bits;
} upset_place_t;

typedef struct {
  int unsigned     place;
  int unsigned     index;
  int unsigned     copy;
  int unsigned     word;
  int unsigned     bit_index;
  longint unsigned cycle;
  bit              held;
  bit              known;
} upset_t;

typedef struct {
  int unsigned index;
  string       path;
  string       unit;
  int unsigned width;
  int unsigned low;
  int unsigned count;
} flop_range_t;

`ifdef MNC_TB_CODEC
`ifdef MNC_TB_NO_FLOP_TABLE
`include "mnc_tb_upset_noflops.svh"
`else
`include "mnc_tb_upset_flops_codec.svh"
`endif
// The coverage build leaves the generated flop table out, because Verilator needs more memory
// for it than the machine has. Flop upsets then stop the test, and RAM and TMR upsets still run.
`elsif MNC_TB_NO_FLOP_TABLE
localparam int unsigned FlopVariables = 0;
localparam int unsigned FlopBits = 0;
localparam int unsigned MaxFlopWidth = 1;
localparam int unsigned RamModels = RamHardDecision + 1;

function automatic void add_flop_places(ref flop_range_t ranges[$]);
  ranges.delete();
endfunction

task automatic flop_flip(input int unsigned index, input int unsigned bit_index, output bit held,
                         output bit known);
  held  = 1'b0;
  known = 1'b0;
  $fatal(1, "flop %0d bit %0d: this build has no flop table", index, bit_index);
endtask
`elsif MNC_TB_ZMAX96
`include "mnc_tb_upset_flops_zmax96.svh"
`else
`include "mnc_tb_upset_flops.svh"
`endif

`define MNC_TB_RAM_FLIP(index, path) \
  index: path.flip_bit(word, bit_index);

`define MNC_TB_RAM_SIZE(index, path) \
  index: begin \
    words = $size(path.mem); \
    width = $bits(path.mem[0]); \
  end

`define MNC_TB_RAM_READ(index, path) \
  index: begin \
    if ($bits(path.mem[0]) > MaxTmrWidth) $fatal(1, "RAM model %0d is too wide to read", index); \
    value = MaxTmrWidth'(path.mem[word]); \
  end

`define MNC_TB_CHANNEL(macro, slot, bank) \
  `macro(RamChannel + slot * ChannelBanks + bank, u_dut.u_ratrec.u_buf.g_slot[slot].g_bank[bank].u_ram)

`ifdef MNC_TB_ZMAX96
`define MNC_TB_CHANNEL_SLOT(macro, slot) \
  `MNC_TB_CHANNEL(macro, slot, 0) `MNC_TB_CHANNEL(macro, slot, 1) `MNC_TB_CHANNEL(macro, slot, 2) \
  `MNC_TB_CHANNEL(macro, slot, 3)
`else
`define MNC_TB_CHANNEL_SLOT(macro, slot) \
  `MNC_TB_CHANNEL(macro, slot, 0) `MNC_TB_CHANNEL(macro, slot, 1) `MNC_TB_CHANNEL(macro, slot, 2) \
  `MNC_TB_CHANNEL(macro, slot, 3) `MNC_TB_CHANNEL(macro, slot, 4) `MNC_TB_CHANNEL(macro, slot, 5) \
  `MNC_TB_CHANNEL(macro, slot, 6) `MNC_TB_CHANNEL(macro, slot, 7) `MNC_TB_CHANNEL(macro, slot, 8) \
  `MNC_TB_CHANNEL(macro, slot, 9) `MNC_TB_CHANNEL(macro, slot, 10) `MNC_TB_CHANNEL(macro, slot, 11)
`endif

`ifdef MNC_TB_CODEC
`define MNC_TB_CODEC_RAMS(macro) \
  `macro(RamEncBuffer, u_dut.g_codec.u_enc.g_buf[0].u_ram) \
  `macro(RamEncBuffer + 1, u_dut.g_codec.u_enc.g_buf[1].u_ram) \
  `macro(RamPacked, u_dut.g_codec.u_ratmatch.g_bank[0].u_ram) \
  `macro(RamPacked + 1, u_dut.g_codec.u_ratmatch.g_bank[1].u_ram) \
  `macro(RamAttach, u_dut.g_codec.u_crc_attach.u_buf)
`else
`define MNC_TB_CODEC_RAMS(macro)
`endif

// The macro build has no RAM models in its hierarchy, because the RAMs are the kit's SRAM models
// there. Its RAM upsets and reads stop the test.
`ifdef MNC_TB_MACROS
`define MNC_TB_RAM_CASES(macro)
`else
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
  `macro(RamResidue, u_dut.u_dec.u_dp.u_res_ram) \
  `macro(RamHardDecision, u_dut.u_crc.u_hd_buf.u_ram) \
  `MNC_TB_CODEC_RAMS(macro)
`endif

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

function automatic logic [MaxTmrWidth-1:0] ram_word(input int unsigned index,
                                                     input int unsigned word);
  logic [MaxTmrWidth-1:0] value;
  value = '0;
  case (index)
    `MNC_TB_RAM_CASES(MNC_TB_RAM_READ)
    default: $fatal(1, "no RAM model %0d", index);
  endcase
  return value;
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
`undef MNC_TB_RAM_READ
`undef MNC_TB_CHANNEL
`undef MNC_TB_CHANNEL_SLOT
`undef MNC_TB_RAM_CASES
`undef MNC_TB_CODEC_RAMS
`undef MNC_TB_TMR_FLIP
`undef MNC_TB_TMR_WIDTH
`undef MNC_TB_TMR
`undef MNC_TB_TMR_CASES

// true when the name starts with one of the comma-separated prefixes
function automatic bit has_prefix(input string name, input string prefixes);
  int start;
  start = 0;
  for (int i = 0; i <= prefixes.len(); i++) begin
    if (i == prefixes.len() || prefixes[i] == ",") begin
      string prefix;
      prefix = prefixes.substr(start, i - 1);
      if (prefix.len() > 0 && name.len() >= prefix.len() &&
          name.substr(0, prefix.len() - 1) == prefix) begin
        return 1'b1;
      end
      start = i + 1;
    end
  end
  return 1'b0;
endfunction

// what a directed upset test requires of each upset in a class
typedef enum int unsigned {
  ExpectCounted,
  ExpectMasked,
  ExpectRecovered,
  ExpectDetected,
  ExpectLive
} upset_expect_e;

// A protected state class and the flops that hold it, by path prefix. A flop belongs to the
// first class that names it, so the narrower prefixes come first. The trigger is the unit whose
// idle_job_o shows that it holds work of the job, AXI traffic, or "job" for the whole job.
typedef struct {
  string         key;
  string         name;
  string         unit;
  string         prefixes;
  string         trigger;
  int unsigned   job_kind;
  upset_expect_e rule;
} upset_class_t;

upset_class_t upset_classes[$];

function automatic void add_class(input string key, input string name, input string unit,
                                  input string prefixes, input string trigger,
                                  input int unsigned job_kind, input upset_expect_e rule);
  upset_classes.push_back('{key, name, unit, prefixes, trigger, job_kind, rule});
endfunction

function automatic void init_upset_classes();
  upset_classes.delete();

  // job control and registers
  add_class("fault_state", "job-control state", "fault", "u_dut.u_fault.", "job", 1,
            ExpectCounted);
  add_class("regs_cfg", "configuration registers", "regs", "u_dut.u_regs.u_cfg.u_value.", "job",
            1, ExpectCounted);
  add_class("regs_pointers", "queue, ring and log pointers", "regs",
            {"u_dut.u_regs.u_queue.u_push_count.,u_dut.u_regs.u_queue.u_pop_state.,",
             "u_dut.u_regs.u_ring.u_pointers.,u_dut.u_regs.u_log.u_pointers."}, "job", 1,
            ExpectCounted);

  // registered error events, ahead of the unit classes that would take them
  add_class("err_events", "registered error events", "dma, ratrec, sched, crc",
            {"u_dut.u_dma.u_err_reg.,u_dut.u_dma.u_rd.u_err_reg.,u_dut.u_dma.u_wr.u_err_reg.,",
             "u_dut.u_ratrec.u_buf.u_err_reg.,u_dut.u_ratrec.u_buf.u_load_err_reg.,",
             "u_dut.u_ratrec.u_buf.u_wb_err_reg.,u_dut.u_sched.u_err_reg.,u_dut.u_crc.u_err_reg."},
            "job", 1, ExpectDetected);

  // DMA
  add_class("dma_deliver", "DMA read delivery", "dma", "u_dut.u_dma.u_rd.u_deliver.", "dma", 1,
            ExpectLive);
  add_class("dma_read", "DMA read slots and bursts", "dma", "u_dut.u_dma.u_rd.", "axi_read", 1,
            ExpectRecovered);
  add_class("dma_wout", "DMA W output queue", "dma", "u_dut.u_dma.u_wr.u_wout.", "axi_w", 1,
            ExpectLive);
  add_class("dma_write", "DMA write slots and bursts", "dma", "u_dut.u_dma.u_wr.", "axi_write",
            1, ExpectRecovered);

  // rate recovery
  add_class("ratrec_load", "rate-recovery load control", "ratrec", "u_dut.u_ratrec.u_load.",
            "ratrec", 1, ExpectMasked);
  add_class("ratrec_engines", "rate-recovery stream engines", "ratrec",
            "u_dut.u_ratrec.u_engines.", "ratrec", 1, ExpectLive);
  add_class("ratrec_slices", "rate-recovery boundary slices", "ratrec",
            {"u_dut.u_ratrec.u_llr_skid.,u_dut.u_ratrec.u_harq_skid.,u_dut.u_ratrec.u_wb_skid.,",
             "u_dut.u_ratrec.split_q,u_dut.u_ratrec.split_copy_q,u_dut.u_ratrec.split_mismatch_q,",
             "u_dut.u_ratrec.u_split_valid."}, "llr_beat", 2,
            ExpectLive);
  add_class("ratrec_wb", "rate-recovery write-back", "ratrec", "u_dut.u_ratrec.u_wb.", "ratrec",
            2, ExpectDetected);

  // schedule
  add_class("sched_streams", "schedule streams", "sched", "u_dut.u_sched.u_stream.", "stream",
            1, ExpectDetected);
  add_class("sched_held", "schedule held state", "sched", "u_dut.u_sched.u_held.", "stream", 1,
            ExpectCounted);

  // decoder
  add_class("dec_scoreboard", "decoder scoreboard", "dec",
            {"u_dut.u_dec.u_ctl.u_look.u_sb.,u_dut.u_dec.u_ctl.u_look.g_sb,",
             "u_dut.u_dec.u_ctl.u_look.res_"}, "dec", 1, ExpectRecovered);
  add_class("dec_record_valid", "decoder record valid bits", "dec",
            "u_dut.u_dec.u_ctl.u_look.u_tables.rec_valid_q", "dec", 1, ExpectRecovered);
  add_class("dec_offsets", "decoder offset tables", "dec", "u_dut.u_dec.u_ctl.u_look.u_tables.",
            "dec", 1, ExpectRecovered);
  add_class("dec_iteration", "decoder iteration state", "dec",
            {"u_dut.u_dec.u_ctl.u_iter.,u_dut.u_dec.u_ctl.u_lockstep.g_copy[0].u_iter.,",
             "u_dut.u_dec.u_ctl.u_lockstep.g_copy[1].u_iter."}, "dec", 1, ExpectRecovered);
  add_class("dec_sequencer", "decoder sequencer", "dec",
            {"u_dut.u_dec.u_ctl.u_wseq.,u_dut.u_dec.u_ctl.pos_q,u_dut.u_dec.u_ctl.edge_index_q,",
             "u_dut.u_dec.u_ctl.issue_addr_q,u_dut.u_dec.u_ctl.now_q,u_dut.u_dec.u_ctl.state_q,",
             "u_dut.u_dec.u_ctl.last_gate_q,u_dut.u_dec.u_ctl.last_earliest_q,",
             "u_dut.u_dec.u_ctl.u_lockstep.,u_dut.u_dec.u_ctl.u_block."}, "dec", 1,
            ExpectRecovered);

  // CRC and output
  add_class("crc_tmr", "CRC block state", "crc",
            {"u_dut.u_crc.u_block_tmr.,u_dut.u_crc.u_stream_tmr.,u_dut.u_crc.u_jobs_tmr.,",
             "u_dut.u_crc.u_request_tmr.,u_dut.u_crc.u_words_tmr.,",
             "u_dut.u_crc.u_extract.u_control_tmr.,u_dut.u_crc.u_hd_buf.u_write_tmr."}, "crc", 1,
            ExpectCounted);
  add_class("crc_input", "CRC hard-decision input", "crc",
            "u_dut.u_crc.u_hd_buf.wr_bits_q,u_dut.u_crc.u_hd_buf.wr_parity_q", "hd_write", 1,
            ExpectDetected);
  add_class("crc_check", "CRC block check", "crc",
            "u_dut.u_crc.block_crc_q,u_dut.u_crc.u_check_shadow.", "crc", 1, ExpectDetected);
  add_class("crc_emit", "CRC emit path", "crc",
            "u_dut.u_crc.u_extract.,u_dut.u_crc.u_out_fifo.,u_dut.u_crc.out_parity_q", "crc_out",
            1, ExpectDetected);
endfunction

function automatic int find_upset_class(input string key);
  foreach (upset_classes[c]) if (upset_classes[c].key == key) return c;
  return -1;
endfunction

// places an upset can hit, drawn with weight by bit count
upset_place_t    upset_places[$];
string           place_class[$];
int unsigned     draw_places[$];
longint unsigned draw_weights[$];
longint unsigned draw_total;

function automatic longint unsigned ram_bits(input int unsigned first, input int unsigned count);
  int unsigned words;
  int unsigned width;
  longint unsigned bits;
  bits = 0;
  for (int unsigned index = first; index < first + count; index++) begin
    ram_size(index, words, width);
    bits += 64'(words) * 64'(width);
  end
  return bits;
endfunction

function automatic void add_ram_place(input string name, input string unit, input int unsigned first,
                                      input int unsigned count);
  upset_places.push_back('{name, unit, PlaceRam, first, count, 0, ram_bits(first, count)});
endfunction

// the triplicated copies are flops of the generated list too, so these places weigh nothing
function automatic void add_tmr_place(input string name, input string unit, input int unsigned first);
  upset_places.push_back('{name, unit, PlaceTmr, first, 1, 0, 0});
endfunction

function automatic void init_upset_places();
  flop_range_t ranges[$];
  upset_places.delete();
  if (RamModels != RamLast + 1) begin
    $fatal(1, "the design has %0d RAM models and the injector knows %0d", RamModels, RamLast + 1);
  end
  add_ram_place("queue RAM", "regs", RamQueue, 1);
  add_ram_place("ring RAM", "regs", RamRing, 1);
  add_ram_place("log RAM", "regs", RamLog, 1);
  add_ram_place("DMA read buffer", "dma", RamDmaRead, 1);
  add_ram_place("DMA write buffer", "dma", RamDmaWrite, 1);
  add_ram_place("channel buffers", "ratrec", RamChannel, 2 * ChannelBanks);
  add_ram_place("schedule RAM", "sched", RamSched, 1);
  add_ram_place("P RAM", "dec", RamP, 1);
  add_ram_place("check-node record RAM", "dec", RamRecord, 1);
  add_ram_place("check-node sign RAM", "dec", RamSign, 1);
  add_ram_place("Q FIFO RAM", "dec", RamQ, 1);
  add_ram_place("residue RAM", "dec", RamResidue, 1);
  add_ram_place("hard-decision buffer", "crc", RamHardDecision, 1);
`ifdef MNC_TB_CODEC
  add_ram_place("codeword buffers", "enc", RamEncBuffer, 2);
  add_ram_place("packed buffer", "ratmatch", RamPacked, 2);
  add_ram_place("CRC attach buffer", "crc_attach", RamAttach, 1);
`endif
  add_tmr_place("queue push counts", "regs", TmrPushCount);
  add_tmr_place("queue pop state", "regs", TmrPopState);
  add_tmr_place("ring pointers", "regs", TmrRingPointers);
  add_tmr_place("log pointers", "regs", TmrLogPointers);
  add_tmr_place("job control", "fault", TmrJobControl);
  add_tmr_place("schedule held state", "sched", TmrSchedHeld);
  add_tmr_place("CRC block state", "crc", TmrCrcBlock);
  add_tmr_place("CRC stream state", "crc", TmrCrcStream);
  add_tmr_place("CRC job state", "crc", TmrCrcJobs);
  add_tmr_place("CRC write request", "crc", TmrCrcRequest);
  add_flop_places(ranges);
  foreach (ranges[i]) begin
    upset_places.push_back('{ranges[i].path, ranges[i].unit, PlaceFlop, ranges[i].index, 1,
                             ranges[i].low, 64'(ranges[i].count)});
  end

  // the class of every place, a RAM group or a triplicated register being a class of its own
  init_upset_classes();
  place_class.delete();
  foreach (upset_places[p]) begin
    string name;
    name = upset_places[p].kind == PlaceFlop ? {upset_places[p].unit, " other flops"} :
        upset_places[p].name;
    if (upset_places[p].kind == PlaceFlop) begin
      foreach (upset_classes[c]) begin
        if (has_prefix(upset_places[p].name, upset_classes[c].prefixes)) begin
          name = upset_classes[c].name;
          break;
        end
      end
    end
    place_class.push_back(name);
  end
endfunction

function automatic int find_upset_place(input string name);
  foreach (upset_places[i]) if (upset_places[i].name == name) return i;
  return -1;
endfunction


// the places the campaign draws from, narrowed by name, name prefixes, unit, kind or class when
// one is given
function automatic void select_places(input string name, input string prefix, input string unit,
                                      input string kind, input string class_name = "");
  draw_places.delete();
  draw_weights.delete();
  draw_total = 0;
  foreach (upset_places[i]) begin
    if (upset_places[i].bits == 0 && name == "") continue;
    if (name != "" && upset_places[i].name != name) continue;
    if (prefix != "" && !has_prefix(upset_places[i].name, prefix)) continue;
    if (unit != "" && upset_places[i].unit != unit) continue;
    if (kind == "ram" && upset_places[i].kind != PlaceRam) continue;
    if (kind == "flop" && upset_places[i].kind == PlaceRam) continue;
    if (class_name != "" && place_class[i] != class_name) continue;
    draw_total += upset_places[i].bits == 0 ? 1 : upset_places[i].bits;
    draw_places.push_back(i);
    draw_weights.push_back(draw_total);
  end
  if (draw_places.size() == 0)
    $fatal(1, "no upset place named '%s' or starting with '%s' in unit '%s' of kind '%s' and class '%s'",
           name, prefix, unit, kind, class_name);
endfunction

// one place, with the chance of its share of the bits
function automatic int unsigned draw_place();
  longint unsigned target;
  int unsigned     low;
  int unsigned     high;
  target = {$urandom, $urandom} % draw_total;
  low  = 0;
  high = draw_places.size() - 1;
  while (low < high) begin
    int unsigned middle;
    middle = (low + high) / 2;
    if (draw_weights[middle] > target) high = middle;
    else low = middle + 1;
  end
  return draw_places[low];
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
  upset.held  = 1'b1;
  upset.known = 1'b1;
  case (upset_places[place].kind)
    PlaceRam: begin
      ram_size(upset.index, words, width);
      upset.word = $urandom_range(words - 1, 0);
      upset.bit_index = $urandom_range(width - 1, 0);
    end
    PlaceTmr: begin
      upset.copy = $urandom_range(2, 0);
      width = tmr_width(upset.index);
      upset.bit_index = $urandom_range(width - 1, 0);
    end
    default: begin
      upset.bit_index = upset_places[place].low +
          $urandom_range(int'(upset_places[place].bits) - 1, 0);
    end
  endcase
  return upset;
endfunction

task automatic apply_upset(inout upset_t upset);
  case (upset_places[upset.place].kind)
    PlaceRam: ram_flip(upset.index, upset.word, upset.bit_index);
    PlaceTmr: tmr_flip(upset.index, upset.copy, upset.bit_index);
    default: flop_flip(upset.index, upset.bit_index, upset.held, upset.known);
  endcase
endtask

function automatic string upset_text(input upset_t upset);
  case (upset_places[upset.place].kind)
    PlaceRam: begin
      return $sformatf("%s (RAM %0d) word %0d bit %0d at cycle %0d",
                       upset_places[upset.place].name, upset.index, upset.word, upset.bit_index,
                       upset.cycle);
    end
    PlaceTmr: begin
      return $sformatf("%s copy %0d bit %0d at cycle %0d", upset_places[upset.place].name,
                       upset.copy, upset.bit_index, upset.cycle);
    end
    default: begin
      return $sformatf("flop %s bit %0d at cycle %0d%s", upset_places[upset.place].name,
                       upset.bit_index, upset.cycle, upset.known ? "" : " (the bit was unknown)");
    end
  endcase
endfunction

// flips the bit just after a falling edge
task automatic inject_now(inout upset_t upset);
  @(negedge clk);
  upset.cycle = cycle;
  apply_upset(upset);
endtask
