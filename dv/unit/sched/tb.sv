module tb;
  import mnc_pkg::*;
  import mnc_sched_pkg::*;

  localparam mnc_cfg_t Cfg = MncCfgCodec;
  localparam longint unsigned SchedBase = 64'h2000;
  localparam int unsigned MaxImageWords = 1024;
  localparam int unsigned DecIterations = 3;
  localparam int unsigned Bg1FirstEdge = 22;

  typedef struct {
    logic [ColWidth-1:0]   col;
    logic [ShiftWidth-1:0] shift;
    logic [LayerWidth-1:0] layer;
    logic [1:0]            deg_class;
    logic                  layer_first;
    logic                  layer_last;
    logic                  iter_last;
  } exp_edge_t;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 400000) begin
      $fatal(1, "watchdog: schedule test did not finish");
    end
  end

  task automatic fail(input string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  // image
  logic [127:0] image[MaxImageWords];
  int unsigned  image_words;

  task automatic read_image();
    string path;
    string line;
    int fd;
    logic [127:0] word;
    if (!$value$plusargs("image=%s", path)) begin
      path = "dv/tests/cases/sched/sched_image.hex";
    end
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open the schedule image %s", path);
    image_words = 0;
    while ($fgets(line, fd)) begin
      if (line.len() < 32 || line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%h", word) != 1) $fatal(1, "unparsed image line: %s", line);
      if (image_words == MaxImageWords) $fatal(1, "the image has over %0d words", MaxImageWords);
      image[image_words] = word;
      image_words++;
    end
    $fclose(fd);
    if (image_words != 32'(image[0][63:48])) begin
      $fatal(1, "the image has %0d words, its header says %0d", image_words, image[0][63:48]);
    end
  endtask

  // lifting set and shift, written apart from the design's own functions
  function automatic int unsigned lift_set(int unsigned zc);
    int unsigned odd;
    odd = zc;
    while (odd % 2 == 0) odd = odd / 2;
    return (odd - 1) / 2;
  endfunction

  // edge list of one pass over every layer of a base graph, in image order
  function automatic void expected_pass(input bit bg, input int unsigned zc, ref exp_edge_t list[$]);
    int unsigned layers [2];
    int unsigned edges  [2];
    int unsigned layer_base;
    int unsigned edge_base;
    int unsigned set;
    list.delete();
    layers[0] = image[0][71:64];
    layers[1] = image[0][79:72];
    edges[0]  = image[0][95:80];
    edges[1]  = image[0][111:96];
    layer_base = bg ? 1 + layers[0] + edges[0] : 1;
    edge_base  = layer_base + layers[bg];
    set        = lift_set(zc);
    for (int unsigned p = 0; p < layers[bg]; p++) begin
      logic [127:0] layer_word;
      int unsigned  degree;
      layer_word = image[layer_base+p];
      degree     = layer_word[15:8];
      for (int unsigned e = 0; e < degree; e++) begin
        logic [127:0] edge_word;
        exp_edge_t    item;
        edge_word        = image[edge_base+layer_word[47:32]+e];
        item.col         = edge_word[6:0];
        item.shift       = ShiftWidth'(edge_word[32+12*set+:12] % zc);
        item.layer       = layer_word[5:0];
        item.deg_class   = layer_word[17:16];
        item.layer_first = e == 0;
        item.layer_last  = e == degree - 1;
        item.iter_last   = p == layers[bg] - 1 && e == degree - 1;
        list.push_back(item);
      end
    end
  endfunction

  function automatic string show(input mnc_edge_t seen);
    return $sformatf("col %0d shift %0d layer %0d class %0d half %b first %b last %b iter %b err %b",
                     seen.col, seen.shift, seen.layer, seen.deg_class, seen.half_active,
                     seen.layer_first, seen.layer_last, seen.iter_last, seen.err);
  endfunction

  function automatic bit same(input mnc_edge_t seen, input exp_edge_t want);
    return seen.col == want.col && seen.shift == want.shift && seen.layer == want.layer
        && seen.deg_class == want.deg_class && seen.half_active == 2'b01
        && seen.layer_first == want.layer_first && seen.layer_last == want.layer_last
        && seen.iter_last == want.iter_last && !seen.err;
  endfunction

  // device under test
  mnc_ctrl_t                  ctrl;
  logic                       load;
  logic                       busy;
  logic                       ready;
  logic                       load_err;
  logic                       img_req_valid;
  logic                       img_req_ready;
  mnc_dma_req_t               img_req;
  logic                       img_data_valid;
  logic                       img_data_ready;
  mnc_dma_rdata_t             img_data;
  logic                       cmd_valid;
  logic                       cmd_ready;
  mnc_sched_cmd_t             cmd;
  logic [1:0][NumColsMax-1:0] col_active;
  logic                       edge_valid;
  logic                       edge_ready;
  mnc_edge_t                  edge_data;
  logic                       stop;
  logic                       enc_cmd_valid;
  logic                       enc_cmd_ready;
  mnc_sched_cmd_t             enc_cmd;
  logic                       enc_edge_valid;
  logic                       enc_edge_ready;
  mnc_edge_t                  enc_edge;
  logic                       enc_stop;
  mnc_err_t                   err;

  mnc_sched #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .ctrl_i          (ctrl),
    .load_i          (load),
    .busy_o          (busy),
    .ready_o         (ready),
    .load_err_o      (load_err),
    .img_req_valid_o (img_req_valid),
    .img_req_ready_i (img_req_ready),
    .img_req_o       (img_req),
    .img_data_valid_i(img_data_valid),
    .img_data_ready_o(img_data_ready),
    .img_data_i      (img_data),
    .cmd_valid_i     (cmd_valid),
    .cmd_ready_o     (cmd_ready),
    .cmd_i           (cmd),
    .col_active_i    (col_active),
    .edge_valid_o    (edge_valid),
    .edge_ready_i    (edge_ready),
    .edge_o          (edge_data),
    .stop_i          (stop),
    .enc_cmd_valid_i (enc_cmd_valid),
    .enc_cmd_ready_o (enc_cmd_ready),
    .enc_cmd_i       (enc_cmd),
    .enc_edge_valid_o(enc_edge_valid),
    .enc_edge_ready_i(enc_edge_ready),
    .enc_edge_o      (enc_edge),
    .enc_stop_i      (enc_stop),
    .err_o           (err)
  );

  // image reads, whole 16-byte words from an aligned base
  int unsigned stream_word[$];
  int unsigned stream_count[$];

  assign img_req_ready = 1'b1;

  always_comb begin
    img_data_valid = stream_count.size() != 0;
    img_data       = '0;
    if (img_data_valid) begin
      img_data.data = image[stream_word[0]];
      img_data.last = stream_count[0] == 1;
    end
  end

  always @(posedge clk) begin
    if (img_data_valid && img_data_ready) begin
      if (stream_count[0] == 1) begin
        void'(stream_word.pop_front());
        void'(stream_count.pop_front());
      end else begin
        stream_word[0]++;
        stream_count[0]--;
      end
    end
    if (img_req_valid && img_req_ready) begin
      if (img_req.addr % 16 != 0 || img_req.len % 16 != 0 || img_req.len == 0) begin
        fail($sformatf("image request at 0x%0h of %0d bytes", img_req.addr, img_req.len));
      end
      stream_word.push_back(int'((img_req.addr - SchedBase) / 16));
      stream_count.push_back(int'(img_req.len / 16));
    end
  end

  // error events and err edges
  mnc_err_t err_seen[$];
  bit       dec_err_edge;
  bit       enc_err_edge;

  always @(posedge clk) begin
    if (err.valid) begin
      err_seen.push_back(err);
    end
    if (edge_valid && edge_ready && edge_data.err) begin
      dec_err_edge = 1'b1;
    end
    if (enc_edge_valid && enc_edge_ready && enc_edge.err) begin
      enc_err_edge = 1'b1;
    end
  end

  task automatic load_image();
    @(posedge clk);
    load <= 1'b1;
    @(posedge clk);
    load <= 1'b0;
    @(posedge clk);
    while (busy) @(posedge clk);
    if (!ready || load_err) fail("the image did not load");
  endtask

  // modulo stages on their own, every shift value against every lifting size
  logic [ValueWidth-1:0] mod_value;
  logic [ZcWidth-1:0]    mod_zc;
  logic [ShiftWidth-1:0] mod_shift;

  mnc_sched_mod u_mod (
    .clk_i  (clk),
    .value_i(mod_value),
    .zc_i   (mod_zc),
    .shift_o(mod_shift)
  );

  task automatic check_mod();
    int unsigned sizes;
    sizes = 0;
    for (int unsigned zc = 2; zc <= 384; zc++) begin
      if (lift_set(zc) > 7) continue;
      sizes++;
      mod_zc <= ZcWidth'(zc);
      repeat (2) @(posedge clk);
      for (int unsigned v = 0; v < 514; v++) begin
        mod_value <= ValueWidth'(v);
        @(posedge clk);
        #1;
        if (v >= 2 && mod_shift != ShiftWidth'((v - 2) % zc)) begin
          fail($sformatf("%0d mod %0d gave %0d", v - 2, zc, mod_shift));
        end
      end
    end
    $display("modulo stages: %0d lifting sizes, values 0 to 511", sizes);
  endtask

  // one encoder pass with random backpressure
  task automatic enc_pass(input bit bg, input int unsigned zc, input bit job, input int ready_pct,
                          output int unsigned cycles);
    exp_edge_t   list[$];
    int unsigned count;
    longint unsigned start;
    expected_pass(bg, zc, list);
    @(posedge clk);
    enc_cmd_valid <= 1'b1;
    enc_cmd       <= '{job: job, bg: bg, zc: ZcWidth'(zc), dual: 1'b1};
    @(posedge clk);
    while (!enc_cmd_ready) @(posedge clk);
    enc_cmd_valid <= 1'b0;
    start = cycle;
    count = 0;
    while (count < list.size()) begin
      enc_edge_ready <= ($urandom_range(99) < ready_pct);
      @(posedge clk);
      if (enc_edge_valid && enc_edge_ready) begin
        if (!same(enc_edge, list[count])) begin
          fail($sformatf("BG%0d Zc %0d encoder edge %0d: seen %s, expected col %0d shift %0d layer %0d",
                         bg + 1, zc, count, show(enc_edge), list[count].col, list[count].shift,
                         list[count].layer));
        end
        count++;
      end
      if (cycle - start > 20000) begin
        fail($sformatf("BG%0d Zc %0d encoder pass stalled after %0d edges", bg + 1, zc, count));
        break;
      end
    end
    cycles = int'(cycle - start);
    enc_edge_ready <= 1'b1;
    repeat (40) begin
      @(posedge clk);
      if (enc_edge_valid) begin
        fail($sformatf("BG%0d Zc %0d encoder edge after the final one: %s", bg + 1, zc, show(enc_edge)));
        break;
      end
    end
    enc_edge_ready <= 1'b0;
  endtask

  // decoder stream of every layer, one edge a cycle, iterations counted
  task automatic dec_stream(input bit bg, input int unsigned zc, input bit job,
                            output int unsigned first_edge, output int unsigned cycles);
    exp_edge_t   list[$];
    int unsigned count;
    int unsigned total;
    longint unsigned start;
    expected_pass(bg, zc, list);
    total = DecIterations * list.size();
    @(posedge clk);
    stop       <= 1'b0;
    cmd_valid  <= 1'b1;
    cmd        <= '{job: job, bg: bg, zc: ZcWidth'(zc), dual: 1'b0};
    col_active <= '1;
    edge_ready <= 1'b1;
    @(posedge clk);
    while (!cmd_ready) @(posedge clk);
    cmd_valid <= 1'b0;
    start = cycle;
    count = 0;
    first_edge = 0;
    cycles = 0;
    while (count < total) begin
      @(posedge clk);
      if (count != 0 && !edge_valid) begin
        fail($sformatf("BG%0d Zc %0d decoder stream paused after %0d edges", bg + 1, zc, count));
        break;
      end
      if (edge_valid) begin
        if (count == 0) first_edge = int'(cycle - start);
        if (!same(edge_data, list[count%list.size()])) begin
          fail($sformatf("BG%0d Zc %0d decoder edge %0d: seen %s", bg + 1, zc, count, show(edge_data)));
        end
        count++;
      end
      if (cycle - start > 20000) begin
        fail($sformatf("BG%0d Zc %0d decoder stream stalled", bg + 1, zc));
        break;
      end
    end
    cycles = int'(cycle - start) - first_edge;
    stop <= 1'b1;
    @(posedge clk);
  endtask

  task automatic expect_err(input mnc_fault_e kind, input bit uncorrectable, input bit job,
                            input string what);
    bit found;
    found = 1'b0;
    foreach (err_seen[i]) begin
      if (err_seen[i].kind == kind && err_seen[i].uncorrectable == uncorrectable
          && err_seen[i].job == job) begin
        found = 1'b1;
      end
    end
    if (!found) fail($sformatf("%s: no event of kind %s charged to job %0d", what, kind.name(), job));
    err_seen.delete();
  endtask

  // an upset in one copy of a stream ends the stream with an err edge
  mnc_sched_addr_t        flip_addr;
  logic [DegreeWidth-1:0] flip_left;

  task automatic upset_stream(input bit enc_side);
    err_seen.delete();
    dec_err_edge = 1'b0;
    enc_err_edge = 1'b0;
    @(posedge clk);
    if (enc_side) begin
      enc_cmd_valid <= 1'b1;
      enc_cmd       <= '{job: 1'b1, bg: 1'b0, zc: 9'd384, dual: 1'b0};
      @(posedge clk);
      while (!enc_cmd_ready) @(posedge clk);
      enc_cmd_valid  <= 1'b0;
      enc_edge_ready <= 1'b1;
      while (!enc_edge_valid) @(posedge clk);
      repeat (30) @(posedge clk);
      flip_addr = u_dut.g_enc.u_enc_stream.g_copy[1].u_stream.cur_addr_q ^ 9'd4;
      force u_dut.g_enc.u_enc_stream.g_copy[1].u_stream.cur_addr_q = flip_addr;
      @(posedge clk);
      release u_dut.g_enc.u_enc_stream.g_copy[1].u_stream.cur_addr_q;
      repeat (50) @(posedge clk);
      if (!enc_err_edge) fail("encoder stream upset gave no err edge");
      if (enc_edge_valid) fail("the encoder stream did not close after its err edge");
      enc_edge_ready <= 1'b0;
      repeat (5) @(posedge clk);
      expect_err(FaultTmr, 1'b1, 1'b1, "encoder stream upset");
    end else begin
      stop       <= 1'b0;
      cmd_valid  <= 1'b1;
      cmd        <= '{job: 1'b0, bg: 1'b1, zc: 9'd208, dual: 1'b0};
      col_active <= '1;
      edge_ready <= 1'b1;
      @(posedge clk);
      while (!cmd_ready) @(posedge clk);
      cmd_valid <= 1'b0;
      while (!edge_valid) @(posedge clk);
      repeat (50) @(posedge clk);
      flip_left = u_dut.u_stream.g_copy[0].u_stream.words_left_q ^ 5'd2;
      force u_dut.u_stream.g_copy[0].u_stream.words_left_q = flip_left;
      @(posedge clk);
      release u_dut.u_stream.g_copy[0].u_stream.words_left_q;
      repeat (50) @(posedge clk);
      if (!dec_err_edge) fail("decoder stream upset gave no err edge");
      stop <= 1'b1;
      repeat (5) @(posedge clk);
      expect_err(FaultTmr, 1'b1, 1'b0, "decoder stream upset");
    end
  endtask

  // Count and pointer flips in one copy's prefetch fifo, of either stream. A flip while no
  // stream is open, or while the list is built and the fifo is empty, must change nothing. A
  // flip as the first pair enters the empty fifo, or while the fifo holds pairs behind a held
  // edge, must end the stream with an err edge and an uncorrectable FaultTmr event, and a held
  // edge must stay until it is taken. A flip of the empty fifo while the first reads are in
  // flight may do either, because a flipped count can withhold the copy's read request. The
  // edges before the err edge must all be right.
  localparam int unsigned FifoFlipBits = 12;
  localparam int unsigned FifoPhases = 5;
  localparam string FifoPhaseNames[FifoPhases] = '{"no stream", "list build", "first pair",
                                                   "edge held", "reads in flight"};
  localparam int unsigned ExpectMasked = 0;
  localparam int unsigned ExpectFlagged = 1;
  localparam int unsigned ExpectEither = 2;
  localparam int unsigned FifoPhaseExpect[FifoPhases] = '{ExpectMasked, ExpectMasked,
      ExpectFlagged, ExpectFlagged, ExpectEither};

  logic [63:0] flip_bits;
  int unsigned fifo_flagged[2][FifoPhases];
  int unsigned fifo_masked[2][FifoPhases];

`define FLIP(path, index) \
  begin \
    flip_bits = 64'(path); \
    flip_bits[index] = ~flip_bits[index]; \
    force path = flip_bits; \
    release path; \
  end

  function automatic string fifo_flip_name(input bit enc_side, input int unsigned copy,
                                           input int unsigned bit_index);
    string names[3] = '{"count_q", "wr_ptr_q", "rd_ptr_q"};
    return $sformatf("%s copy %0d %s bit %0d", enc_side ? "encoder" : "decoder", copy,
                     names[bit_index/4], bit_index % 4);
  endfunction

  task automatic fifo_flip(input bit enc_side, input int unsigned copy, input int unsigned bit_index);
    case ({enc_side, 1'(copy)})
      2'b00: begin
        case (bit_index / 4)
          0: `FLIP(u_dut.u_stream.g_copy[0].u_stream.u_fifo.count_q, bit_index % 4)
          1: `FLIP(u_dut.u_stream.g_copy[0].u_stream.u_fifo.wr_ptr_q, bit_index % 4)
          default: `FLIP(u_dut.u_stream.g_copy[0].u_stream.u_fifo.rd_ptr_q, bit_index % 4)
        endcase
      end
      2'b01: begin
        case (bit_index / 4)
          0: `FLIP(u_dut.u_stream.g_copy[1].u_stream.u_fifo.count_q, bit_index % 4)
          1: `FLIP(u_dut.u_stream.g_copy[1].u_stream.u_fifo.wr_ptr_q, bit_index % 4)
          default: `FLIP(u_dut.u_stream.g_copy[1].u_stream.u_fifo.rd_ptr_q, bit_index % 4)
        endcase
      end
      2'b10: begin
        case (bit_index / 4)
          0: `FLIP(u_dut.g_enc.u_enc_stream.g_copy[0].u_stream.u_fifo.count_q, bit_index % 4)
          1: `FLIP(u_dut.g_enc.u_enc_stream.g_copy[0].u_stream.u_fifo.wr_ptr_q, bit_index % 4)
          default: `FLIP(u_dut.g_enc.u_enc_stream.g_copy[0].u_stream.u_fifo.rd_ptr_q, bit_index % 4)
        endcase
      end
      default: begin
        case (bit_index / 4)
          0: `FLIP(u_dut.g_enc.u_enc_stream.g_copy[1].u_stream.u_fifo.count_q, bit_index % 4)
          1: `FLIP(u_dut.g_enc.u_enc_stream.g_copy[1].u_stream.u_fifo.wr_ptr_q, bit_index % 4)
          default: `FLIP(u_dut.g_enc.u_enc_stream.g_copy[1].u_stream.u_fifo.rd_ptr_q, bit_index % 4)
        endcase
      end
    endcase
  endtask

  function automatic bit fifo_error(input bit enc_side, input int unsigned copy);
    case ({enc_side, 1'(copy)})
      2'b00: return u_dut.u_stream.g_copy[0].u_stream.u_fifo.error_o;
      2'b01: return u_dut.u_stream.g_copy[1].u_stream.u_fifo.error_o;
      2'b10: return u_dut.g_enc.u_enc_stream.g_copy[0].u_stream.u_fifo.error_o;
      default: return u_dut.g_enc.u_enc_stream.g_copy[1].u_stream.u_fifo.error_o;
    endcase
  endfunction

  // the moment of the flip, seen in copy 0 of the stream
  function automatic bit fifo_placed(input bit enc_side, input int unsigned phase);
    int unsigned state;
    int unsigned count;
    bit          push;
    bit          valid;
    if (enc_side) begin
      state = u_dut.g_enc.u_enc_stream.g_copy[0].u_stream.state_q;
      count = u_dut.g_enc.u_enc_stream.g_copy[0].u_stream.u_fifo.count_q;
      push  = u_dut.g_enc.u_enc_stream.g_copy[0].u_stream.push;
      valid = enc_edge_valid;
    end else begin
      state = u_dut.u_stream.g_copy[0].u_stream.state_q;
      count = u_dut.u_stream.g_copy[0].u_stream.u_fifo.count_q;
      push  = u_dut.u_stream.g_copy[0].u_stream.push;
      valid = edge_valid;
    end
    case (phase)
      1: return state == 1;
      2: return state == 3 && count == 0 && push;
      3: return valid && count > 2;
      default: return state == 3 && count == 0 && !push;
    endcase
  endfunction

  task automatic fifo_upset(input bit enc_side, input int unsigned copy, input int unsigned bit_index,
                            input int unsigned phase);
    exp_edge_t   list[$];
    string       what;
    bit          job;
    bit          flipped;
    bit          just_flipped;
    bit          flagged;
    bit          taken_held;
    int unsigned count;
    int unsigned held_cycles;
    mnc_edge_t   held;
    longint unsigned start;
    what = $sformatf("%s, %s", fifo_flip_name(enc_side, copy, bit_index), FifoPhaseNames[phase]);
    job  = 1'(bit_index);
    expected_pass(1'b1, 40, list);
    err_seen.delete();
    dec_err_edge = 1'b0;
    enc_err_edge = 1'b0;
    flipped      = 1'b0;
    just_flipped = 1'b0;

    if (phase == 0) begin
      @(negedge clk);
      fifo_flip(enc_side, copy, bit_index);
      flipped = 1'b1;
      #1;
      if (!fifo_error(enc_side, copy)) fail($sformatf("%s: the fifo saw no error", what));
      repeat (5) begin
        @(negedge clk);
        if (edge_valid || enc_edge_valid || !cmd_ready || !enc_cmd_ready) begin
          fail($sformatf("%s: the idle stream changed", what));
          break;
        end
      end
    end

    @(posedge clk);
    if (enc_side) begin
      enc_cmd_valid <= 1'b1;
      enc_cmd       <= '{job: job, bg: 1'b1, zc: 9'd40, dual: 1'b0};
      enc_edge_ready <= 1'b0;
      @(posedge clk);
      while (!enc_cmd_ready) @(posedge clk);
      enc_cmd_valid <= 1'b0;
    end else begin
      stop       <= 1'b0;
      cmd_valid  <= 1'b1;
      cmd        <= '{job: job, bg: 1'b1, zc: 9'd40, dual: 1'b0};
      col_active <= '1;
      edge_ready <= 1'b0;
      @(posedge clk);
      while (!cmd_ready) @(posedge clk);
      cmd_valid <= 1'b0;
    end

    // edges are checked at the falling edge, after the flip, and taken at the next rising edge
    start       = cycle;
    count       = 0;
    flagged     = 1'b0;
    held_cycles = 0;
    taken_held  = 1'b0;
    while (count < list.size() + 8 && !flagged) begin
      bit        valid;
      bit        ready;
      mnc_edge_t seen;
      @(negedge clk);
      if (!flipped && fifo_placed(enc_side, phase)) begin
        fifo_flip(enc_side, copy, bit_index);
        flipped      = 1'b1;
        just_flipped = 1'b1;
        held         = enc_side ? enc_edge : edge_data;
      end
      ready = !(phase == 3 && (!flipped || held_cycles < 5));
      if (enc_side) begin
        enc_edge_ready = ready;
      end else begin
        edge_ready = ready;
      end
      #1;
      if (just_flipped && !fifo_error(enc_side, copy)) begin
        fail($sformatf("%s: the fifo saw no error", what));
      end
      just_flipped = 1'b0;
      valid = enc_side ? enc_edge_valid : edge_valid;
      seen  = enc_side ? enc_edge : edge_data;
      if (phase == 3 && flipped && !taken_held) begin
        if (!valid || seen !== held) begin
          fail($sformatf("%s: the held edge changed", what));
          taken_held = 1'b1;
        end
        held_cycles++;
        taken_held = ready;
      end
      if (valid && ready) begin
        if (seen.err) begin
          flagged = 1'b1;
        end else if (!same(seen, list[count%list.size()])) begin
          fail($sformatf("%s: edge %0d is %s", what, count, show(seen)));
        end
        count++;
        // the encoder pass ends on its final edge
        if (enc_side && seen.iter_last) break;
      end
      if (cycle - start > 2000) begin
        fail($sformatf("%s: the stream stalled after %0d edges", what, count));
        break;
      end
    end
    if (!flipped) fail($sformatf("%s: the flip found no place", what));
    if (enc_side && !flagged && count != list.size()) begin
      fail($sformatf("%s: the encoder pass ended after %0d edges", what, count));
    end

    @(negedge clk);
    if (enc_side) begin
      enc_edge_ready = 1'b0;
    end else begin
      edge_ready = 1'b0;
      stop       = 1'b1;
    end
    repeat (5) @(posedge clk);
    if (flagged) begin
      fifo_flagged[enc_side][phase]++;
      expect_err(FaultTmr, 1'b1, job, what);
    end else begin
      fifo_masked[enc_side][phase]++;
      if (err_seen.size() != 0) fail($sformatf("%s: %0d error events", what, err_seen.size()));
    end
    if (FifoPhaseExpect[phase] != ExpectEither &&
        flagged != (FifoPhaseExpect[phase] == ExpectFlagged)) begin
      fail($sformatf("%s: the stream was %s", what, flagged ? "flagged" : "not flagged"));
    end
    err_seen.delete();
  endtask

  task automatic fifo_upsets();
    for (int unsigned side = 0; side < 2; side++) begin
      for (int unsigned phase = 0; phase < FifoPhases; phase++) begin
        fifo_flagged[side][phase] = 0;
        fifo_masked[side][phase]  = 0;
        for (int unsigned copy = 0; copy < 2; copy++) begin
          for (int unsigned bit_index = 0; bit_index < FifoFlipBits; bit_index++) begin
            fifo_upset(1'(side), copy, bit_index, phase);
          end
        end
        $display("fifo flips, %s stream, %-15s: %0d flagged, %0d masked", side ? "encoder" : "decoder",
                 FifoPhaseNames[phase], fifo_flagged[side][phase], fifo_masked[side][phase]);
      end
    end
  endtask

  // an upset in the corrected read word fails the decoder stream
  mnc_sched_data_t flip_data;

  task automatic upset_read_data();
    err_seen.delete();
    dec_err_edge = 1'b0;
    @(posedge clk);
    stop       <= 1'b0;
    cmd_valid  <= 1'b1;
    cmd        <= '{job: 1'b1, bg: 1'b0, zc: 9'd52, dual: 1'b0};
    col_active <= '1;
    edge_ready <= 1'b1;
    @(posedge clk);
    while (!cmd_ready) @(posedge clk);
    cmd_valid <= 1'b0;
    while (!edge_valid) @(posedge clk);
    repeat (40) @(posedge clk);
    while (!u_dut.read_owner_q2.stream) @(posedge clk);
    flip_data = u_dut.read_data_q2 ^ (mnc_sched_data_t'(1) << 20);
    force u_dut.read_data_q2 = flip_data;
    @(posedge clk);
    release u_dut.read_data_q2;
    repeat (50) @(posedge clk);
    if (!dec_err_edge) fail("an upset in the read word gave no err edge");
    stop <= 1'b1;
    repeat (5) @(posedge clk);
    expect_err(FaultParity, 1'b1, 1'b1, "read word upset");
  endtask

  // an upset while no stream is open is flushed without a command
  var type(u_dut.u_stream.g_copy[1].u_stream.state_q) flip_state;

  task automatic upset_idle();
    err_seen.delete();
    @(posedge clk);
    flip_state = flip_state.first();
    flip_state = flip_state.next(3);
    force u_dut.u_stream.g_copy[1].u_stream.state_q = flip_state;
    @(posedge clk);
    release u_dut.u_stream.g_copy[1].u_stream.state_q;
    repeat (10) @(posedge clk);
    if (!cmd_ready) fail("the decoder stream did not recover from an idle upset");
    if (edge_valid) fail("an idle upset raised an edge");
    expect_err(FaultTmr, 1'b1, 1'b0, "idle upset");
  endtask

  // an abort closes a pass early, and the next pass is whole
  task automatic abort_enc();
    int unsigned cycles;
    @(posedge clk);
    enc_cmd_valid <= 1'b1;
    enc_cmd       <= '{job: 1'b0, bg: 1'b1, zc: 9'd40, dual: 1'b0};
    @(posedge clk);
    while (!enc_cmd_ready) @(posedge clk);
    enc_cmd_valid  <= 1'b0;
    enc_edge_ready <= 1'b1;
    while (!enc_edge_valid) @(posedge clk);
    repeat (20) @(posedge clk);
    enc_stop <= 1'b1;
    @(posedge clk);
    #1;
    if (enc_cmd_ready) fail("the encoder port took a command during its stop");
    @(posedge clk);
    enc_stop       <= 1'b0;
    enc_edge_ready <= 1'b0;
    @(posedge clk);
    #1;
    if (enc_edge_valid) fail("an aborted pass went on");
    enc_pass(1'b1, 40, 1'b0, 60, cycles);
  endtask

  // one flipped bit is corrected in use, reported and written back
  task automatic single_error_enc();
    int unsigned cycles;
    bit          found;
    err_seen.delete();
    u_dut.u_ram.flip_bit(5, 33);
    enc_pass(1'b0, 384, 1'b1, 100, cycles);
    found = 1'b0;
    foreach (err_seen[i]) begin
      if (err_seen[i].kind == FaultSchedErr && err_seen[i].corrected && err_seen[i].job) found = 1'b1;
    end
    if (!found) fail("a single-bit error in an encoder read gave no corrected event");
    if (!ready) fail("a single-bit error dropped the image");
    err_seen.delete();
    enc_pass(1'b0, 384, 1'b1, 100, cycles);
    if (err_seen.size() != 0) fail("the corrected word was not written back");
  endtask

  // two flipped bits in an edge word read by the encoder fail its pass
  task automatic double_error_enc();
    err_seen.delete();
    enc_err_edge = 1'b0;
    u_dut.u_ram.flip_bit(3, 10);
    u_dut.u_ram.flip_bit(3, 20);
    @(posedge clk);
    enc_cmd_valid <= 1'b1;
    enc_cmd       <= '{job: 1'b1, bg: 1'b0, zc: 9'd64, dual: 1'b0};
    @(posedge clk);
    while (!enc_cmd_ready) @(posedge clk);
    enc_cmd_valid  <= 1'b0;
    enc_edge_ready <= 1'b1;
    repeat (600) @(posedge clk);
    if (!enc_err_edge) fail("a double error gave no err edge to the encoder");
    enc_edge_ready <= 1'b0;
    repeat (5) @(posedge clk);
    expect_err(FaultSchedErr, 1'b1, 1'b1, "double error in an encoder read");
    while (busy || !ready) @(posedge clk);
    if (load_err) fail("the reload after a double error failed");
  endtask

  // A repair whose address or data is upset before the write is dropped, so no word is written
  // with wrong contents and good check bits. The scrubber repairs the word later.
  localparam int unsigned RamBits = RamDataWidth + RamCheckWidth;

  task automatic upset_repair(input bit on_addr);
    int unsigned        word;
    logic [RamBits-1:0] good;
    logic [RamBits-1:0] other;
    bit                 dropped;
    bit                 found;
    int unsigned        cycles;
    string              what;
    what = on_addr ? "repair address upset" : "repair data upset";
    word = on_addr ? 9 : 7;
    good  = u_dut.u_ram.mem[word];
    other = u_dut.u_ram.mem[word^1];
    err_seen.delete();
    u_dut.u_ram.flip_bit(word, 40);
    dropped = 1'b0;
    fork
      enc_pass(1'b0, 384, 1'b0, 100, cycles);
      begin
        @(negedge clk);
        while (!(u_dut.repair_pending_q && !u_dut.load_wr_valid)) @(negedge clk);
        if (on_addr) begin
          flip_addr = u_dut.repair_addr_q ^ mnc_sched_addr_t'(1);
          force u_dut.repair_addr_q = flip_addr;
        end else begin
          flip_data = u_dut.repair_data_q ^ (mnc_sched_data_t'(1) << 60);
          force u_dut.repair_data_q = flip_data;
        end
        #1;
        dropped = !u_dut.ram_we;
        @(posedge clk);
        #1;
        release u_dut.repair_addr_q;
        release u_dut.repair_data_q;
      end
    join
    if (!dropped) fail($sformatf("%s: the repair was written", what));
    if (u_dut.u_ram.mem[word^1] !== other) fail($sformatf("%s: the neighbouring word changed", what));
    found = 1'b0;
    foreach (err_seen[i]) begin
      if (err_seen[i].kind == FaultParity && err_seen[i].corrected) found = 1'b1;
    end
    if (!found) fail($sformatf("%s: no corrected parity event", what));
    for (int unsigned c = 0; c < 30000 && u_dut.u_ram.mem[word] !== good; c++) @(negedge clk);
    if (u_dut.u_ram.mem[word] !== good) fail($sformatf("%s: the scrubber did not repair the word", what));
    err_seen.delete();
  endtask

  // one flipped copy of a triplicated register changes nothing and counts as corrected
  var type(u_dut.u_ctl.u_copy1.value_q)                  flip_ctl;
  var type(u_dut.u_read_ctl.u_copy2.value_q)             flip_read;
  var type(u_dut.u_stream.u_state.u_copy0.value_q)       flip_pair;
  var type(u_dut.u_stream.g_copy[1].u_stream.mask_parity_q) flip_sel;

  task automatic upset_tmr_copies();
    int unsigned first;
    int unsigned cycles;
    bit          found;
    err_seen.delete();
    fork
      dec_stream(1'b0, 96, 1'b1, first, cycles);
      begin
        repeat (60) @(posedge clk);
        flip_ctl = u_dut.u_ctl.u_copy1.value_q ^ 17'h0_0802;
        force u_dut.u_ctl.u_copy1.value_q = flip_ctl;
        @(posedge clk);
        release u_dut.u_ctl.u_copy1.value_q;
        repeat (20) @(posedge clk);
        flip_read = u_dut.u_read_ctl.u_copy2.value_q ^ 8'h24;
        force u_dut.u_read_ctl.u_copy2.value_q = flip_read;
        @(posedge clk);
        release u_dut.u_read_ctl.u_copy2.value_q;
        repeat (20) @(posedge clk);
        flip_pair = u_dut.u_stream.u_state.u_copy0.value_q ^ 4'h6;
        force u_dut.u_stream.u_state.u_copy0.value_q = flip_pair;
        @(posedge clk);
        release u_dut.u_stream.u_state.u_copy0.value_q;
      end
    join
    repeat (5) @(posedge clk);
    found = 1'b0;
    foreach (err_seen[i]) begin
      if (err_seen[i].uncorrectable) fail("a flipped register copy gave an uncorrectable event");
      if (err_seen[i].kind == FaultTmr && err_seen[i].corrected) found = 1'b1;
    end
    if (!found) fail("a flipped register copy gave no corrected event");
    err_seen.delete();
  endtask

  // a disagreement while the decoder holds an edge keeps that edge until it is taken
  task automatic upset_held_edge();
    mnc_edge_t held;
    bit        taken;
    err_seen.delete();
    @(posedge clk);
    stop       <= 1'b0;
    cmd_valid  <= 1'b1;
    cmd        <= '{job: 1'b1, bg: 1'b1, zc: 9'd64, dual: 1'b0};
    col_active <= '1;
    edge_ready <= 1'b0;
    @(posedge clk);
    while (!cmd_ready) @(posedge clk);
    cmd_valid <= 1'b0;
    while (!edge_valid) @(posedge clk);
    repeat (10) @(posedge clk);
    held = edge_data;
    flip_sel = !u_dut.u_stream.g_copy[1].u_stream.mask_parity_q;
    force u_dut.u_stream.g_copy[1].u_stream.mask_parity_q = flip_sel;
    @(posedge clk);
    release u_dut.u_stream.g_copy[1].u_stream.mask_parity_q;
    repeat (5) begin
      #1;
      if (!edge_valid || edge_data !== held) fail("the held edge changed after a disagreement");
      @(posedge clk);
    end
    edge_ready <= 1'b1;
    @(posedge clk);
    #1;
    taken = 1'b0;
    @(posedge clk);
    #1;
    if (!edge_valid || !edge_data.err) fail("no err edge after the held edge was taken");
    edge_ready <= 1'b0;
    stop       <= 1'b1;
    repeat (5) @(posedge clk);
    expect_err(FaultTmr, 1'b1, 1'b1, "disagreement on a held edge");
  endtask

  // two events of one cycle go out as one event with a count of one more
  task automatic more_events();
    bit found;
    err_seen.delete();
    @(negedge clk);
    force u_dut.ctl_mismatch = 1'b1;
    force u_dut.read_ctl_mismatch = 1'b1;
    @(negedge clk);
    release u_dut.ctl_mismatch;
    release u_dut.read_ctl_mismatch;
    repeat (3) @(posedge clk);
    found = 1'b0;
    foreach (err_seen[i]) begin
      if (err_seen[i].corrected && err_seen[i].more_corrected == 2'd1) found = 1'b1;
    end
    if (err_seen.size() != 1 || !found) fail("two events of one cycle were not counted as one and one more");
    err_seen.delete();
  endtask

  // An upset of a staged word in the loader drops its write and loads the image again, and a
  // flipped copy of the loader's control changes nothing. The RAM ends equal to its contents
  // before the load.
  int unsigned image_requests = 0;

  always @(posedge clk) begin
    if (img_req_valid && img_req_ready) image_requests++;
  end

  var type(u_dut.u_load.u_ctl.u_copy1.value_q) flip_load;
  mnc_sched_data_t                             flip_staged;

  task automatic upset_loader();
    logic [RamBits-1:0] saved_words[Cfg.SchedWords];
    int unsigned        requests_before;
    bit                 found;
    for (int unsigned w = 0; w < Cfg.SchedWords; w++) saved_words[w] = u_dut.u_ram.mem[w];
    err_seen.delete();
    requests_before = image_requests;
    fork
      load_image();
      begin
        repeat (3) @(negedge clk);
        flip_load = u_dut.u_load.u_ctl.u_copy1.value_q ^ (1 << 3);
        force u_dut.u_load.u_ctl.u_copy1.value_q = flip_load;
        @(posedge clk);
        release u_dut.u_load.u_ctl.u_copy1.value_q;
        repeat (100) @(negedge clk);
        while (!u_dut.u_load.wr_valid_q) @(negedge clk);
        flip_staged = u_dut.u_load.wr_data_q ^ (mnc_sched_data_t'(1) << 90);
        force u_dut.u_load.wr_data_q = flip_staged;
        @(posedge clk);
        #1;
        release u_dut.u_load.wr_data_q;
      end
    join
    if (image_requests - requests_before != 4) begin
      fail($sformatf("a staged word upset gave %0d image requests, expected 4",
                     image_requests - requests_before));
    end
    for (int unsigned w = 0; w < Cfg.SchedWords; w++) begin
      if (u_dut.u_ram.mem[w] !== saved_words[w]) fail($sformatf("word %0d differs after the load", w));
    end
    found = 1'b0;
    foreach (err_seen[i]) begin
      if (err_seen[i].kind == FaultParity && err_seen[i].corrected) found = 1'b1;
      if (err_seen[i].uncorrectable) fail("a loader upset gave an uncorrectable event");
    end
    if (!found) fail("a staged word upset gave no corrected parity event");
    err_seen.delete();
  endtask

  // An upset of a beat in the loader's input register makes the load ask for the header again,
  // or run a second pass over the image. Either way the RAM ends as before and one corrected
  // parity event is seen.
  var type(u_dut.u_load.u_skid.main_q) flip_beat;

  // codes of the loader's StHeadData and StBody, because Verilator stops on an enumeration item
  // that is named through the hierarchy
  localparam logic [2:0] LoadHeadData = 3'd2;
  localparam logic [2:0] LoadBody = 3'd4;

  task automatic upset_input(input bit header);
    logic [RamBits-1:0] saved_words[Cfg.SchedWords];
    int unsigned        requests_before;
    int unsigned        requests_expected;
    bit                 found;
    for (int unsigned w = 0; w < Cfg.SchedWords; w++) saved_words[w] = u_dut.u_ram.mem[w];
    err_seen.delete();
    requests_before   = image_requests;
    requests_expected = header ? 3 : 4;
    fork
      load_image();
      begin
        @(negedge clk);
        if (header) begin
          while (!(u_dut.u_load.img_valid && u_dut.u_load.state_q == LoadHeadData)) begin
            @(negedge clk);
          end
        end else begin
          while (u_dut.u_load.state_q != LoadBody) @(negedge clk);
          repeat (40) @(negedge clk);
          while (!u_dut.u_load.img_valid) @(negedge clk);
        end
        // a data bit above the parity and the stream flags
        flip_beat = u_dut.u_load.u_skid.main_q ^ (type(flip_beat)'(1) << 70);
        force u_dut.u_load.u_skid.main_q = flip_beat;
        release u_dut.u_load.u_skid.main_q;
      end
    join
    if (image_requests - requests_before != requests_expected) begin
      fail($sformatf("an input beat upset gave %0d image requests, expected %0d",
                     image_requests - requests_before, requests_expected));
    end
    for (int unsigned w = 0; w < Cfg.SchedWords; w++) begin
      if (u_dut.u_ram.mem[w] !== saved_words[w]) fail($sformatf("word %0d differs after the load", w));
    end
    found = 1'b0;
    foreach (err_seen[i]) begin
      if (err_seen[i].kind == FaultParity && err_seen[i].corrected) found = 1'b1;
      if (err_seen[i].uncorrectable) fail("an input beat upset gave an uncorrectable event");
    end
    if (!found) fail("an input beat upset gave no corrected parity event");
    err_seen.delete();
  endtask

  initial begin
    int unsigned enc_cycles;
    int unsigned dec_first;
    int unsigned dec_cycles;
    int unsigned alone_cycles;
    ctrl           = '0;
    ctrl.sched_base = mnc_addr_t'(SchedBase);
    load           = 1'b0;
    cmd_valid      = 1'b0;
    cmd            = '0;
    col_active     = '0;
    edge_ready     = 1'b0;
    stop           = 1'b1;
    enc_cmd_valid  = 1'b0;
    enc_cmd        = '0;
    enc_edge_ready = 1'b0;
    enc_stop       = 1'b0;
    mod_value      = '0;
    mod_zc         = 9'd2;

    // a falling edge rather than a low start, so a random start state is reset at once
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    read_image();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    check_mod();
    load_image();

    // encoder passes alone
    enc_pass(1'b0, 384, 1'b0, 100, enc_cycles);
    $display("encoder pass BG1 Zc 384 alone: %0d cycles", enc_cycles);
    enc_pass(1'b1, 208, 1'b1, 100, enc_cycles);
    $display("encoder pass BG2 Zc 208 alone: %0d cycles", enc_cycles);
    enc_pass(1'b0, 15, 1'b1, 40, enc_cycles);
    enc_pass(1'b1, 2, 1'b0, 70, enc_cycles);
    enc_pass(1'b0, 176, 1'b0, 10, enc_cycles);

    // decoder alone, then beside an encoder pass
    dec_stream(1'b0, 384, 1'b0, dec_first, alone_cycles);
    $display("decoder stream BG1 Zc 384 alone: first edge after %0d cycles, %0d edges in %0d cycles",
             dec_first, DecIterations * EdgesBg1, alone_cycles);
    if (dec_first > Bg1FirstEdge + 2) fail($sformatf("first decoder edge after %0d cycles", dec_first));
    fork
      dec_stream(1'b0, 384, 1'b0, dec_first, dec_cycles);
      begin
        repeat (5) @(posedge clk);
        enc_pass(1'b1, 384, 1'b1, 100, enc_cycles);
        $display("encoder pass BG2 Zc 384 beside a decode: %0d cycles", enc_cycles);
      end
    join
    $display("decoder stream BG1 Zc 384 beside an encoder pass: first edge after %0d cycles, %0d cycles",
             dec_first, dec_cycles);
    if (dec_cycles != alone_cycles) fail("the encoder pass slowed the decoder stream");

    fifo_upsets();
    upset_stream(1'b0);
    upset_stream(1'b1);
    upset_idle();
    upset_read_data();
    dec_stream(1'b1, 96, 1'b1, dec_first, dec_cycles);
    enc_pass(1'b1, 96, 1'b0, 100, enc_cycles);
    abort_enc();
    single_error_enc();
    double_error_enc();
    enc_pass(1'b0, 384, 1'b0, 100, enc_cycles);
    upset_repair(1'b0);
    upset_repair(1'b1);
    upset_tmr_copies();
    upset_held_edge();
    more_events();
    upset_loader();
    upset_input(1'b1);
    upset_input(1'b0);
    enc_pass(1'b0, 384, 1'b0, 100, enc_cycles);
    dec_stream(1'b1, 96, 1'b1, dec_first, dec_cycles);

    if (errors == 0) begin
      $display("PASS sched");
    end else begin
      $display("FAIL sched: %0d errors", errors);
    end
    $finish;
  end

endmodule
