module mnc_tb_axi_mem #(
    parameter int unsigned IdWidth = mnc_pkg::AxiIdWidthDefault,
    parameter int unsigned AddrWidth = mnc_pkg::AxiAddrWidthDefault,
    parameter int unsigned DataWidth = mnc_pkg::AxiDataWidth,
    parameter int unsigned MaxReads = 8,
    parameter int unsigned MaxWrites = 4,
    parameter int unsigned MaxBurstLen = 16,
    parameter type axi_req_t = mnc_pkg::mnc_axi_req_t,
    parameter type axi_resp_t = mnc_pkg::mnc_axi_resp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  axi_req_t  axi_req_i,
    output axi_resp_t axi_resp_o
);

  localparam int unsigned BeatBytes = DataWidth / 8;
  localparam int unsigned BeatSize = $clog2(BeatBytes);
  localparam longint unsigned BeatBytesWide = 64'(BeatBytes);
  localparam longint unsigned PageBytes = 4096;
  localparam logic [1:0] BurstIncr = 2'b01;

  typedef logic [IdWidth-1:0] id_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [DataWidth-1:0] data_t;
  typedef logic [BeatBytes-1:0] strb_t;

  typedef struct {
    id_t             id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned due;
    longint unsigned start;
    logic [1:0]      resp;
  } burst_t;

  typedef struct {
    longint unsigned addr;
    longint unsigned aw_cycle;
    longint unsigned b_cycle;
    logic [1:0]      resp;
  } write_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int unsigned     count;
    bit              on_read;
    bit              on_write;
    logic [1:0]      resp;
  } fault_t;

  // memory and its bookkeeping
  byte unsigned mem[longint unsigned];
  bit written[longint unsigned];

  // knobs
  int unsigned latency_min = 1;
  int unsigned latency_max = 128;
  int unsigned fixed_latency = 0;
  int unsigned ready_percent = 70;
  int unsigned valid_percent = 80;
  bit interleave = 1'b1;
  bit in_order = 1'b0;
  bit check_reset_idle = 1'b1;
  bit check_align = 1'b0;
  bit write_hold = 1'b0;
  int unsigned write_response_delay = 0;
  // write channel on its own: AW and W ready and B valid percentages (negative follows the
  // shared ones), and stalls of 1 to stall_max cycles started with stall_percent each cycle
  int aw_ready_percent = -1;
  int w_ready_percent = -1;
  int b_valid_percent = -1;
  int unsigned stall_percent = 0;
  int unsigned stall_max = 0;
  int unsigned aw_stall_left = 0;
  int unsigned w_stall_left = 0;
  int unsigned b_stall_left = 0;

  // statistics
  longint unsigned cycle = 0;
  int unsigned ar_count = 0;
  int unsigned aw_count = 0;
  int unsigned r_beats = 0;
  int unsigned w_beats = 0;
  int unsigned b_count = 0;
  int unsigned errors_injected = 0;
  int unsigned protocol_errors = 0;
  int unsigned reads_in_flight = 0;
  int unsigned writes_in_flight = 0;
  int unsigned peak_reads = 0;
  int unsigned peak_writes = 0;

  longint unsigned ar_log[$];
  longint unsigned ar_cycle_log[$];
  write_t write_log[$];
  fault_t faults[$];
  burst_t rd_q[$];
  burst_t aw_q[$];
  burst_t b_q[$];
  data_t w_data_q[$];
  strb_t w_strb_q[$];
  int unsigned w_burst_beats[$];
  int unsigned w_open_beats = 0;

  // channel outputs
  logic aw_ready_q;
  logic ar_ready_q;
  logic w_ready_q;
  logic r_valid_q;
  logic b_valid_q;
  id_t r_id_q;
  data_t r_data_q;
  logic [1:0] r_resp_q;
  logic r_last_q;
  id_t b_id_q;
  logic [1:0] b_resp_q;
  int r_pick_q;
  int b_pick_q;

  // previous cycle of the manager's channels
  logic [$bits(axi_req_i.ar)-1:0] ar_prev_q;
  logic [$bits(axi_req_i.aw)-1:0] aw_prev_q;
  logic [$bits(axi_req_i.w)-1:0] w_prev_q;
  logic aw_stall_q;
  logic ar_stall_q;
  logic w_stall_q;

  initial begin
    if ($bits(
            axi_req_i.ar.id
        ) != IdWidth || $bits(
            axi_req_i.ar.addr
        ) != AddrWidth || $bits(
            axi_req_i.w.data
        ) != DataWidth) begin
      $fatal(1, "axi_mem: struct widths do not match IdWidth, AddrWidth, DataWidth");
    end
    if ($test$plusargs("axi_fixed_latency")) begin
      void'($value$plusargs("axi_fixed_latency=%d", fixed_latency));
    end
  end

  always_comb begin
    axi_resp_o = '0;
    axi_resp_o.aw_ready = aw_ready_q;
    axi_resp_o.ar_ready = ar_ready_q;
    axi_resp_o.w_ready = w_ready_q;
    axi_resp_o.r_valid = r_valid_q;
    axi_resp_o.r.id = r_id_q;
    axi_resp_o.r.data = r_data_q;
    axi_resp_o.r.resp = r_resp_q;
    axi_resp_o.r.last = r_last_q;
    axi_resp_o.b_valid = b_valid_q;
    axi_resp_o.b.id = b_id_q;
    axi_resp_o.b.resp = b_resp_q;
  end

  // backdoor access
  function automatic void write_byte(longint unsigned addr, byte unsigned value);
    mem[addr] = value;
  endfunction

  function automatic byte unsigned read_byte(longint unsigned addr);
    if (mem.exists(addr)) begin
      return mem[addr];
    end
    return filler_byte(addr);
  endfunction

  function automatic void clear_memory();
    mem.delete();
    written.delete();
  endfunction

  function automatic void clear_written();
    written.delete();
  endfunction

  function automatic void set_latency(int unsigned minimum, int unsigned maximum);
    latency_min   = minimum;
    latency_max   = maximum;
    fixed_latency = 0;
  endfunction

  function automatic void set_fixed_latency(int unsigned latency);
    fixed_latency = latency;
  endfunction

  function automatic void set_backpressure(int unsigned ready_pct, int unsigned valid_pct);
    ready_percent = ready_pct;
    valid_percent = valid_pct;
  endfunction

  // AW and W ready held low, and extra cycles before every write response
  function automatic void set_write_hold(bit hold);
    write_hold = hold;
  endfunction

  function automatic void set_write_response_delay(int unsigned delay);
    write_response_delay = delay;
  endfunction

  function automatic void set_write_backpressure(int aw_ready_pct, int w_ready_pct,
                                                 int b_valid_pct);
    aw_ready_percent = aw_ready_pct;
    w_ready_percent  = w_ready_pct;
    b_valid_percent  = b_valid_pct;
  endfunction

  function automatic void set_write_stalls(int unsigned start_pct, int unsigned longest);
    stall_percent = start_pct;
    stall_max     = longest;
    aw_stall_left = 0;
    w_stall_left  = 0;
    b_stall_left  = 0;
  endfunction

  function automatic void inject_error(longint unsigned lo, longint unsigned hi, int unsigned count,
                                       bit on_read, bit on_write, logic [1:0] resp);
    fault_t fault;
    fault.lo = lo;
    fault.hi = hi;
    fault.count = count;
    fault.on_read = on_read;
    fault.on_write = on_write;
    fault.resp = resp;
    faults.push_back(fault);
  endfunction

  // read bursts issued so far that start in [lo, hi]
  function automatic int unsigned reads_in(longint unsigned lo, longint unsigned hi);
    int unsigned count = 0;
    foreach (ar_log[i]) if (ar_log[i] >= lo && ar_log[i] <= hi) count++;
    return count;
  endfunction

  // cycle of the first read burst that starts in [lo, hi], 0 when none
  function automatic longint unsigned first_read_in(longint unsigned lo, longint unsigned hi);
    foreach (ar_log[i]) if (ar_log[i] >= lo && ar_log[i] <= hi) return ar_cycle_log[i];
    return 0;
  endfunction

  // cycle of the last write response for a burst that starts in [lo, hi], 0 when none
  function automatic longint unsigned last_response_in(longint unsigned lo, longint unsigned hi);
    longint unsigned last = 0;
    foreach (write_log[i]) begin
      if (write_log[i].addr >= lo && write_log[i].addr <= hi && write_log[i].b_cycle > last)
        last = write_log[i].b_cycle;
    end
    return last;
  endfunction

  function automatic void clear_errors();
    faults.delete();
  endfunction

  function automatic int unsigned errors_pending();
    int unsigned total = 0;
    foreach (faults[i]) total += faults[i].count;
    return total;
  endfunction

  function automatic bit idle();
    return rd_q.size() == 0 && aw_q.size() == 0 && b_q.size() == 0 && w_data_q.size() == 0 &&
        !r_valid_q && !b_valid_q;
  endfunction

  // unwritten bytes read as a fixed hash of the address
  function automatic byte unsigned filler_byte(longint unsigned addr);
    return byte'((addr * 64'h9e37_79b9_7f4a_7c15) >> 56);
  endfunction

  function automatic bit percent(int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  // draws nothing while stalls are off, so the default random sequence is kept
  function automatic bit stall(ref int unsigned left);
    if (stall_percent == 0 || stall_max == 0) return 1'b0;
    if (left != 0) begin
      left--;
      return 1'b1;
    end
    if (!percent(stall_percent)) return 1'b0;
    left = $urandom_range(stall_max, 1) - 1;
    return 1'b1;
  endfunction

  function automatic longint unsigned pick_due();
    if (fixed_latency != 0) begin
      return cycle + 64'(fixed_latency);
    end
    return cycle + 64'($urandom_range(latency_max, latency_min));
  endfunction

  function automatic logic [1:0] take_error(longint unsigned addr, int unsigned len, bit is_read);
    longint unsigned last_byte;
    last_byte = addr + 64'(len + 1) * BeatBytesWide - 1;
    foreach (faults[i]) begin
      if (faults[i].count != 0 && (is_read ? faults[i].on_read : faults[i].on_write) &&
          addr <= faults[i].hi && last_byte >= faults[i].lo) begin
        faults[i].count--;
        errors_injected++;
        return faults[i].resp;
      end
    end
    return mnc_pkg::AxiRespOkay;
  endfunction

  function automatic void protocol_error(string message);
    protocol_errors++;
    $error("axi_mem: %s at cycle %0d", message, cycle);
  endfunction

  function automatic void check_address(string channel, logic [AddrWidth-1:0] addr, logic [7:0] len,
                                        logic [2:0] size, logic [1:0] burst);
    longint unsigned start;
    start = longint'(addr);
    if (burst != BurstIncr)
      protocol_error($sformatf("%s burst type %0d is not INCR", channel, burst));
    if (int'(len) + 1 > MaxBurstLen)
      protocol_error($sformatf("%s length %0d beats", channel, len + 1));
    if (size != BeatSize[2:0]) protocol_error($sformatf("%s size %0d", channel, size));
    if ((start % PageBytes) + (64'(len) + 1) * BeatBytesWide > PageBytes) begin
      protocol_error($sformatf("%s at 0x%0h, %0d beats, crosses 4 KB", channel, start, len + 1));
    end
    if (check_align && start % BeatBytesWide != 0) begin
      protocol_error($sformatf("%s address 0x%0h not aligned to the beat", channel, start));
    end
  endfunction

  function automatic longint unsigned beat_address(longint unsigned start, int unsigned beat);
    if (beat == 0) return start;
    return (start / BeatBytesWide) * BeatBytesWide + 64'(beat) * BeatBytesWide;
  endfunction

  function automatic data_t read_beat(longint unsigned start, int unsigned beat);
    data_t data;
    longint unsigned addr;
    longint unsigned base;
    addr = beat_address(start, beat);
    base = (addr / BeatBytesWide) * BeatBytesWide;
    for (int lane = 0; lane < BeatBytes; lane++) begin
      data[lane*8+:8] = read_byte(base + 64'(lane));
    end
    return data;
  endfunction

  function automatic void write_beat(longint unsigned start, int unsigned beat, data_t data,
                                     strb_t strb);
    longint unsigned addr;
    longint unsigned base;
    int unsigned first_lane;
    addr = beat_address(start, beat);
    base = (addr / BeatBytesWide) * BeatBytesWide;
    first_lane = int'(addr - base);
    for (int lane = 0; lane < BeatBytes; lane++) begin
      if (strb[lane] && lane >= first_lane) begin
        mem[base+64'(lane)] = data[lane*8+:8];
        written[base+64'(lane)] = 1'b1;
      end else if (strb[lane]) begin
        protocol_error($sformatf(
                       "write strobe on lane %0d below the start address 0x%0h", lane, addr));
      end
    end
  endfunction

  // oldest burst of each id is the only candidate, so one id stays in order
  function automatic int pick_read();
    int candidates[$];
    bit seen[id_t];
    foreach (rd_q[i]) begin
      if (!seen.exists(rd_q[i].id)) begin
        seen[rd_q[i].id] = 1'b1;
        if (rd_q[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    if (!interleave && r_pick_q >= 0 && r_pick_q < rd_q.size() && rd_q[r_pick_q].beat != 0) begin
      return r_pick_q;
    end
    if (in_order) return candidates[0];
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  function automatic int pick_write_response();
    int candidates[$];
    bit seen[id_t];
    foreach (b_q[i]) begin
      if (!seen.exists(b_q[i].id)) begin
        seen[b_q[i].id] = 1'b1;
        if (b_q[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    if (in_order) return candidates[0];
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  // join collected write data with its address in order
  function automatic void retire_writes();
    burst_t burst;
    while (aw_q.size() != 0 && w_burst_beats.size() != 0) begin
      int unsigned beats;
      burst = aw_q.pop_front();
      beats = w_burst_beats.pop_front();
      if (beats != burst.len + 1) begin
        protocol_error($sformatf(
                       "write id %0d at 0x%0h has %0d data beats for length %0d",
                       burst.id,
                       burst.addr,
                       beats,
                       burst.len + 1
                       ));
      end
      burst.resp = take_error(burst.addr, burst.len, 1'b0);
      for (int unsigned beat = 0; beat < beats; beat++) begin
        data_t data = w_data_q.pop_front();
        strb_t strb = w_strb_q.pop_front();
        // a middle beat is either whole or, for a beat the block could not send intact, empty
        if (beat != 0 && beat + 1 != beats && strb != '1 && strb != '0) begin
          protocol_error(
              $sformatf(
              "write at 0x%0h has strobes %h on beat %0d of %0d", burst.addr, strb, beat, beats));
        end
        if (burst.resp == mnc_pkg::AxiRespOkay) write_beat(burst.addr, beat, data, strb);
      end
      burst.due = pick_due() + 64'(write_response_delay);
      b_q.push_back(burst);
    end
  endfunction

  function automatic void reset_state();
    rd_q.delete();
    aw_q.delete();
    b_q.delete();
    w_data_q.delete();
    w_strb_q.delete();
    w_burst_beats.delete();
    w_open_beats = 0;
    reads_in_flight = 0;
    writes_in_flight = 0;
    ar_log.delete();
    ar_cycle_log.delete();
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // the manager is quiet in reset, checked on clock edges only
      if (check_reset_idle && clk_i === 1'b1 && (axi_req_i.ar_valid === 1'b1 || axi_req_i.aw_valid === 1'b1 ||
                               axi_req_i.w_valid === 1'b1)) begin
        protocol_error("valid asserted in reset");
      end
      reset_state();
      aw_ready_q <= 1'b0;
      ar_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
      r_valid_q  <= 1'b0;
      b_valid_q  <= 1'b0;
      r_id_q     <= '0;
      r_data_q   <= '0;
      r_resp_q   <= '0;
      r_last_q   <= 1'b0;
      b_id_q     <= '0;
      b_resp_q   <= '0;
      r_pick_q   <= -1;
      b_pick_q   <= -1;
      aw_stall_q <= 1'b0;
      ar_stall_q <= 1'b0;
      w_stall_q  <= 1'b0;
      ar_prev_q  <= '0;
      aw_prev_q  <= '0;
      w_prev_q   <= '0;
    end else begin
      int r_next;
      int b_next;
      burst_t burst;
      cycle++;
      r_next = r_pick_q;
      b_next = b_pick_q;

      // manager holds valid and payload until ready
      if (ar_stall_q && (!axi_req_i.ar_valid || axi_req_i.ar != ar_prev_q)) begin
        protocol_error("AR valid or payload changed before ready");
      end
      if (aw_stall_q && (!axi_req_i.aw_valid || axi_req_i.aw != aw_prev_q)) begin
        protocol_error("AW valid or payload changed before ready");
      end
      if (w_stall_q && (!axi_req_i.w_valid || axi_req_i.w != w_prev_q)) begin
        protocol_error("W valid or payload changed before ready");
      end

      // read address
      if (axi_req_i.ar_valid && ar_ready_q) begin
        check_address("AR", axi_req_i.ar.addr, axi_req_i.ar.len, axi_req_i.ar.size,
                      axi_req_i.ar.burst);
        if (reads_in_flight >= MaxReads) begin
          protocol_error($sformatf("read issued with %0d already outstanding", reads_in_flight));
        end
        burst.id   = axi_req_i.ar.id;
        burst.addr = longint'(axi_req_i.ar.addr);
        burst.len  = int'(axi_req_i.ar.len);
        burst.beat = 0;
        burst.due  = pick_due();
        burst.resp = take_error(burst.addr, burst.len, 1'b1);
        rd_q.push_back(burst);
        ar_log.push_back(burst.addr);
        ar_cycle_log.push_back(cycle);
        ar_count++;
        reads_in_flight++;
        if (reads_in_flight > peak_reads) peak_reads = reads_in_flight;
      end

      // write address
      if (axi_req_i.aw_valid && aw_ready_q) begin
        check_address("AW", axi_req_i.aw.addr, axi_req_i.aw.len, axi_req_i.aw.size,
                      axi_req_i.aw.burst);
        if (writes_in_flight >= MaxWrites) begin
          protocol_error($sformatf("write issued with %0d already outstanding", writes_in_flight));
        end
        burst.id   = axi_req_i.aw.id;
        burst.addr = longint'(axi_req_i.aw.addr);
        burst.len  = int'(axi_req_i.aw.len);
        burst.beat = 0;
        burst.due  = 0;
        burst.start = cycle;
        burst.resp = mnc_pkg::AxiRespOkay;
        aw_q.push_back(burst);
        aw_count++;
        writes_in_flight++;
        if (writes_in_flight > peak_writes) peak_writes = writes_in_flight;
      end

      // write data
      if (axi_req_i.w_valid && w_ready_q) begin
        w_data_q.push_back(axi_req_i.w.data);
        w_strb_q.push_back(axi_req_i.w.strb);
        w_beats++;
        w_open_beats++;
        if (w_open_beats > MaxBurstLen) begin
          protocol_error($sformatf("write data burst of %0d beats without WLAST", w_open_beats));
        end
        if (axi_req_i.w.last) begin
          w_burst_beats.push_back(w_open_beats);
          w_open_beats = 0;
        end
      end
      retire_writes();

      // read data beat taken
      if (r_valid_q && axi_req_i.r_ready) begin
        r_beats++;
        rd_q[r_pick_q].beat++;
        if (rd_q[r_pick_q].beat > rd_q[r_pick_q].len) begin
          rd_q.delete(r_pick_q);
          reads_in_flight--;
        end
        r_valid_q <= 1'b0;
        r_next = -1;
      end

      // write response taken
      if (b_valid_q && axi_req_i.b_ready) begin
        write_log.push_back('{b_q[b_pick_q].addr, b_q[b_pick_q].start, cycle, b_q[b_pick_q].resp});
        b_q.delete(b_pick_q);
        b_count++;
        writes_in_flight--;
        b_valid_q <= 1'b0;
        b_next = -1;
      end

      // next read beat, held while the manager stalls
      if (!(r_valid_q && !axi_req_i.r_ready)) begin
        int pick;
        pick = pick_read();
        if (pick >= 0 && percent(valid_percent)) begin
          r_valid_q <= 1'b1;
          r_id_q    <= rd_q[pick].id;
          r_data_q  <= read_beat(rd_q[pick].addr, rd_q[pick].beat);
          r_resp_q  <= rd_q[pick].resp;
          r_last_q  <= rd_q[pick].beat == rd_q[pick].len;
          r_next = pick;
        end else begin
          r_valid_q <= 1'b0;
          r_next = pick >= 0 && !interleave && rd_q[pick].beat != 0 ? pick : -1;
        end
      end

      // next write response
      if (!(b_valid_q && !axi_req_i.b_ready)) begin
        int pick;
        pick = pick_write_response();
        if (pick >= 0 && percent(b_valid_percent < 0 ? valid_percent : b_valid_percent) &&
            !stall(b_stall_left)) begin
          b_valid_q <= 1'b1;
          b_id_q    <= b_q[pick].id;
          b_resp_q  <= b_q[pick].resp;
          b_next = pick;
        end else begin
          b_valid_q <= 1'b0;
          b_next = -1;
        end
      end

      r_pick_q   <= r_next;
      b_pick_q   <= b_next;

      ar_stall_q <= axi_req_i.ar_valid && !ar_ready_q;
      aw_stall_q <= axi_req_i.aw_valid && !aw_ready_q;
      w_stall_q  <= axi_req_i.w_valid && !w_ready_q;
      ar_prev_q  <= axi_req_i.ar;
      aw_prev_q  <= axi_req_i.aw;
      w_prev_q   <= axi_req_i.w;

      ar_ready_q <= percent(ready_percent);
      aw_ready_q <= !write_hold &&
          percent(aw_ready_percent < 0 ? ready_percent : aw_ready_percent) &&
          !stall(aw_stall_left);
      w_ready_q <= !write_hold && percent(w_ready_percent < 0 ? ready_percent : w_ready_percent) &&
          !stall(w_stall_left);
    end
  end

endmodule
