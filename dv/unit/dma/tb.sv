module tb;
  import mnc_pkg::*;

  localparam mnc_cfg_t Cfg = MncCfgDefault;
  localparam longint unsigned RdBase = 64'h10_0000_0000;
  localparam longint unsigned WrBase = 64'h20_0000_0000;
  localparam longint unsigned ClientSpan = 64'h1_0000_0000;
  localparam longint unsigned StreamSpan = 64'h0001_0000;
  localparam longint unsigned WatchdogCycles = 3_000_000;

  typedef enum int {
    InjectNone,
    InjectSlvErrOnce,
    InjectSlvErrTwice,
    InjectDecErr
  } inject_e;

  class rd_stream;
    longint unsigned addr;
    int unsigned     len;
    bit              job;
    bit              expect_err;
    bit              may_abort;
    int unsigned     good_beats;
  endclass

  class wr_request;
    longint unsigned addr;
    int unsigned     len;
    bit              job;
    bit              expect_err;
    bit              may_abort;
    byte unsigned    data       [];
  endclass

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: dma test did not finish");
    end
  end

  mnc_axi_req_t                      axi_req;
  mnc_axi_resp_t                     axi_resp;
  mnc_axi_resp_t                     mem_resp;
  logic           [NumRdClients-1:0] rd_req_valid;
  logic           [NumRdClients-1:0] rd_req_ready;
  mnc_dma_req_t   [NumRdClients-1:0] rd_req;
  logic           [NumRdClients-1:0] rd_data_valid;
  logic           [NumRdClients-1:0] rd_data_ready;
  mnc_dma_rdata_t [NumRdClients-1:0] rd_data;
  logic           [NumWrClients-1:0] wr_req_valid;
  logic           [NumWrClients-1:0] wr_req_ready;
  mnc_dma_req_t   [NumWrClients-1:0] wr_req;
  logic           [NumWrClients-1:0] wr_data_valid;
  logic           [NumWrClients-1:0] wr_data_ready;
  mnc_dma_wdata_t [NumWrClients-1:0] wr_data;
  logic           [NumWrClients-1:0] wr_resp_valid;
  logic           [NumWrClients-1:0] wr_resp_ready;
  mnc_dma_wresp_t [NumWrClients-1:0] wr_resp;
  logic           [             1:0] abort_job;
  logic           [             1:0] idle_job;
  mnc_err_t                          err;

  mnc_dma #(
    .Cfg       (Cfg),
    .axi_req_t (mnc_axi_req_t),
    .axi_resp_t(mnc_axi_resp_t)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .axi_req_o      (axi_req),
    .axi_resp_i     (axi_resp),
    .rd_req_valid_i (rd_req_valid),
    .rd_req_ready_o (rd_req_ready),
    .rd_req_i       (rd_req),
    .rd_data_valid_o(rd_data_valid),
    .rd_data_ready_i(rd_data_ready),
    .rd_data_o      (rd_data),
    .wr_req_valid_i (wr_req_valid),
    .wr_req_ready_o (wr_req_ready),
    .wr_req_i       (wr_req),
    .wr_data_valid_i(wr_data_valid),
    .wr_data_ready_o(wr_data_ready),
    .wr_data_i      (wr_data),
    .wr_resp_valid_o(wr_resp_valid),
    .wr_resp_ready_i(wr_resp_ready),
    .wr_resp_o      (wr_resp),
    .abort_job_i    (abort_job),
    .idle_job_o     (idle_job),
    .err_o          (err)
  );

  // the model checks for quiet channels on the reset edge itself, so it sees
  // the reset a little after the design's asynchronous clear
  logic mem_rst_n;
  assign #1 mem_rst_n = rst_n;

  mnc_tb_axi_mem #(
    .IdWidth  (Cfg.AxiIdWidth),
    .AddrWidth(Cfg.AddrWidth),
    .MaxReads (8),
    .MaxWrites(4)
  ) u_mem (
    .clk_i     (clk),
    .rst_ni    (mem_rst_n),
    .axi_req_i (axi_req),
    .axi_resp_o(mem_resp)
  );

  // SLVERR from a given beat on, for one burst address, to model an error in mid-burst
  bit              partial_on = 1'b0;
  longint unsigned partial_addr = 0;
  int unsigned     partial_from         [ 2];
  int unsigned     partial_attempts = 0;
  longint unsigned id_addr              [16];
  int unsigned     id_beat              [16];

  always @(posedge clk) begin
    if (axi_req.ar_valid && axi_resp.ar_ready) begin
      id_addr[axi_req.ar.id] <= 64'(axi_req.ar.addr);
      id_beat[axi_req.ar.id] <= 0;
      if (partial_on && 64'(axi_req.ar.addr) == partial_addr)
        partial_attempts <= partial_attempts + 1;
    end
    if (axi_resp.r_valid && axi_req.r_ready) id_beat[axi_resp.r.id] <= id_beat[axi_resp.r.id] + 1;
  end

  always_comb begin
    axi_resp = mem_resp;
    if (partial_on && mem_resp.r_valid && id_addr[mem_resp.r.id] == partial_addr &&
        partial_attempts >= 1 && partial_attempts <= 2 &&
        id_beat[mem_resp.r.id] >= partial_from[partial_attempts-1]) begin
      axi_resp.r.resp = AxiRespSlvErr;
    end
  end

  // scoreboard state
  int unsigned                         errors = 0;
  int unsigned                         rd_streams_done = 0;
  int unsigned                         rd_streams_err = 0;
  int unsigned                         wr_requests_done = 0;
  int unsigned                         wr_requests_err = 0;
  int unsigned                         corrected_events = 0;
  int unsigned                         uncorrectable_events = 0;
  int unsigned                         upsets_rd = 0;
  int unsigned                         upsets_wr = 0;
  int unsigned                         rd_ready_percent         [NumRdClients];
  int unsigned                         wr_valid_percent         [NumWrClients];
  int unsigned                         inject_percent = 30;
  bit                                  upsets_on = 1'b0;
  int unsigned                         upset_gap = 1000;
  bit                                  rd_stuck_on = 1'b0;
  int unsigned                         rd_stuck_word = 0;
  int unsigned                         rd_stuck_bit = 0;
  bit                                  wr_stuck_on = 1'b0;
  int unsigned                         wr_stuck_word = 0;
  int unsigned                         wr_stuck_bits            [           $];
  rd_stream                            rd_expect                [NumRdClients] [$];
  wr_request                           wr_data_q                [NumWrClients] [$];
  wr_request                           wr_resp_q                [NumWrClients] [$];
  longint unsigned                     aborted_lo               [           $];
  longint unsigned                     aborted_hi               [           $];
  bit                                  abort_watch = 1'b0;
  bit                                  ar_exempt = 1'b0;
  bit                                  aw_exempt = 1'b0;
  logic            [Cfg.AddrWidth-1:0] ar_exempt_addr;
  logic            [Cfg.AddrWidth-1:0] aw_exempt_addr;
  int unsigned                         rd_beats_seen            [NumRdClients];
  int unsigned                         wr_beats_sent            [NumWrClients];

  function automatic void fail(string message);
    errors++;
    $error("%s at cycle %0d", message, cycle);
  endfunction

  // read rate against one beat a cycle, printed before any failure
  function automatic bit judge_read_rate(string label, real rate);
    bit met;
    met = rate >= 1.0;
    if (rate <= 0.0) begin
      $display("read rate %s at latency 100: not measured, target 1.000 beats a cycle, MISSED",
               label);
    end else begin
      $display("read rate %s at latency 100: %0.3f beats a cycle, target 1.000, %s", label, rate,
               met ? "met" : "MISSED");
    end
    return met;
  endfunction

  function automatic bit in_aborted(longint unsigned addr);
    foreach (aborted_lo[i]) begin
      if (addr + 255 >= aborted_lo[i] && addr <= aborted_hi[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // no burst of an aborted job starts after the abort, except one already on the channel
  always @(posedge clk) begin
    if (rst_n && abort_watch) begin
      if (axi_req.ar_valid && axi_resp.ar_ready) begin
        if (ar_exempt && axi_req.ar.addr == ar_exempt_addr) begin
          ar_exempt <= 1'b0;
        end else if (in_aborted(64'(axi_req.ar.addr))) begin
          fail($sformatf("read burst at 0x%0h of the aborted job issued", axi_req.ar.addr));
        end
      end
      if (axi_req.aw_valid && axi_resp.aw_ready) begin
        if (aw_exempt && axi_req.aw.addr == aw_exempt_addr) begin
          aw_exempt <= 1'b0;
        end else if (in_aborted(64'(axi_req.aw.addr))) begin
          fail($sformatf("write burst at 0x%0h of the aborted job issued", axi_req.aw.addr));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && err.valid) begin
      if (err.corrected) corrected_events++;
      if (err.uncorrectable) uncorrectable_events++;
    end
  end

  // first beat of the burst that holds a stream byte, relative to the stream's first beat
  function automatic int unsigned burst_start_beat(longint unsigned addr,
                                                   longint unsigned byte_addr);
    longint unsigned first_beat;
    longint unsigned err_beat;
    longint unsigned start;
    first_beat = addr >> 4;
    err_beat   = byte_addr >> 4;
    start      = (err_beat >> 4) << 4;
    if (start < first_beat) start = first_beat;
    return int'(start - first_beat);
  endfunction

  function automatic inject_e pick_injection();
    int unsigned roll;
    roll = $urandom_range(99, 0);
    if (roll >= inject_percent) return InjectNone;
    case ($urandom_range(
        2, 0
    ))
      0: return InjectSlvErrOnce;
      1: return InjectSlvErrTwice;
      default: return InjectDecErr;
    endcase
  endfunction

  function automatic int unsigned pick_length(int unsigned limit);
    case ($urandom_range(
        9, 0
    ))
      0, 1:    return $urandom_range(16, 1);
      2, 3, 4: return $urandom_range(300, 1);
      5, 6, 7: return $urandom_range(3000, 17);
      default: return $urandom_range(limit, 1000);
    endcase
  endfunction

  // read stream with its expected outcome
  function automatic rd_stream plan_read(int unsigned client, int unsigned index, bit job,
                                         int unsigned limit, bit allow_errors);
    rd_stream        stream;
    inject_e         kind;
    longint unsigned err_addr;
    int unsigned     offset;
    stream = new();
    stream.addr = RdBase + ClientSpan * client + StreamSpan * index + 64'($urandom_range(8191, 0));
    stream.len = pick_length(limit);
    stream.job = job;
    stream.expect_err = 1'b0;
    stream.may_abort = 1'b0;
    stream.good_beats = (stream.len + 15) / 16;
    kind = allow_errors ? pick_injection() : InjectNone;
    if (kind != InjectNone) begin
      err_addr = stream.addr + 64'($urandom_range(stream.len - 1, 0));
      offset   = int'(stream.addr & 15);
      u_mem.inject_error(err_addr & ~64'hf, (err_addr & ~64'hf) + 15,
                         kind == InjectSlvErrTwice ? 2 : 1, 1'b1, 1'b0,
                         kind == InjectDecErr ? AxiRespDecErr : AxiRespSlvErr);
      if (kind != InjectSlvErrOnce) begin
        int unsigned start;
        start             = burst_start_beat(stream.addr, err_addr);
        stream.expect_err = 1'b1;
        stream.good_beats = (offset == 0) ? start : (start == 0 ? 0 : start - 1);
      end
    end
    return stream;
  endfunction

  function automatic wr_request plan_write(int unsigned client, int unsigned index, bit job,
                                           int unsigned limit, bit allow_errors);
    wr_request       request;
    inject_e         kind;
    longint unsigned err_addr;
    request = new();
    request.addr = WrBase + ClientSpan * client + StreamSpan * index +
        64'($urandom_range(511, 0)) * 16;
    request.len = pick_length(limit);
    request.job = job;
    request.expect_err = 1'b0;
    request.may_abort = 1'b0;
    request.data = new[request.len];
    foreach (request.data[i]) request.data[i] = byte'($urandom);
    kind = allow_errors ? pick_injection() : InjectNone;
    if (kind != InjectNone) begin
      err_addr = request.addr + 64'($urandom_range(request.len - 1, 0));
      u_mem.inject_error(err_addr & ~64'hf, (err_addr & ~64'hf) + 15,
                         kind == InjectSlvErrTwice ? 2 : 1, 1'b0, 1'b1,
                         kind == InjectDecErr ? AxiRespDecErr : AxiRespSlvErr);
      request.expect_err = kind != InjectSlvErrOnce;
    end
    return request;
  endfunction

  // read client: requests in order, data checked byte for byte
  task automatic rd_issue(int unsigned client, rd_stream streams[$], bit now = 1'b0);
    foreach (streams[i]) begin
      if (!(now && i == 0)) begin
        repeat ($urandom_range(3, 0) == 0 ? $urandom_range(40, 0) : 0) @(negedge clk);
        @(negedge clk);
      end
      rd_req_valid[client] = 1'b1;
      rd_req[client].addr  = AddrWidthMax'(streams[i].addr);
      rd_req[client].len   = LenWidth'(streams[i].len);
      rd_req[client].job   = streams[i].job;
      rd_expect[client].push_back(streams[i]);
      #1;
      while (!rd_req_ready[client]) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      rd_req_valid[client] = 1'b0;
    end
  endtask

  task automatic rd_check(int unsigned client, int unsigned count);
    for (int unsigned s = 0; s < count; s++) begin
      rd_stream    stream;
      int unsigned beat;
      bit          done;
      while (rd_expect[client].size() == 0) @(negedge clk);
      stream = rd_expect[client].pop_front();
      beat   = 0;
      done   = 1'b0;
      while (!done) begin
        @(negedge clk);
        rd_data_ready[client] = $urandom_range(99, 0) < rd_ready_percent[client];
        #1;
        if (rd_data_valid[client] && rd_data_ready[client]) begin
          mnc_dma_rdata_t data;
          data = rd_data[client];
          rd_beats_seen[client]++;
          if (data.err) begin
            if (!stream.expect_err && !stream.may_abort) begin
              fail($sformatf(
                   "read client %0d stream at 0x%0h len %0d ended with err after %0d beats",
                   client,
                   stream.addr,
                   stream.len,
                   beat
                   ));
            end else if (stream.expect_err && !stream.may_abort && beat != stream.good_beats) begin
              fail($sformatf(
                   "read client %0d stream at 0x%0h len %0d: err after %0d beats, expected %0d",
                   client,
                   stream.addr,
                   stream.len,
                   beat,
                   stream.good_beats
                   ));
            end
            if (!data.last) fail("read err beat without last");
            rd_streams_err++;
            done = 1'b1;
          end else begin
            for (int lane = 0; lane < 16; lane++) begin
              int unsigned  index;
              byte unsigned expected;
              index = beat * 16 + lane;
              if (index < stream.len) begin
                expected = u_mem.read_byte(stream.addr + 64'(index));
                if (data.data[lane*8+:8] != expected) begin
                  fail($sformatf(
                       "read client %0d stream at 0x%0h len %0d byte %0d: got %02h expected %02h",
                       client,
                       stream.addr,
                       stream.len,
                       index,
                       data.data[lane*8+:8],
                       expected
                       ));
                  break;
                end
              end
            end
            beat++;
            if (data.last != (beat * 16 >= stream.len)) begin
              fail($sformatf(
                   "read client %0d stream at 0x%0h len %0d: last %0b on beat %0d",
                   client,
                   stream.addr,
                   stream.len,
                   data.last,
                   beat - 1
                   ));
              done = 1'b1;
            end else if (data.last) begin
              if (stream.expect_err && !stream.may_abort) begin
                fail($sformatf(
                     "read client %0d stream at 0x%0h len %0d completed, expected err",
                     client,
                     stream.addr,
                     stream.len
                     ));
              end
              done = 1'b1;
            end
          end
        end
      end
      rd_streams_done++;
    end
    @(negedge clk);
    rd_data_ready[client] = 1'b0;
  endtask

  // write client: requests, data in request order, responses checked
  task automatic wr_issue(int unsigned client, wr_request requests[$], bit now = 1'b0);
    foreach (requests[i]) begin
      if (!(now && i == 0)) begin
        repeat ($urandom_range(3, 0) == 0 ? $urandom_range(40, 0) : 0) @(negedge clk);
        @(negedge clk);
      end
      wr_req_valid[client] = 1'b1;
      wr_req[client].addr  = AddrWidthMax'(requests[i].addr);
      wr_req[client].len   = LenWidth'(requests[i].len);
      wr_req[client].job   = requests[i].job;
      wr_data_q[client].push_back(requests[i]);
      wr_resp_q[client].push_back(requests[i]);
      #1;
      while (!wr_req_ready[client]) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      wr_req_valid[client] = 1'b0;
    end
  endtask

  task automatic wr_send(int unsigned client, int unsigned count);
    for (int unsigned r = 0; r < count; r++) begin
      wr_request   request;
      int unsigned beats;
      while (wr_data_q[client].size() == 0) @(negedge clk);
      request = wr_data_q[client].pop_front();
      beats   = (request.len + 15) / 16;
      for (int unsigned beat = 0; beat < beats; beat++) begin
        @(negedge clk);
        while ($urandom_range(
            99, 0
        ) >= wr_valid_percent[client]) begin
          wr_data_valid[client] = 1'b0;
          @(negedge clk);
        end
        wr_data_valid[client] = 1'b1;
        for (int lane = 0; lane < 16; lane++) begin
          int unsigned index;
          index = beat * 16 + lane;
          wr_data[client].data[lane*8+:8] = index < request.len ? request.data[index] :
                                                                  byte'($urandom);
        end
        wr_data[client].last = beat == beats - 1;
        #1;
        while (!wr_data_ready[client]) begin
          @(negedge clk);
          #1;
        end
        wr_beats_sent[client]++;
      end
      @(negedge clk);
      wr_data_valid[client] = 1'b0;
    end
  endtask

  task automatic wr_collect(int unsigned client, int unsigned count);
    for (int unsigned r = 0; r < count; r++) begin
      wr_request request;
      while (wr_resp_q[client].size() == 0) @(negedge clk);
      request = wr_resp_q[client].pop_front();
      forever begin
        @(negedge clk);
        wr_resp_ready[client] = $urandom_range(3, 0) != 0;
        #1;
        if (wr_resp_valid[client] && wr_resp_ready[client]) break;
      end
      if (wr_resp[client].job != request.job) fail("write response job mismatch");
      if (wr_resp[client].err) begin
        wr_requests_err++;
        if (!request.expect_err && !request.may_abort) begin
          fail($sformatf(
               "write client %0d request at 0x%0h len %0d: unexpected err",
               client,
               request.addr,
               request.len
               ));
        end
      end else begin
        if (request.expect_err && !request.may_abort) begin
          fail($sformatf(
               "write client %0d request at 0x%0h len %0d: expected err",
               client,
               request.addr,
               request.len
               ));
        end
        for (int unsigned i = 0; i < request.len; i++) begin
          if (u_mem.read_byte(request.addr + 64'(i)) != request.data[i]) begin
            fail($sformatf(
                 "write client %0d request at 0x%0h len %0d byte %0d wrong",
                 client,
                 request.addr,
                 request.len,
                 i
                 ));
            break;
          end
        end
        for (int unsigned i = request.len; i % 16 != 0; i++) begin
          if (u_mem.written.exists(request.addr + 64'(i))) begin
            fail($sformatf(
                 "write client %0d request at 0x%0h len %0d: byte %0d past the end written",
                 client,
                 request.addr,
                 request.len,
                 i
                 ));
            break;
          end
        end
      end
      wr_requests_done++;
    end
    @(negedge clk);
    wr_resp_ready[client] = 1'b0;
  endtask

  // single-bit upsets in the two buffers; a word is hit again only in
  // another byte lane, so parity always sees the change
  task automatic upsets();
    int unsigned rd_flips;
    int unsigned wr_word;
    rd_flips = 0;
    wr_word  = 0;
    forever begin
      repeat ($urandom_range(upset_gap * 3, upset_gap)) @(negedge clk);
      if (!upsets_on) continue;
      if ($urandom_range(7, 0) == 0) begin
        // the buffer read register, which only matters while its word is checked
        logic [AxiDataWidth+15:0] word_value;
        word_value = u_dut.u_rd.u_deliver.mem_word_q;
        word_value[$urandom_range(AxiDataWidth + 15, 0)] ^= 1'b1;
        force u_dut.u_rd.u_deliver.mem_word_q = word_value;
        release u_dut.u_rd.u_deliver.mem_word_q;
        upsets_rd++;
      end else if ($urandom_range(1, 0) == 0) begin
        int unsigned word;
        int unsigned lane;
        word = (rd_flips * 37) % 128;
        lane = (rd_flips / 128) % 16;
        u_dut.u_rd.u_buffer.flip_bit(word, $urandom_range(8, 0
                                     ) == 8 ? 128 + lane : lane * 8 + $urandom_range(7, 0));
        rd_flips++;
        upsets_rd++;
      end else begin
        u_dut.u_wr.u_buffer.flip_bit(wr_word, $urandom_range(136, 0));
        wr_word = (wr_word + 37) % 96;
        upsets_wr++;
      end
    end
  endtask

  // single upsets in one copy of the triplicated control state, one class after another
  bit          state_upsets_on = 1'b0;
  int unsigned state_flips = 0;
  logic [4095:0] state_value;

`define DMA_TB_COPY(path) \
  begin \
    state_value = 4096'(path.value_q); \
    state_value[$urandom_range($bits(path.value_q) - 1, 0)] ^= 1'b1; \
    force path.value_q = type(path.value_q)'(state_value); \
    release path.value_q; \
  end

`define DMA_TB_TMR(path) \
  case ($urandom_range(2, 0)) \
    0: `DMA_TB_COPY(path.u_copy0) \
    1: `DMA_TB_COPY(path.u_copy1) \
    default: `DMA_TB_COPY(path.u_copy2) \
  endcase

  localparam int unsigned StateClasses = 39;

  task automatic state_flip(input int unsigned index);
    case (index)
      0: `DMA_TB_TMR(u_dut.u_rd.u_slots)
      1: `DMA_TB_TMR(u_dut.u_rd.u_channel)
      2: `DMA_TB_TMR(u_dut.u_rd.u_streams)
      3: `DMA_TB_TMR(u_dut.u_rd.u_new.u_ptr)
      4: `DMA_TB_TMR(u_dut.u_rd.u_new.g_tmr_data.u_storage)
      5: `DMA_TB_TMR(u_dut.u_rd.g_split[0].u_split.u_state)
      6: `DMA_TB_TMR(u_dut.u_rd.g_split[1].u_split.u_state)
      7: `DMA_TB_TMR(u_dut.u_rd.g_split[2].u_split.u_queue.u_ptr)
      8: `DMA_TB_TMR(u_dut.u_rd.g_split[3].u_split.u_queue.g_tmr_data.u_storage)
      9: `DMA_TB_TMR(u_dut.u_rd.u_deliver.u_clients)
      10: `DMA_TB_TMR(u_dut.u_rd.u_deliver.u_queue)
      11: `DMA_TB_TMR(u_dut.u_rd.u_deliver.u_check)
      12: `DMA_TB_TMR(u_dut.u_rd.u_deliver.g_out[0].u_out.u_ptr)
      13: `DMA_TB_TMR(u_dut.u_rd.u_deliver.g_out[1].u_out.u_ptr)
      14: `DMA_TB_TMR(u_dut.u_rd.u_deliver.g_out[2].u_out.u_ptr)
      15: `DMA_TB_TMR(u_dut.u_rd.u_deliver.g_out[3].u_out.u_ptr)
      16: `DMA_TB_TMR(u_dut.u_wr.u_requests)
      17: `DMA_TB_TMR(u_dut.u_wr.u_clients)
      18: `DMA_TB_TMR(u_dut.u_wr.u_slots)
      19: `DMA_TB_TMR(u_dut.u_wr.u_channel)
      20: `DMA_TB_TMR(u_dut.u_wr.u_full.u_ptr)
      21: `DMA_TB_TMR(u_dut.u_wr.u_full.g_tmr_data.u_storage)
      22: `DMA_TB_TMR(u_dut.u_wr.u_wq.u_ptr)
      23: `DMA_TB_TMR(u_dut.u_wr.u_wq.g_tmr_data.u_storage)
      24: `DMA_TB_TMR(u_dut.u_wr.u_wout.u_ptr)
      25: `DMA_TB_TMR(u_dut.u_rd_err.u_ptr)
      26: `DMA_TB_TMR(u_dut.u_rd_err.g_tmr_data.u_storage)
      27: `DMA_TB_TMR(u_dut.u_wr_err.u_ptr)
      28: `DMA_TB_TMR(u_dut.u_wr_err.g_tmr_data.u_storage)
      29: `DMA_TB_TMR(u_dut.u_rd.u_deliver.u_verify)
      30: `DMA_TB_TMR(u_dut.u_rd.u_alloc_arb.u_last)
      31: `DMA_TB_TMR(u_dut.u_rd.u_deliver.u_arb.u_last)
      32: `DMA_TB_TMR(u_dut.u_wr.u_alloc_arb.u_last)
      33: `DMA_TB_TMR(u_dut.u_wr.u_fill_arb.u_last)
      34: `DMA_TB_TMR(u_dut.u_err_arb.u_last)
      35: `DMA_TB_TMR(u_dut.u_rd.u_pend)
      36: `DMA_TB_TMR(u_dut.u_live)
      37: `DMA_TB_TMR(u_dut.u_rd.u_deliver.u_late)
      default: `DMA_TB_TMR(u_dut.u_rd.g_split[0].u_split.u_queue.g_tmr_data.u_storage)
    endcase
  endtask

`undef DMA_TB_COPY
`undef DMA_TB_TMR

  initial begin
    forever begin
      repeat ($urandom_range(60, 20)) @(negedge clk);
      if (!state_upsets_on) continue;
      state_flip(state_flips % StateClasses);
      state_flips++;
    end
  end

  // single upsets in the client output queues and the realign residue, which carry check bits
  bit          queue_upsets_on = 1'b0;
  int unsigned queue_flips = 0;

`define DMA_TB_FLIP(path) \
  begin \
    state_value = 4096'(path); \
    state_value[$urandom_range($bits(path) - 1, 0)] ^= 1'b1; \
    force path = type(path)'(state_value); \
    release path; \
  end

`define DMA_TB_CLIENT(c) \
  case ($urandom_range(3, 0)) \
    0: `DMA_TB_FLIP(u_dut.u_rd.u_deliver.g_out[c].u_out.g_plain_data.storage_q) \
    1: `DMA_TB_FLIP(u_dut.u_rd.u_deliver.residue_q[c]) \
    2: `DMA_TB_FLIP(u_dut.u_rd.u_deliver.residue_par_q[c]) \
    default: `DMA_TB_FLIP(u_dut.u_rd.u_deliver.residue_check_q[c]) \
  endcase

  task automatic queue_flip(input int unsigned client);
    case (client)
      0: `DMA_TB_CLIENT(0)
      1: `DMA_TB_CLIENT(1)
      2: `DMA_TB_CLIENT(2)
      default: `DMA_TB_CLIENT(3)
    endcase
  endtask

`undef DMA_TB_FLIP
`undef DMA_TB_CLIENT

  // The head entry is left alone, because a change of the W payload during a stall
  // is itself a protocol error that the memory model reports.
  task automatic wout_flip();
    int unsigned depth;
    int unsigned entry_bits;
    int unsigned entry;
    depth      = mnc_dma_pkg::WrOutDepth;
    entry_bits = $bits(u_dut.u_wr.u_wout.g_plain_data.storage_q) / depth;
    entry      = (int'(u_dut.u_wr.u_wout.pointers.rd_ptr) + $urandom_range(depth - 1, 1)) % depth;
    state_value = 4096'(u_dut.u_wr.u_wout.g_plain_data.storage_q);
    state_value[entry * entry_bits + $urandom_range(entry_bits - 1, 0)] ^= 1'b1;
    force u_dut.u_wr.u_wout.g_plain_data.storage_q =
        type(u_dut.u_wr.u_wout.g_plain_data.storage_q)'(state_value);
    release u_dut.u_wr.u_wout.g_plain_data.storage_q;
  endtask

  // A queue is hit again only after it has taken every entry anew, so no word holds
  // two upsets.
  bit queue_armed[NumRdClients] = '{default: 1'b1};
  bit wout_armed = 1'b1;
  int unsigned wout_flips = 0;

  // A spoilt burst is sent once more, so the W queue is hit again only after the resend
  // of its burst has surely ended.
  task automatic wout_rearm();
    int unsigned pushes;
    pushes = 0;
    repeat (600) begin
      @(posedge clk);
      if (u_dut.u_wr.u_wout.push === 1'b1) pushes++;
    end
    while (pushes <= 4 * mnc_dma_pkg::WrOutDepth) begin
      @(posedge clk);
      if (u_dut.u_wr.u_wout.push === 1'b1) pushes++;
    end
    wout_armed = 1'b1;
  endtask

  task automatic queue_rearm(input int unsigned client);
    int unsigned pushes;
    pushes = 0;
    while (pushes <= mnc_dma_pkg::RdOutDepth) begin
      @(posedge clk);
      if (u_dut.u_rd.u_deliver.out_push[client] === 1'b1) pushes++;
    end
    queue_armed[client] = 1'b1;
  endtask

  initial begin
    forever begin
      int unsigned client;
      repeat ($urandom_range(12, 4)) @(negedge clk);
      if (!queue_upsets_on) continue;
      if ($urandom_range(3, 0) == 0) begin
        if (!wout_armed) continue;
        wout_flip();
        wout_flips++;
        wout_armed = 1'b0;
        fork
          wout_rearm();
        join_none
        continue;
      end
      client = $urandom_range(NumRdClients - 1, 0);
      if (!queue_armed[client]) continue;
      queue_flip(client);
      queue_flips++;
      queue_armed[client] = 1'b0;
      fork
        queue_rearm(client);
      join_none
    end
  end

  // stuck bits: the word is upset again after every write into it
  always @(posedge clk) begin
    if (rd_stuck_on && u_dut.u_rd.u_buffer.wr_en_i &&
        int'(u_dut.u_rd.u_buffer.wr_addr_i) == rd_stuck_word) begin
      #1;
      u_dut.u_rd.u_buffer.flip_bit(rd_stuck_word, rd_stuck_bit);
    end
  end

  always @(posedge clk) begin
    if (wr_stuck_on && u_dut.u_wr.u_buffer.wr_en_i &&
        int'(u_dut.u_wr.u_buffer.wr_addr_i) == wr_stuck_word) begin
      #1;
      foreach (wr_stuck_bits[i]) u_dut.u_wr.u_buffer.flip_bit(wr_stuck_word, wr_stuck_bits[i]);
    end
  end

  // a stuck bit in one beat of a read burst: three re-issues, then the stream ends with err
  // One copy of each arbiter pointer, of the pending event counts and of the first-cycle
  // ready is flipped on a quiet unit. The vote must hide it and the copy must be reloaded at
  // the next edge.
`define DMA_TB_ARB_FLIP(path) \
  begin \
    logic [1:0] held; \
    held = 2'(path.q_o); \
    force path.u_copy2.value_q = ~path.u_copy2.value_q; \
    release path.u_copy2.value_q; \
    #1; \
    if (2'(path.q_o) != held) fail($sformatf("%m: one flipped copy changed an arbiter pointer")); \
    @(posedge clk); \
    #1; \
    if (path.mismatch_o) fail($sformatf("%m: an arbiter pointer copy was not reloaded")); \
  end

  task automatic run_control_directed();
    int unsigned corrected_before;
    int unsigned uncorrectable_before;

    // first cycle after a reset
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    force u_dut.u_live.u_copy1.value_q = 1'b1;
    release u_dut.u_live.u_copy1.value_q;
    #1;
    if (rd_req_ready != '0 || wr_req_ready != '0) begin
      fail("request ready in the first cycle after reset with one flipped copy");
    end
    repeat (8) @(negedge clk);

    // arbiter pointers
    `DMA_TB_ARB_FLIP(u_dut.u_rd.u_alloc_arb.u_last)
    `DMA_TB_ARB_FLIP(u_dut.u_rd.u_deliver.u_arb.u_last)
    `DMA_TB_ARB_FLIP(u_dut.u_wr.u_alloc_arb.u_last)
    `DMA_TB_ARB_FLIP(u_dut.u_wr.u_fill_arb.u_last)
    `DMA_TB_ARB_FLIP(u_dut.u_err_arb.u_last)

    // a pending uncorrectable count of job 0 and a pending corrected count of job 1
    corrected_before     = corrected_events;
    uncorrectable_before = uncorrectable_events;
    @(negedge clk);
    force u_dut.u_rd.u_pend.u_copy0.value_q = u_dut.u_rd.u_pend.u_copy0.value_q ^ 8'b0001_0100;
    release u_dut.u_rd.u_pend.u_copy0.value_q;
    repeat (20) @(negedge clk);
    if (corrected_events != corrected_before || uncorrectable_events != uncorrectable_before) begin
      fail("an event from one flipped copy of the pending counts");
    end
  endtask

`undef DMA_TB_ARB_FLIP

  task automatic run_parity_directed();
    rd_stream    stream;
    rd_stream    plan                 [$];
    int unsigned corrected_before;
    int unsigned uncorrectable_before;
    corrected_before                = corrected_events;
    uncorrectable_before            = uncorrectable_events;
    rd_ready_percent[RdClientSched] = 100;
    stream                          = new();
    stream.addr                     = RdBase + ClientSpan * RdClientSched + 64'h0f00_0000;
    stream.len                      = 256;
    stream.job                      = 1'b0;
    stream.expect_err               = 1'b1;
    stream.may_abort                = 1'b0;
    stream.good_beats               = 5;
    plan.push_back(stream);
    rd_stuck_word = 5;
    rd_stuck_bit  = 13;
    rd_stuck_on   = 1'b1;
    fork
      rd_issue(RdClientSched, plan);
      rd_check(RdClientSched, 1);
    join
    rd_stuck_on = 1'b0;
    repeat (10) @(negedge clk);
    if (corrected_events - corrected_before != 3 ||
        uncorrectable_events - uncorrectable_before != 1) begin
      fail($sformatf(
           "parity: %0d corrected and %0d uncorrectable events, expected 3 and 1",
           corrected_events - corrected_before,
           uncorrectable_events - uncorrectable_before
           ));
    end

    // the same burst again without the fault
    stream            = new();
    stream.addr       = RdBase + ClientSpan * RdClientSched + 64'h0f00_0000;
    stream.len        = 256;
    stream.job        = 1'b0;
    stream.expect_err = 1'b0;
    stream.may_abort  = 1'b0;
    stream.good_beats = 16;
    plan.delete();
    plan.push_back(stream);
    fork
      rd_issue(RdClientSched, plan);
      rd_check(RdClientSched, 1);
    join
  endtask

  // SLVERR from beat 10 on, then from beat 3 on in the retry: ten good beats, then err
  task automatic run_partial_directed();
    rd_stream stream;
    rd_stream plan   [$];
    rd_ready_percent[RdClientTb] = 100;
    stream                       = new();
    stream.addr                  = RdBase + ClientSpan * RdClientTb + 64'h0f00_0000;
    stream.len                   = 512;
    stream.job                   = 1'b0;
    stream.expect_err            = 1'b1;
    stream.may_abort             = 1'b0;
    stream.good_beats            = 10;
    plan.push_back(stream);
    partial_addr     = stream.addr;
    partial_from[0]  = 10;
    partial_from[1]  = 3;
    partial_attempts = 0;
    partial_on       = 1'b1;
    fork
      rd_issue(RdClientTb, plan);
      rd_check(RdClientTb, 1);
    join
    repeat (300) @(negedge clk);
    partial_on = 1'b0;
    if (partial_attempts != 2)
      fail($sformatf("partial: %0d attempts, expected 2", partial_attempts));
  endtask

  // one stuck bit in a write buffer word is corrected, two make the request fail
  task automatic run_secded_directed();
    wr_request   request;
    wr_request   plan                 [$];
    int unsigned corrected_before;
    int unsigned uncorrectable_before;
    wr_valid_percent[WrClientTb] = 100;
    for (int double_bit = 0; double_bit < 2; double_bit++) begin
      corrected_before = corrected_events;
      uncorrectable_before = uncorrectable_events;
      request = new();
      request.addr = WrBase + ClientSpan * WrClientTb + 64'h0f00_0000 + 64'(double_bit) * 4096;
      request.len = 64;
      request.job = 1'b0;
      request.expect_err = double_bit != 0;
      request.may_abort = 1'b0;
      request.data = new[request.len];
      foreach (request.data[i]) request.data[i] = byte'($urandom);
      plan.delete();
      plan.push_back(request);
      wr_stuck_word = 1;
      wr_stuck_bits.delete();
      wr_stuck_bits.push_back(77);
      if (double_bit != 0) wr_stuck_bits.push_back(3);
      wr_stuck_on = 1'b1;
      fork
        wr_issue(WrClientTb, plan);
        wr_send(WrClientTb, 1);
        wr_collect(WrClientTb, 1);
      join
      wr_stuck_on = 1'b0;
      repeat (10) @(negedge clk);
      if (double_bit != 0) begin
        if (uncorrectable_events - uncorrectable_before != 1) begin
          fail($sformatf(
               "secded: %0d uncorrectable events for a double-bit word, expected 1",
               uncorrectable_events - uncorrectable_before
               ));
        end
        for (int unsigned i = 0; i < request.len; i++) begin
          bit landed;
          landed = u_mem.written.exists(request.addr + 64'(i));
          if (landed != (i / 16 != 1) || (landed && u_mem.read_byte(
                  request.addr + 64'(i)
              ) != request.data[i])) begin
            fail($sformatf("secded: byte %0d after a double-bit error, written %0b", i, landed));
            break;
          end
        end
      end else if (corrected_events - corrected_before != 1) begin
        fail($sformatf(
             "secded: %0d corrected events for a single-bit word, expected 1",
             corrected_events - corrected_before
             ));
      end
    end
  endtask

  initial begin
    upsets();
  end

  // one phase of traffic on every client
  task automatic run_traffic(int unsigned reads, int unsigned writes, int unsigned limit,
                             bit allow_errors, bit job_mix, int unsigned phase, bit now = 1'b0);
    rd_stream  rd_plan[NumRdClients][$];
    wr_request wr_plan[NumWrClients][$];
    for (int unsigned c = 0; c < NumRdClients; c++) begin
      rd_ready_percent[c] = c == 1 ? 30 : $urandom_range(100, 60);
      for (int unsigned i = 0; i < reads; i++) begin
        rd_plan[c].push_back(
            plan_read(c, phase * 256 + i, job_mix ? 1'($urandom) : 1'b0, limit, allow_errors));
      end
    end
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      wr_valid_percent[c] = c == 2 ? 30 : $urandom_range(100, 60);
      for (int unsigned i = 0; i < writes; i++) begin
        wr_plan[c].push_back(
            plan_write(c, phase * 256 + i, job_mix ? 1'($urandom) : 1'b0, limit, allow_errors));
      end
    end
    for (int unsigned c = 0; c < NumRdClients; c++) begin
      fork
        automatic int unsigned client = c;
        rd_issue(client, rd_plan[client], now);
        rd_check(client, reads);
      join_none
    end
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      fork
        automatic int unsigned client = c;
        wr_issue(client, wr_plan[client], now);
        wr_send(client, writes);
        wr_collect(client, writes);
      join_none
    end
    wait fork;
  endtask

  // reset in mid-traffic, then requests from the first cycle after it
  task automatic run_reset(int unsigned phase);
    fork
      run_traffic(8, 6, 8000, 1'b0, 1'b1, phase);
    join_none
    repeat ($urandom_range(6000, 1500)) @(negedge clk);
    disable fork;
    rst_n         = 1'b0;
    rd_req_valid  = '0;
    rd_data_ready = '0;
    wr_req_valid  = '0;
    wr_data_valid = '0;
    wr_resp_ready = '0;
    for (int c = 0; c < NumRdClients; c++) rd_expect[c].delete();
    for (int c = 0; c < NumWrClients; c++) begin
      wr_data_q[c].delete();
      wr_resp_q[c].delete();
    end
    repeat (3) @(negedge clk);
    #1;
    if (rd_req_ready != '0 || wr_req_ready != '0) fail("request ready in reset");
    @(negedge clk);
    rst_n = 1'b1;
    run_traffic(6, 4, 8000, 1'b0, 1'b1, phase + 1, 1'b1);
  endtask

  // abort job 1 while both jobs run, then check job 0 and the idle flags
  task automatic run_abort(int unsigned phase);
    rd_stream    rd_plan[NumRdClients][$];
    wr_request   wr_plan[NumWrClients][$];
    int unsigned reads;
    int unsigned writes;
    reads  = 12;
    writes = 8;
    for (int unsigned c = 0; c < NumRdClients; c++) begin
      rd_ready_percent[c] = $urandom_range(100, 50);
      for (int unsigned i = 0; i < reads; i++) begin
        rd_stream stream;
        stream           = plan_read(c, phase * 256 + i, 1'($urandom), 8000, 1'b0);
        stream.may_abort = stream.job;
        if (stream.job) begin
          aborted_lo.push_back(stream.addr);
          aborted_hi.push_back(stream.addr + 64'(stream.len) - 1);
        end
        rd_plan[c].push_back(stream);
      end
    end
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      wr_valid_percent[c] = $urandom_range(100, 50);
      for (int unsigned i = 0; i < writes; i++) begin
        wr_request request;
        request           = plan_write(c, phase * 256 + i, 1'($urandom), 8000, 1'b0);
        request.may_abort = request.job;
        if (request.job) begin
          aborted_lo.push_back(request.addr);
          aborted_hi.push_back(request.addr + 64'(request.len) - 1);
        end
        wr_plan[c].push_back(request);
      end
    end
    for (int unsigned c = 0; c < NumRdClients; c++) begin
      fork
        automatic int unsigned client = c;
        rd_issue(client, rd_plan[client]);
        rd_check(client, reads);
      join_none
    end
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      fork
        automatic int unsigned client = c;
        wr_issue(client, wr_plan[client]);
        wr_send(client, writes);
        wr_collect(client, writes);
      join_none
    end
    fork
      begin
        longint unsigned start;
        repeat ($urandom_range(3000, 500)) @(negedge clk);
        abort_job[1] = 1'b1;
        #1;
        ar_exempt      = axi_req.ar_valid;
        ar_exempt_addr = axi_req.ar.addr;
        aw_exempt      = axi_req.aw_valid;
        aw_exempt_addr = axi_req.aw.addr;
        abort_watch    = 1'b1;
        start          = cycle;
        while (!(idle_job[1] && rd_issue_idle())) begin
          @(negedge clk);
          if (cycle - start > 200000) begin
            fail("job 1 never became idle after abort");
            break;
          end
        end
        abort_watch  = 1'b0;
        abort_job[1] = 1'b0;
      end
    join_none
    wait fork;
    abort_job = '0;
  endtask

  function automatic bit rd_issue_idle();
    return rd_req_valid == '0 && wr_req_valid == '0;
  endfunction

  // sustained rates at a fixed latency of 100 cycles and no backpressure
  task automatic run_rate(output real rd_rate, output real wr_rate, output real mixed_rd_rate,
                          output real mixed_wr_rate);
    rd_stream        stream;
    wr_request       request;
    rd_stream        rd_plan [$];
    wr_request       wr_plan [$];
    longint unsigned start;
    longint unsigned stop;
    int unsigned     beats;

    u_mem.set_fixed_latency(100);
    u_mem.interleave = 1'b0;
    u_mem.set_backpressure(100, 100);
    rd_ready_percent[RdClientLlr]  = 100;
    wr_valid_percent[WrClientHarq] = 100;

    // read alone
    stream                         = new();
    stream.addr                    = RdBase + 64'h0800_0000;
    stream.len                     = 256 * 1024;
    stream.job                     = 1'b0;
    stream.expect_err              = 1'b0;
    stream.may_abort               = 1'b0;
    stream.good_beats              = stream.len / 16;
    rd_plan.push_back(stream);
    beats = rd_beats_seen[RdClientLlr];
    fork
      rd_issue(RdClientLlr, rd_plan);
      rd_check(RdClientLlr, 1);
      begin
        while (rd_beats_seen[RdClientLlr] == beats) @(negedge clk);
        start = cycle;
        while (rd_beats_seen[RdClientLlr] != beats + stream.len / 16) @(negedge clk);
        stop = cycle;
      end
    join
    rd_rate            = real'(stream.len / 16 - 1) / real'(stop - start);

    // write alone
    request            = new();
    request.addr       = WrBase + 64'h0800_0000;
    request.len        = 256 * 1024;
    request.job        = 1'b0;
    request.expect_err = 1'b0;
    request.may_abort  = 1'b0;
    request.data       = new[request.len];
    foreach (request.data[i]) request.data[i] = byte'($urandom);
    wr_plan.push_back(request);
    beats = wr_beats_sent[WrClientHarq];
    fork
      wr_issue(WrClientHarq, wr_plan);
      wr_send(WrClientHarq, 1);
      wr_collect(WrClientHarq, 1);
      begin
        while (wr_beats_sent[WrClientHarq] == beats) @(negedge clk);
        start = cycle;
        while (wr_beats_sent[WrClientHarq] != beats + request.len / 16) @(negedge clk);
        stop = cycle;
      end
    join
    wr_rate = real'(request.len / 16 - 1) / real'(stop - start);

    // both together
    rd_plan.delete();
    wr_plan.delete();
    stream.addr = RdBase + 64'h0900_0000;
    rd_plan.push_back(stream);
    request.addr = WrBase + 64'h0900_0000;
    wr_plan.push_back(request);
    fork
      rd_issue(RdClientLlr, rd_plan);
      rd_check(RdClientLlr, 1);
      wr_issue(WrClientHarq, wr_plan);
      wr_send(WrClientHarq, 1);
      wr_collect(WrClientHarq, 1);
      begin
        longint unsigned rd_start;
        longint unsigned wr_start;
        int unsigned     rd_first;
        int unsigned     wr_first;
        rd_first = rd_beats_seen[RdClientLlr];
        wr_first = wr_beats_sent[WrClientHarq];
        while (rd_beats_seen[RdClientLlr] == rd_first) @(negedge clk);
        rd_start = cycle;
        wr_start = cycle;
        // both rates over the same 8192-cycle window
        repeat (8192) @(negedge clk);
        mixed_rd_rate = real'(rd_beats_seen[RdClientLlr] - rd_first) / real'(cycle - rd_start);
        mixed_wr_rate = real'(wr_beats_sent[WrClientHarq] - wr_first) / real'(cycle - wr_start);
      end
    join

    u_mem.interleave = 1'b1;
    u_mem.set_latency(1, 128);
    u_mem.set_backpressure(70, 80);
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    real rd_rate;
    real wr_rate;
    real mixed_rd_rate;
    real mixed_wr_rate;
    bit  rate_target;

    // the rate tests judge the read rate against its target, the plain runs only guard it
    rate_target   = $test$plusargs("rate_target");
    rd_req_valid  = '0;
    rd_req        = '0;
    rd_data_ready = '0;
    wr_req_valid  = '0;
    wr_req        = '0;
    wr_data_valid = '0;
    wr_data       = '0;
    wr_resp_ready = '0;
    abort_job     = '0;
    for (int c = 0; c < NumRdClients; c++) rd_beats_seen[c] = 0;
    for (int c = 0; c < NumWrClients; c++) wr_beats_sent[c] = 0;
    reset_dut();

    // random traffic with errors and upsets
    upsets_on = 1'b1;
    run_traffic(48, 32, 20000, 1'b1, 1'b1, 0);
    if (u_mem.errors_pending() != 0) begin
      $display("note: %0d injected errors left unused", u_mem.errors_pending());
      u_mem.clear_errors();
    end
    $display("random: %0d read streams (%0d ended with err), %0d writes (%0d with err)",
             rd_streams_done, rd_streams_err, wr_requests_done, wr_requests_err);
    $display(
        "random: %0d read and %0d write buffer upsets, %0d corrected, %0d uncorrectable events",
        upsets_rd, upsets_wr, corrected_events, uncorrectable_events);
    if (uncorrectable_events != 0) fail("uncorrectable buffer event from single-bit upsets");
    upsets_on = 1'b0;

    // denser read upsets, no injected AXI errors
    upsets_on = 1'b1;
    upset_gap = 60;
    run_traffic(24, 0, 8000, 1'b0, 1'b0, 2);
    upsets_on = 1'b0;
    $display("upsets: %0d read buffer upsets in all, %0d corrected, %0d uncorrectable events",
             upsets_rd, corrected_events, uncorrectable_events);
    if (uncorrectable_events != 0) fail("uncorrectable buffer event from single-bit upsets");

    // single upsets in the triplicated control state change nothing that leaves the unit
    begin
      int unsigned corrected_before;
      int unsigned uncorrectable_before;
      corrected_before     = corrected_events;
      uncorrectable_before = uncorrectable_events;
      state_upsets_on      = 1'b1;
      run_traffic(24, 16, 8000, 1'b0, 1'b1, 3);
      state_upsets_on = 1'b0;
      $display("state: %0d upsets of the triplicated control state", state_flips);
      if (state_flips < 2 * StateClasses) fail($sformatf("only %0d state upsets", state_flips));
      if (corrected_events != corrected_before || uncorrectable_events != uncorrectable_before)
        fail("buffer events during the state upsets");
    end

    // directed upsets of the arbiter pointers, pending counts and first-cycle ready
    run_control_directed();
    $display("control: directed upsets of the arbiter pointers, pending counts and ready done");

    // single upsets in the output queues and the residue are corrected
    begin
      int unsigned corrected_before;
      int unsigned uncorrectable_before;
      corrected_before     = corrected_events;
      uncorrectable_before = uncorrectable_events;
      // a flipped queue word breaks the queue's own stability rule on purpose
      $assertoff(0, u_dut.u_rd.u_deliver.g_out[0].u_out);
      $assertoff(0, u_dut.u_rd.u_deliver.g_out[1].u_out);
      $assertoff(0, u_dut.u_rd.u_deliver.g_out[2].u_out);
      $assertoff(0, u_dut.u_rd.u_deliver.g_out[3].u_out);
      $assertoff(0, u_dut.u_wr.u_wout);
      queue_upsets_on = 1'b1;
      run_traffic(24, 16, 8000, 1'b0, 1'b0, 8);
      queue_upsets_on = 1'b0;
      repeat (4) @(negedge clk);
      $asserton(0, u_dut.u_rd.u_deliver.g_out[0].u_out);
      $asserton(0, u_dut.u_rd.u_deliver.g_out[1].u_out);
      $asserton(0, u_dut.u_rd.u_deliver.g_out[2].u_out);
      $asserton(0, u_dut.u_rd.u_deliver.g_out[3].u_out);
      $asserton(0, u_dut.u_wr.u_wout);
      $display("queues: %0d upsets of the read output queues and the realign residue, %0d of the W queue",
               queue_flips, wout_flips);
      if (queue_flips < 200) fail($sformatf("only %0d read queue upsets", queue_flips));
      if (wout_flips < 10) fail($sformatf("only %0d W queue upsets", wout_flips));
      $display("queues: %0d corrected events", corrected_events - corrected_before);
      if (corrected_events == corrected_before) fail("no corrected event from the queue upsets");
      if (uncorrectable_events != uncorrectable_before)
        fail("uncorrectable event during the queue upsets");
    end

    // stuck bits in both buffers
    run_parity_directed();
    run_secded_directed();
    run_partial_directed();
    $display("directed: parity retries and secded done");

    // abort of one job under traffic
    run_abort(1);
    repeat (200) @(negedge clk);
    if (idle_job != 2'b11) fail($sformatf("idle flags %b after the abort phase", idle_job));
    $display("abort: done, %0d read streams ended with err in all so far", rd_streams_err);

    // reset under traffic
    run_reset(4);
    repeat (200) @(negedge clk);
    if (idle_job != 2'b11) fail($sformatf("idle flags %b after the reset phase", idle_job));
    $display("reset: traffic after a reset in mid-traffic done");

    // rates
    run_rate(rd_rate, wr_rate, mixed_rd_rate, mixed_wr_rate);
    $display("rate at latency 100: read alone %0.3f beats/cycle, write alone %0.3f beats/cycle",
             rd_rate, wr_rate);
    $display("rate at latency 100: read %0.3f and write %0.3f beats/cycle together", mixed_rd_rate,
             mixed_wr_rate);
    // The target is one beat a cycle. Bursts that the memory returns out of order
    // hold their slots until the earlier ones are delivered, so the figure stays
    // just below it. A plain run fails only below 0.95, and the rate runs judge the target.
    if (rd_rate < 1.0) $warning("read rate %0.3f is below the target of one beat a cycle", rd_rate);
    if (rd_rate < 0.95) fail($sformatf("read rate %0.3f, far below one beat a cycle", rd_rate));
    if (wr_rate < 0.5) fail($sformatf("write rate %0.3f below 0.5 beats a cycle", wr_rate));
    if (rate_target) begin
      bit met;
      met = judge_read_rate("alone", rd_rate);
      met &= judge_read_rate("beside writes", mixed_rd_rate);
      if (!met) fail("read rate target of one beat a cycle missed or not measured");
    end

    repeat (200) @(negedge clk);
    if (idle_job != 2'b11) fail($sformatf("idle flags %b at the end", idle_job));
    if (!u_mem.idle()) fail("memory model still busy at the end");
    if (u_mem.protocol_errors != 0) fail("memory model saw protocol errors");
    if (errors != 0) $fatal(1, "dma test failed with %0d errors", errors);
    $display("PASS %s", rate_target ? "dma_rate" : "dma");
    $finish;
  end

endmodule
