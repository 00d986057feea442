module tb;

  import mnc_pkg::*;
  import mnc_model_pkg::*;

  localparam mnc_cfg_t Cfg = MncCfgDefault;
  localparam int unsigned ZMax = Cfg.ZMax;
  localparam int unsigned HalfLanes = ZMax / 2;
  localparam int unsigned ChBits = ZMax * Cfg.ChWidth;
  localparam int unsigned StallLimit = 200000;
  localparam real TargetBg1 = 395.0;
  localparam real TargetBg2 = 246.0;

  // one decode command: a block, or a pair in dual mode
  class dec_item;
    string         label;
    bit            dual;
    bit            bg;
    int unsigned   zc;
    int unsigned   max_iter;
    bit            early_term;
    mnc_model_slot slots       [2];
    bit            hard        [2] [$];
    int unsigned   iters       [2];
    bit            converged   [2];
    bit            slot;
    bit            hd_buf;
    bit            measure;
    bit            report;
    bit            fault;
    bit            upset;
    longint        start_cycle;

    // the model's read classes and cycles per iteration
    int unsigned   path_fresh  [$];
    int unsigned   path_forward[$];
    int unsigned   path_residue[$];
    int unsigned   path_stalled[$];
    longint        path_cycles [$];
  endclass

  // one read-out as seen on the hard-decision stream
  class hd_readout;
    logic [    ZMax-1:0] bits    [$];
    logic [ColWidth-1:0] cols    [$];
    bit                  buf_sel;
  endclass

  logic clk;
  logic rst_n;

  // reset falls before the first clock edge, as an asynchronous reset does in hardware
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    forever #5 clk = ~clk;
  end

  // dut ports
  mnc_ctrl_t                                                     ctrl;
  logic                                                          cmd_valid;
  logic                                                          cmd_ready;
  mnc_blk_cmd_t                                                  cmd;
  logic                                                          done_valid;
  logic                                                          done_ready;
  mnc_dec_done_t                                                 done;
  logic                                                          sched_cmd_valid;
  logic                                                          sched_cmd_ready;
  mnc_sched_cmd_t                                                sched_cmd;
  logic           [         1:0][NumColsMax-1:0]                 sched_col_active;
  logic                                                          edge_valid;
  logic                                                          edge_ready;
  mnc_edge_t                                                     edge_data;
  logic                                                          sched_stop;
  logic           [         1:0][           1:0][NumColsMax-1:0] ch_active;
  logic                                                          ch_rd_en;
  logic                                                          ch_rd_slot;
  logic           [ColWidth-1:0]                                 ch_rd_col;
  logic           [  ChBits-1:0]                                 ch_rd_data;
  logic                                                          ch_rd_err;
  logic                                                          hd_valid;
  logic                                                          hd_ready;
  mnc_hd_ctl_t                                                   hd_ctl;
  logic           [    ZMax-1:0]                                 hd_bits;
  logic           [         1:0]                                 abort_job;
  logic           [         1:0]                                 idle_job;
  mnc_err_t                                                      err;

  mnc_dec #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ctrl_i            (ctrl),
      .cmd_valid_i       (cmd_valid),
      .cmd_ready_o       (cmd_ready),
      .cmd_i             (cmd),
      .done_valid_o      (done_valid),
      .done_ready_i      (done_ready),
      .done_o            (done),
      .sched_cmd_valid_o (sched_cmd_valid),
      .sched_cmd_ready_i (sched_cmd_ready),
      .sched_cmd_o       (sched_cmd),
      .sched_col_active_o(sched_col_active),
      .edge_valid_i      (edge_valid),
      .edge_ready_o      (edge_ready),
      .edge_i            (edge_data),
      .sched_stop_o      (sched_stop),
      .ch_active_i       (ch_active),
      .ch_rd_en_o        (ch_rd_en),
      .ch_rd_slot_o      (ch_rd_slot),
      .ch_rd_col_o       (ch_rd_col),
      .ch_rd_data_i      (ch_rd_data),
      .ch_rd_err_i       (ch_rd_err),
      .hd_valid_o        (hd_valid),
      .hd_ready_i        (hd_ready),
      .hd_ctl_o          (hd_ctl),
      .hd_bits_o         (hd_bits),
      .abort_job_i       (abort_job),
      .idle_job_o        (idle_job),
      .err_o             (err)
  );

  // test state
  mnc_model_sched              sched;
  mnc_model_dec                model;
  dec_item                     pending        [$];
  hd_readout                   readouts       [$];
  hd_readout                   current;
  bit                          slot_busy      [2];
  logic           [ChBits-1:0] slot_data      [2] [NumColsMax];
  int unsigned                 errors;
  int unsigned                 fault_events;
  int unsigned                 tmr_events;
  int unsigned                 more_uncorrectable;
  bit                          fault_window;
  int unsigned                 blocks_checked;
  longint                      cycle;
  longint                      last_progress;
  int unsigned                 hd_ready_pct;
  int unsigned                 done_ready_pct;
  bit                          edge_layer_row;
  real                         iter_cycles    [2];
  bit                          iter_measured  [2];
  longint                      iter_worst     [2];
  int unsigned                 iter_counted   [2];

  // read paths of the decodes compared, per mode (full, dual)
  typedef enum int {
    PathFresh,
    PathForwardWrite,
    PathForwardRegister,
    PathResidue,
    PathResidueLast,
    PathStallColumn,
    PathStallLast,
    PathStallSplit,
    PathResidueApplied,
    PathResidueMasked,
    NumPaths
  } path_e;
  int unsigned                 path_seen      [2] [NumPaths];

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress > longint'(StallLimit)) begin
      $fatal(1, "watchdog: no decoder progress for %0d cycles, %0d commands outstanding",
             StallLimit, pending.size());
    end
  end

  // schedule engine
  logic           [1:0][NumColsMax-1:0] expect_active      [$];
  mnc_sched_cmd_t                       expect_sched       [$];
  logic           [1:0][NumColsMax-1:0] stream_active;
  bit                                   activity_from_slot;
  mnc_edge_t                            edge_list          [$];
  int unsigned                          edge_index;
  bit                                   streaming;
  longint                               iter_marks         [$];

  function automatic void build_edges(bit bg, int unsigned zc, bit dual,
                                      logic [1:0][NumColsMax-1:0] col_active);
    bit             active_half[2] [NumColsMax];
    bit             layer_half [2];
    int             last_layer;
    mnc_model_layer layer;
    mnc_edge_t      entry;
    edge_list.delete();
    for (int h = 0; h < 2; h++) begin
      for (int c = 0; c < NumColsMax; c++) active_half[h][c] = col_active[h][c];
    end
    last_layer = -1;
    for (int unsigned l = 0; l < sched.num_layers(bg); l++) begin
      layer_half[0] = sched.layer_active(bg, l, active_half[0]);
      layer_half[1] = dual && sched.layer_active(bg, l, active_half[1]);
      if (!layer_half[0] && !layer_half[1]) continue;
      layer = sched.layers[bg][l];
      for (int unsigned e = 0; e < layer.degree(); e++) begin
        entry             = '0;
        entry.col         = ColWidth'(layer.col(e));
        entry.shift       = ShiftWidth'(layer.shift(e, zc));
        entry.layer       = LayerWidth'(edge_layer_row ? layer.row : l);
        entry.deg_class   = 2'(layer.deg_class);
        entry.half_active = {layer_half[1], layer_half[0]};
        entry.layer_first = (e == 0);
        entry.layer_last  = (e == layer.degree() - 1);
        edge_list.push_back(entry);
      end
      last_layer = int'(l);
    end
    if (edge_list.size() != 0) edge_list[edge_list.size()-1].iter_last = 1'b1;
  endfunction

  assign sched_cmd_ready = rst_n && !streaming;

  // the schedule command and column activity of each decode, in command order
  function automatic void check_sched_cmd(output logic [1:0][NumColsMax-1:0] active);
    mnc_sched_cmd_t value;
    active = '0;
    if (expect_sched.size() == 0) begin
      $error("schedule command without a decode command");
      errors++;
      return;
    end
    active = expect_active.pop_front();
    value  = expect_sched.pop_front();
    if (sched_cmd != value) begin
      $error("schedule command bg %0d zc %0d dual %0d, expected bg %0d zc %0d dual %0d",
             sched_cmd.bg, sched_cmd.zc, sched_cmd.dual, value.bg, value.zc, value.dual);
      errors++;
    end
    if (sched_col_active[0] != active[0] || (value.dual && sched_col_active[1] != active[1])) begin
      $error("schedule column activity %h %h, slot activity %h %h", sched_col_active[1],
             sched_col_active[0], active[1], active[0]);
      errors++;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streaming  <= 1'b0;
      edge_valid <= 1'b0;
      edge_data  <= '0;
      edge_index = 0;
    end else if (streaming && sched_stop) begin
      streaming  <= 1'b0;
      edge_valid <= 1'b0;
    end else if (sched_cmd_valid && sched_cmd_ready) begin
      check_sched_cmd(stream_active);
      build_edges(sched_cmd.bg, int'(sched_cmd.zc), sched_cmd.dual,
                  activity_from_slot ? stream_active : sched_col_active);
      iter_marks.delete();
      if (edge_list.size() == 0) begin
        $error("schedule command with no active layer");
        errors++;
      end else begin
        edge_index = 0;
        streaming  <= 1'b1;
        edge_valid <= 1'b1;
        edge_data  <= edge_list[0];
      end
    end else if (streaming && edge_ready) begin
      if (edge_list[edge_index].iter_last) iter_marks.push_back(cycle);
      edge_index = (edge_index + 1 == edge_list.size()) ? 0 : edge_index + 1;
      edge_data <= edge_list[edge_index];
    end
  end

  // channel-buffer port, answered ChReadLatency cycles after the request
  logic                rd_en_q  [ChReadLatency];
  logic                rd_slot_q[ChReadLatency];
  logic [ColWidth-1:0] rd_col_q [ChReadLatency];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en_q[0] <= 1'b0;
    end else begin
      rd_en_q[0] <= ch_rd_en;
    end
  end

  always @(posedge clk) begin
    rd_slot_q[0] <= ch_rd_slot;
    rd_col_q[0]  <= ch_rd_col;
    for (int i = 1; i < ChReadLatency - 1; i++) begin
      rd_en_q[i]   <= rd_en_q[i-1];
      rd_slot_q[i] <= rd_slot_q[i-1];
      rd_col_q[i]  <= rd_col_q[i-1];
    end
  end

  a_ch_col :
  assert property (@(posedge clk) disable iff (!rst_n)
    ch_rd_en |-> int'(ch_rd_col) >= 2 && int'(ch_rd_col) < NumColsMax);

  function automatic logic [ChBits-1:0] noise();
    logic [ChBits-1:0] value;
    value = '0;
    repeat (ChBits / 32) value = {value[ChBits-33:0], 32'($urandom())};
    return value;
  endfunction

  // data is only valid in the answer cycle, so any other cycle carries noise
  always @(posedge clk) begin
    if (rd_en_q[ChReadLatency-2] && int'(rd_col_q[ChReadLatency-2]) < NumColsMax) begin
      ch_rd_data <= slot_data[rd_slot_q[ChReadLatency-2]][rd_col_q[ChReadLatency-2]];
    end else begin
      ch_rd_data <= noise();
    end
  end

  assign ch_rd_err = 1'b0;
  assign abort_job = 2'b00;

  function automatic bit lanes_clear(logic [ZMax-1:0] bits, dec_item item);
    bit in_block;
    for (int unsigned lane = 0; lane < ZMax; lane++) begin
      in_block = item.dual ? (lane % HalfLanes < item.zc) : (lane < item.zc);
      if (!in_block && bits[lane] !== 1'b0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // job 0 is busy from command acceptance to the done handshake, job 1 never
  always @(negedge clk) begin
    if (rst_n && $time > 1 && !(cmd_valid && cmd_ready) && !(done_valid && done_ready)) begin
      if (idle_job[0] != (pending.size() == 0) || !idle_job[1]) begin
        $error("idle_job %b with %0d commands outstanding", idle_job, pending.size());
        errors++;
      end
    end
  end

  // hard-decision and done sinks, the read-out taken first within a cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_ready   <= 1'b0;
      done_ready <= 1'b0;
      current = null;
    end else begin
      hd_ready   <= ($urandom_range(99) < hd_ready_pct);
      done_ready <= ($urandom_range(99) < done_ready_pct);
      if (hd_valid && hd_ready) begin
        if (current == null) begin
          current = new();
          current.buf_sel = hd_ctl.buf_sel;
        end
        if (hd_ctl.buf_sel != current.buf_sel) begin
          $error("hard-decision buffer select changed within a read-out");
          errors++;
        end
        if (pending.size() != 0 && !lanes_clear(hd_bits, pending[0])) begin
          $error("%s: read-out column %0d has ones in lanes at or above Zc", pending[0].label,
                 hd_ctl.col);
          errors++;
        end
        current.bits.push_back(hd_bits);
        current.cols.push_back(hd_ctl.col);
        if (hd_ctl.last) begin
          readouts.push_back(current);
          current = null;
        end
      end
      if (done_valid && done_ready) begin
        last_progress = cycle;
        check_done(done);
      end
      if (err.valid && fault_window && err.kind == FaultTmr && err.corrected) begin
        tmr_events++;
      end else if (err.valid && fault_window) begin
        fault_events++;
        more_uncorrectable += err.more_uncorrectable;
        if (err.kind != FaultParity || !err.uncorrectable) begin
          $error("memory error kind %s uncorrectable %b, expected a parity error", err.kind.name(),
                 err.uncorrectable);
          errors++;
        end
      end else if (err.valid) begin
        $error("decoder reported a memory error (kind %s)", err.kind.name());
        errors++;
      end
    end
  end

  function automatic void check_done(mnc_dec_done_t result);
    dec_item     item;
    hd_readout   readout;
    int unsigned halves;
    int unsigned cols;
    int unsigned lane;
    int unsigned mismatches;
    longint      cycles;
    int unsigned marks;
    if (pending.size() == 0) begin
      $error("done record without a command");
      errors++;
      return;
    end
    item = pending.pop_front();
    slot_busy[item.slot] = 1'b0;
    cycles = cycle - item.start_cycle;
    halves = item.dual ? 2 : 1;
    cols = bg_info_cols(item.bg);

    // an upset found by a check ends the decode with a retry, and any read-out it began is void
    if (item.upset) begin
      if (result.slot != item.slot || result.status != StageRetry
          || !(result.kind inside {FaultSelfCheck, FaultParity})) begin
        $error("%s: done slot %0d status %s kind %s, expected slot %0d, retry and a check fault",
               item.label, result.slot, result.status.name(), result.kind.name(), item.slot);
        errors++;
      end
      readouts.delete();
      current = null;
      $display("%0t %s: done status %s kind %s, %0d cycles", $time, item.label,
               result.status.name(), result.kind.name(), cycles);
      return;
    end

    // a decode ended by a parity error has no read-out
    if (item.fault) begin
      if (result.slot != item.slot || result.status != StageRetry || result.kind != FaultParity) begin
        $error("%s: done slot %0d status %s kind %s, expected slot %0d, retry and a parity fault",
               item.label, result.slot, result.status.name(), result.kind.name(), item.slot);
        errors++;
      end
      if (readouts.size() != 0 || current != null) begin
        $error("%s: read-out of a decode ended by a fault", item.label);
        errors++;
      end
      $display("%0t %s: done status %s kind %s, %0d cycles", $time, item.label,
               result.status.name(), result.kind.name(), cycles);
      return;
    end

    if (result.slot != item.slot || result.dual != item.dual || result.status != StageOk) begin
      $error("%s: done slot %0d dual %0d status %s, expected slot %0d dual %0d OK", item.label,
             result.slot, result.dual, result.status.name(), item.slot, item.dual);
      errors++;
    end
    for (int unsigned h = 0; h < halves; h++) begin
      if (int'(result.iters[h]) != item.iters[h] || result.converged[h] != item.converged[h]) begin
        $error("%s half %0d: iterations %0d converged %0d, model %0d and %0d", item.label, h,
               result.iters[h], result.converged[h], item.iters[h], item.converged[h]);
        errors++;
      end
    end

    // hard decisions
    if (readouts.size() == 0) begin
      $error("%s: done record before its read-out ended", item.label);
      errors++;
      return;
    end
    readout = readouts.pop_front();
    if (readout.bits.size() != cols || readout.buf_sel != item.hd_buf) begin
      $error("%s: read-out of %0d columns into buffer %0d, expected %0d into %0d", item.label,
             readout.bits.size(), readout.buf_sel, cols, item.hd_buf);
      errors++;
    end
    mismatches = 0;
    for (int unsigned c = 0; c < cols && c < readout.bits.size(); c++) begin
      if (readout.cols[c] != ColWidth'(c)) begin
        $error("%s: read-out column %0d in place %0d", item.label, readout.cols[c], c);
        errors++;
      end
      for (int unsigned h = 0; h < halves; h++) begin
        for (int unsigned j = 0; j < item.zc; j++) begin
          lane = h * HalfLanes + j;
          if (readout.bits[c][lane] !== item.hard[h][c*item.zc+j]) begin
            if (mismatches < 8) begin
              $error("%s half %0d: bit %0d (column %0d lane %0d) is %b, model %b", item.label, h,
                     c * item.zc + j, c, j, readout.bits[c][lane], item.hard[h][c*item.zc+j]);
            end
            mismatches++;
          end
        end
      end
    end
    errors += mismatches;
    blocks_checked += halves;
    $display("%0t %s: iterations %0d/%0d converged %0d/%0d, %0d cycles, %0d bit mismatches", $time,
             item.label, item.iters[0], item.dual ? item.iters[1] : 0, item.converged[0],
             item.dual ? item.converged[1] : 1'b0, cycles, mismatches);

    // iteration time from the ends of iterations 1 to the last
    if (item.measure && iter_marks.size() >= 2) begin
      marks = (iter_marks.size() < item.max_iter) ? iter_marks.size() : item.max_iter;
      iter_cycles[item.bg] = real'(iter_marks[marks-1] - iter_marks[0]) / real'(marks - 1);
      iter_measured[item.bg] = 1'b1;
    end
  endfunction

  // stimulus
  function automatic int gauss(int mean, int spread);
    int sum;
    sum = 0;
    for (int i = 0; i < 12; i++) sum += int'($urandom_range(1000));
    return mean + ((sum - 6000) * spread) / 1000;
  endfunction

  // slot from LLRs of the all-zero codeword through the model's rate recovery
  function automatic mnc_model_slot zero_codeword(bit bg, int unsigned zc, int unsigned filler,
                                                  int unsigned e, int unsigned ncb, int unsigned rv,
                                                  int unsigned qm, int mean, int spread);
    mnc_model_blk blk;
    byte          llr  [$];
    byte          start[$];
    blk = new();
    blk.set(bg, zc, bg_info_cols(bg) * zc - filler, filler, (ncb == 0) ? bg_n(bg, zc) : ncb, rv, qm,
            e);
    for (int unsigned p = 0; p < e; p++) llr.push_back(byte'(sat(gauss(mean, spread), 127)));
    mnc_model_ratrec::recover(blk, llr, start);
    return blk.slot;
  endfunction

  // slot of random values over the full range, columns from first_zero on left empty
  function automatic mnc_model_slot random_slot(bit bg, int unsigned zc, int unsigned first_zero);
    mnc_model_slot slot;
    slot = new(zc);
    for (int unsigned c = 2; c < bg_cols(bg) && c < first_zero; c++) begin
      for (int unsigned j = 0; j < zc; j++) slot.ch[c][j] = byte'($urandom_range(254) - 127);
    end
    return slot;
  endfunction

  function automatic mnc_ctrl_t random_ctrl();
    mnc_ctrl_t value;
    int        t0;
    int        t1;
    value = mnc_model_case::default_ctrl();
    for (int d = 0; d < NumDegClasses; d++) begin
      for (int b = 0; b < NumAlphaBins; b++) value.alpha[d][b] = 4'($urandom_range(15, 6));
    end
    t0 = $urandom_range(40);
    t1 = t0 + $urandom_range(80);
    value.thresh[0] = 8'(t0);
    value.thresh[1] = 8'(t1);
    value.thresh[2] = 8'(t1 + $urandom_range(255 - t1));
    return value;
  endfunction

  function automatic dec_item make_item(string label, bit bg, int unsigned zc,
                                        int unsigned max_iter, bit early_term, mnc_model_slot low,
                                        mnc_model_slot high = null);
    dec_item item;
    item            = new();
    item.label      = label;
    item.bg         = bg;
    item.zc         = zc;
    item.max_iter   = max_iter;
    item.early_term = early_term;
    item.dual       = (high != null);
    item.slots[0]   = low;
    item.slots[1]   = high;
    model.decode_pair(sched, low, high, bg, zc, ctrl, max_iter, early_term);
    for (int unsigned h = 0; h < (item.dual ? 2 : 1); h++) begin
      item.hard[h]      = model.hard_half[h];
      item.iters[h]     = model.iters_half[h];
      item.converged[h] = model.conv_half[h];
    end
    note_paths(item);
    item.path_fresh   = model.seq.num_fresh;
    item.path_forward = model.seq.num_forward;
    item.path_residue = model.seq.num_residue;
    item.path_stalled = model.seq.num_stalled;
    item.path_cycles  = model.seq.cycles;
    return item;
  endfunction

  // read classes of the iterations the decode runs, from the model's sequencer
  function automatic void note_paths(dec_item item);
    int unsigned    runs;
    int unsigned    index;
    int unsigned    mode;
    int unsigned    position;
    mnc_model_layer layer;
    mode = item.dual ? 1 : 0;
    runs = item.iters[0];
    if (item.dual && item.iters[1] > runs) runs = item.iters[1];
    for (int unsigned t = 0; t < runs; t++) begin
      index = 0;
      foreach (model.stream[i]) begin
        layer = sched.layers[item.bg][model.stream[i]];
        for (int unsigned e = 0; e < layer.degree(); e++) begin
          position = t * model.seq.edges + index;
          case (model.seq.kind[position])
            ReadFresh: path_seen[mode][PathFresh]++;
            ReadForward: begin
              if (model.seq.from_write[position]) path_seen[mode][PathForwardWrite]++;
              else path_seen[mode][PathForwardRegister]++;
            end
            default: begin
              path_seen[mode][PathResidue]++;
              if (e == layer.degree() - 1) path_seen[mode][PathResidueLast]++;
            end
          endcase
          if (model.seq.held_column[position]) path_seen[mode][PathStallColumn]++;
          if (model.seq.held_last[position]) path_seen[mode][PathStallLast]++;
          if (model.seq.held_split[position]) path_seen[mode][PathStallSplit]++;
          index++;
        end
      end
    end
    for (int unsigned h = 0; h < 2; h++) begin
      path_seen[mode][PathResidueApplied] += model.applied[h];
      path_seen[mode][PathResidueMasked] += model.unapplied[h];
    end
  endfunction

  // loads the slot and sends the command, with up to two commands in flight
  bit next_slot;
  bit next_buf;
  int unsigned next_cb;

  task automatic issue(dec_item item, bit immediate = 1'b0);
    bit                                        active;
    logic         [       1:0][NumColsMax-1:0] activity;
    logic         [ChBits-1:0]                 lanes;
    mnc_blk_cmd_t                              value;
    while (slot_busy[next_slot]) @(posedge clk);
    item.slot   = next_slot;
    item.hd_buf = next_buf;
    next_slot   = !next_slot;
    next_buf    = !next_buf;
    slot_busy[item.slot] = 1'b1;

    // lanes past Zc carry noise, the other half's lanes the second block
    for (int unsigned c = 0; c < NumColsMax; c++) begin
      lanes = noise();
      for (int unsigned h = 0; h < (item.dual ? 2 : 1); h++) begin
        for (int unsigned j = 0; j < item.zc; j++) begin
          lanes[(h*HalfLanes+j)*8+:8] = item.slots[h].ch[c][j];
        end
      end
      slot_data[item.slot][c] = lanes;
    end
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned c = 0; c < NumColsMax; c++) begin
        active = (h == 0 || item.dual) && c < bg_cols(item.bg) && item.slots[h].col_active(c);
        activity[h][c] = active;
      end
    end

    // one whole-slot write, because a loop of element writes was lost in one simulator
    ch_active[item.slot] <= activity;

    value            = '0;
    value.cb         = CbWidth'(next_cb);
    value.num_cb     = CbWidth'(next_cb + (item.dual ? 2 : 1));
    value.last_cb    = 1'b1;
    value.bg         = item.bg;
    value.zc         = ZcWidth'(item.zc);
    value.ils        = 3'(lift_set(item.zc));
    value.kprime     = KWidth'(bg_info_cols(item.bg) * item.zc);
    value.max_iter   = IterWidth'(item.max_iter);
    value.early_term = item.early_term;
    value.slot       = item.slot;
    value.dual       = item.dual;
    value.hd_buf     = item.hd_buf;
    value.ncb        = NcbWidth'(bg_n(item.bg, item.zc));
    value.e          = EWidth'(bg_n(item.bg, item.zc));
    value.qm         = 4'd2;
    next_cb += item.dual ? 2 : 1;

    if (!immediate) @(posedge clk);
    cmd_valid <= 1'b1;
    cmd       <= value;
    @(posedge clk);
    while (!cmd_ready) @(posedge clk);
    item.start_cycle = cycle;
    pending.push_back(item);
    expect_active.push_back(activity);
    expect_sched.push_back('{job: 1'b0, bg: item.bg, zc: ZcWidth'(item.zc), dual: item.dual});
    last_progress = cycle;
    cmd_valid <= 1'b0;
  endtask

  task automatic drain();
    while (pending.size() != 0) @(posedge clk);
  endtask

  // decoder configuration changes only while no block is in flight
  task automatic set_ctrl(mnc_ctrl_t value);
    drain();
    ctrl <= value;
    @(posedge clk);
  endtask

  // sequences
  task automatic run_cases(string folder, int unsigned max_blocks);
    string          names [$];
    mnc_model_case  tc;
    mnc_model_job   job;
    mnc_model_mem_t mem;
    int unsigned    count;
    if (mnc_model_case::read_list({folder, "/decode_list.txt"}, names) != 0) begin
      $error("no case list in %s", folder);
      errors++;
      return;
    end
    count = 0;
    foreach (names[i]) begin
      tc = new();
      if (tc.load(folder, names[i]) != 0) begin
        $error("cannot read case %s", names[i]);
        errors++;
        continue;
      end
      mem.delete();
      tc.place(mem, 0);
      job = new();
      job.run(tc.desc(0, 64'h100_0000, 64'h200_0000), ctrl, sched, mem);
      foreach (job.blks[r]) begin
        if (count == max_blocks) return;
        issue(make_item(
              $sformatf(
                  "%s cb %0d", names[i], r
              ),
              job.blks[r].bg,
              job.blks[r].zc,
              job.blks[r].max_iter,
              job.blks[r].early_term,
              job.blks[r].slot
              ));
        if (count % 3 == 0) begin
          issue(make_item(
                $sformatf(
                    "%s cb %0d, no early termination", names[i], r
                ),
                job.blks[r].bg,
                job.blks[r].zc,
                4,
                1'b0,
                job.blks[r].slot
                ));
        end
        count++;
      end
    end
  endtask

  // strong wrong-sign channel value on a degree-1 extension-parity column
  task automatic run_strong_parity(bit bg, int unsigned zc, int unsigned col);
    mnc_model_slot slot;
    dec_item       item;
    slot = zero_codeword(bg, zc, 0, (bg_n(bg, zc) / 2) * 2, 0, 0, 2, 20, 6);
    slot.ch[col][zc/2] = -8'sd120;
    item = make_item(
        $sformatf(
            "BG%0d Zc %0d column %0d lane %0d at -120", bg + 1, zc, col, zc / 2
        ),
        bg,
        zc,
        8,
        1'b1,
        slot
    );

    // the column's sign never turns, so the block converges only through a settled lane
    if (!item.converged[0] || item.iters[0] > 3 || model.core_fails[$] != 0) begin
      $error("%s: model %0d iterations converged %0d, last failed checks %0d core %0d", item.label,
             item.iters[0], item.converged[0], model.fails[$], model.core_fails[$]);
      errors++;
    end
    foreach (item.hard[0][k]) begin
      if (item.hard[0][k]) begin
        $error("%s: model information bit %0d is 1", item.label, k);
        errors++;
        break;
      end
    end
    issue(item);
  endtask

  // extension parity bits of random signs and nothing else: every extension message stays zero,
  // so no lane is settled and the all-zero core word must not converge
  task automatic run_parity_only(bit bg, int unsigned zc);
    mnc_model_slot slot;
    dec_item       item;
    slot = new(zc);
    for (int unsigned c = bg_info_cols(bg) + 4; c < bg_cols(bg); c++) begin
      for (int unsigned j = 0; j < zc; j++) slot.ch[c][j] = ($urandom_range(1) != 0) ? 8'sd20 : -8'sd20;
    end
    item = make_item($sformatf("BG%0d Zc %0d extension parity only", bg + 1, zc), bg, zc, 4, 1'b1,
                     slot);
    if (item.converged[0] || item.iters[0] != 4) begin
      $error("%s: model %0d iterations converged %0d, expected 4 and not converged", item.label,
             item.iters[0], item.converged[0]);
      errors++;
    end
    issue(item);
  endtask

  task automatic run_sweep(bit bg, int unsigned zc);
    int unsigned n;
    int unsigned e;
    int unsigned qm;
    int unsigned filler;
    n      = bg_n(bg, zc);
    qm     = 2;
    filler = $urandom_range(bg_info_cols(bg) * zc / 4);
    e      = ($urandom_range(n, n / 3) / qm) * qm;
    if (e < qm) e = qm;
    issue(make_item(
          $sformatf(
              "BG%0d Zc %0d codeword F %0d E %0d", bg + 1, zc, filler, e
          ),
          bg,
          zc,
          $urandom_range(
              12, 4
          ),
          1'($urandom_range(
              1
          )),
          zero_codeword(
              bg, zc, filler, e, 0, $urandom_range(3), qm, 8, 4)
          ));
    issue(make_item(
          $sformatf(
              "BG%0d Zc %0d random", bg + 1, zc
          ),
          bg,
          zc,
          $urandom_range(
              4, 1
          ),
          1'($urandom_range(
              1
          )),
          random_slot(
              bg, zc, $urandom_range(bg_cols(bg), 26))
          ));
  endtask

  task automatic run_dual(bit bg, int unsigned zc);
    int unsigned n;
    n = bg_n(bg, zc);
    issue(make_item(
          $sformatf(
              "BG%0d Zc %0d pair, both converge", bg + 1, zc
          ),
          bg,
          zc,
          10,
          1'b1,
          zero_codeword(
              bg, zc, 0, n / 2 * 2, 0, 0, 2, 8, 4
          ),
          zero_codeword(
              bg, zc, zc, (n * 3 / 5) / 2 * 2, 0, 0, 2, 8, 4)
          ));
    issue(make_item(
          $sformatf(
              "BG%0d Zc %0d pair, lower stops early", bg + 1, zc
          ),
          bg,
          zc,
          6,
          1'b1,
          zero_codeword(
              bg, zc, 0, n / 2 * 2, 0, 0, 2, 10, 3
          ),
          random_slot(
              bg, zc, bg_cols(bg))
          ));
    issue(make_item(
          $sformatf(
              "BG%0d Zc %0d pair, upper stops early", bg + 1, zc
          ),
          bg,
          zc,
          6,
          1'b1,
          random_slot(
              bg, zc, 30
          ),
          zero_codeword(
              bg, zc, 0, n / 4 * 2, 0, 0, 2, 10, 3)
          ));
    issue(make_item(
          $sformatf(
              "BG%0d Zc %0d pair, no early termination", bg + 1, zc
          ),
          bg,
          zc,
          3,
          1'b0,
          zero_codeword(
              bg, zc, zc / 2, n / 2 * 2, 0, 1, 2, 8, 4
          ),
          zero_codeword(
              bg, zc, 0, (n / 3) / 2 * 2, 0, 3, 2, 8, 4)
          ));
  endtask

  // reset in the middle of a decode, then a command in the first cycle after it
  task automatic run_reset(int unsigned delay);
    issue(make_item(
          "decode cut by reset", ModelBg1, 384, 6, 1'b0, random_slot(ModelBg1, 384, ColsBg1)));
    repeat (delay) @(posedge clk);
    rst_n <= 1'b0;
    cmd_valid <= 1'b0;
    repeat (3) @(posedge clk);
    pending.delete();
    readouts.delete();
    expect_active.delete();
    expect_sched.delete();
    slot_busy = '{default: 1'b0};
    rst_n <= 1'b1;
    issue(make_item(
          "first command after a reset in mid-decode",
          ModelBg2,
          96,
          5,
          1'b1,
          zero_codeword(
              ModelBg2, 96, 20, 2400, 0, 0, 2, 8, 4)
          ), 1'b1);
    issue(make_item(
          "second command after a reset, not converging",
          ModelBg1,
          208,
          6,
          1'b1,
          zero_codeword(
              ModelBg1, 208, 30, 6000, 0, 0, 2, 2, 6)
          ));
    drain();
  endtask

  // Static methods, because Verilator inlines a module function into the initial block, and with
  // line coverage there it split the inlined function and read its layer handle as null.
  class layer_builder;

    // degree class of a layer of degree d
    static function int unsigned degree_class(int unsigned d);
      if (d <= 4) return 0;
      if (d <= 6) return 1;
      if (d <= 10) return 2;
      return 3;
    endfunction

    // random shifts unless one is given for every edge
    static function void add(mnc_model_sched target, bit bg, int unsigned row, int unsigned ext,
                             int unsigned cols[$], int shift = -1);
      mnc_model_layer  layer;
      mnc_model_edge_t entry;
      layer = target.add_layer(bg, row, degree_class(cols.size()), ext);
      foreach (cols[i]) begin
        entry     = '0;
        entry.col = ColWidth'(cols[i]);
        for (int s = 0; s < NumLiftSets; s++) begin
          entry.shift[s] = ShiftWidth'((shift < 0) ? $urandom_range(383) : shift);
        end
        layer.edges.push_back(entry);
      end
    endfunction

  endclass

  // BG2 replaced by nine layers whose stream, with every layer active, reads by every path:
  // forward from the write stage and from the forward register, residue on an inner and on a
  // last edge, a column stall ending in a residue read and a last-edge stall ending in a
  // forwarded read, and residue reads across the iteration boundary; layer 8 reads column 6
  // from the forward register, which in a pair with layer 7 in one half only is a stall
  function automatic mnc_model_sched directed_sched();
    mnc_model_sched target;
    target = new();
    foreach (sched.layers[ModelBg1][l]) target.layers[ModelBg1].push_back(sched.layers[ModelBg1][l]);
    layer_builder::add(target, ModelBg2, 0, NoExtCol, '{0, 2, 3, 4, 10});
    layer_builder::add(target, ModelBg2, 1, NoExtCol, '{1, 5, 6, 10, 7});
    layer_builder::add(target, ModelBg2, 2, NoExtCol, '{10, 8, 11});
    layer_builder::add(target, ModelBg2, 3, NoExtCol, '{12, 9, 10});
    layer_builder::add(target, ModelBg2, 4, 14, '{3, 12, 13, 14});
    layer_builder::add(target, ModelBg2, 5, 15, '{4, 15, 13});
    layer_builder::add(target, ModelBg2, 6, 16, '{16, 2, 5, 9});
    layer_builder::add(target, ModelBg2, 7, 17, '{17, 6, 8, 9});
    layer_builder::add(target, ModelBg2, 8, 18, '{18, 0, 1, 6, 2, 3, 4});
    return target;
  endfunction

  // a slot whose column holds zero in every lane, which makes the column's layer inactive
  function automatic mnc_model_slot without(mnc_model_slot slot, int unsigned col);
    for (int unsigned j = 0; j < ModelZMax; j++) slot.ch[col][j] = 0;
    return slot;
  endfunction

  // the directed schedule in full and dual mode, random values and noisy zero codewords
  task automatic run_directed();
    mnc_model_sched saved;
    int unsigned    zcs     [$];
    int unsigned    n;
    drain();
    saved = sched;
    sched = directed_sched();
    zcs   = '{52, 7, 192};
    foreach (zcs[i]) begin
      n = bg_n(ModelBg2, zcs[i]);
      issue(make_item($sformatf("directed Zc %0d random", zcs[i]), ModelBg2, zcs[i], 3, 1'b0,
                      random_slot(ModelBg2, zcs[i], ColsBg2)));
      issue(make_item($sformatf("directed Zc %0d codeword", zcs[i]), ModelBg2, zcs[i], 8, 1'b1,
                      zero_codeword(ModelBg2, zcs[i], 0, n, 0, 0, 2, 14, 6)));
      issue(make_item($sformatf("directed Zc %0d pair, layer 4 off below, 6 and 7 off above",
                                zcs[i]), ModelBg2, zcs[i], 4, 1'b0,
                      without(random_slot(ModelBg2, zcs[i], ColsBg2), 14),
                      without(without(random_slot(ModelBg2, zcs[i], ColsBg2), 16), 17)));
      issue(make_item($sformatf("directed Zc %0d pair, lower stops early", zcs[i]), ModelBg2,
                      zcs[i], 6, 1'b1, zero_codeword(ModelBg2, zcs[i], 0, n, 0, 0, 2, 20, 6),
                      without(random_slot(ModelBg2, zcs[i], ColsBg2), 16)));
    end
    drain();
    sched = saved;
  endtask

  // BG2 replaced by nine layers with shift 0 on every edge, so that each row decodes a graph of
  // its own. Layer 1 reads column 2 by residue after layer 0 has written it. Column 3 is read by
  // layer 0 before layers 4 to 6 turn its sign, so the message of layer 0 to column 2 changes
  // sign in iteration 2. Column 0 is punctured, which keeps the messages of layer 1 at zero in
  // iteration 1, and layers 2 and 3 saturate column 2 before iteration 2 reads it.
  function automatic mnc_model_sched limit_sched();
    mnc_model_sched target;
    target = new();
    target.layers[ModelBg1] = sched.layers[ModelBg1];
    layer_builder::add(target, ModelBg2, 0, NoExtCol, '{2, 3, 4}, 0);
    layer_builder::add(target, ModelBg2, 1, NoExtCol, '{2, 0, 5}, 0);
    layer_builder::add(target, ModelBg2, 2, NoExtCol, '{2, 6, 7}, 0);
    layer_builder::add(target, ModelBg2, 3, NoExtCol, '{2, 8, 9}, 0);
    layer_builder::add(target, ModelBg2, 4, 14, '{3, 10, 11, 14}, 0);
    layer_builder::add(target, ModelBg2, 5, 15, '{3, 12, 13, 15}, 0);
    layer_builder::add(target, ModelBg2, 6, 16, '{3, 6, 8, 16}, 0);
    layer_builder::add(target, ModelBg2, 7, 17, '{0, 10, 12, 17}, 0);
    layer_builder::add(target, ModelBg2, 8, 18, '{0, 11, 13, 18}, 0);
    return target;
  endfunction

  // Four row designs repeat over the lanes: the write-by-residue sum at its positive and its
  // negative limit, and the residue at either limit deciding the sign of the written value.
  // The values were chosen with dv/gen/limit_lanes.py.
  function automatic mnc_model_slot limit_slot(int unsigned zc, int unsigned first_pattern);
    mnc_model_slot slot;
    byte           positive[19];
    byte           negative[19];
    int unsigned   pattern;
    positive = '{0, 0, 127, 40, -127, 127, 127, 127, 127, 127, 127, 127, 127, 127, -127, -127, -127,
                 127, 127};
    negative = positive;
    negative[2] = -127;
    negative[4] = 127;
    negative[5] = -127;
    negative[7] = -127;
    negative[9] = -127;
    slot = new(zc);
    for (int unsigned j = 0; j < zc; j++) begin
      pattern = (j + first_pattern) % 4;
      for (int unsigned c = 2; c < 19; c++) begin
        slot.ch[c][j] = pattern[0] ? negative[c] : positive[c];
      end
      if (pattern == 2) slot.ch[2][j] = -8'sd70;
      if (pattern == 3) slot.ch[2][j] = 8'sd70;
    end
    return slot;
  endfunction

  function automatic mnc_ctrl_t largest_alpha();
    mnc_ctrl_t value;
    value = mnc_model_case::default_ctrl();
    for (int d = 0; d < NumDegClasses; d++) begin
      for (int b = 0; b < NumAlphaBins; b++) value.alpha[d][b] = 4'd15;
    end
    return value;
  endfunction

  // message of edge e of layer l to row j, from the model's record
  function automatic int record_message(int unsigned h, int unsigned l, int unsigned e,
                                        int unsigned j);
    int magnitude;
    magnitude = (e == int'(model.rec_idx[h][l][j])) ? int'(model.rec_n2[h][l][j])
        : int'(model.rec_n1[h][l][j]);
    return model.rec_g[h][l][e][j] ? -magnitude : magnitude;
  endfunction

  // The model decodes iteration 1 alone and then both iterations. The residue of layer 0 to
  // column 2 in iteration 2 is the change of its message between the two records, and the sum
  // that layer 1 writes is formed from column 2 after iteration 1 (the value before the write
  // of layer 0) and the two messages of layer 1. Both must reach their limits in both signs.
  task automatic run_limit(int unsigned zc, bit dual);
    mnc_model_slot low;
    mnc_model_slot high;
    dec_item       item;
    int            old_a   [2] [ModelZMax];
    int            old_b   [2] [ModelZMax];
    int            first   [2] [ModelZMax];
    int            residue;
    int            sum;
    int            extreme [4];
    int            limit   [2];
    string         label;
    limit = '{2 * model.top_magnitude(15), model.soft_sat + 3 * model.top_magnitude(15)};
    low   = limit_slot(zc, 0);
    high  = dual ? limit_slot(zc, 1) : null;
    label = $sformatf("limits Zc %0d%s", zc, dual ? " pair" : "");
    model.decode_pair(sched, low, high, ModelBg2, zc, ctrl, 1, 1'b0);
    for (int unsigned h = 0; h < (dual ? 2 : 1); h++) begin
      for (int unsigned j = 0; j < zc; j++) begin
        old_a[h][j] = record_message(h, 0, 0, j);
        old_b[h][j] = record_message(h, 1, 0, j);
        first[h][j] = int'(model.v[h][2][j]);
      end
    end
    item = make_item(label, ModelBg2, zc, 2, 1'b0, low, high);
    if (model.seq.kind[model.seq.edges+3] != ReadResidue) begin
      $error("%s: the model reads column 2 in layer 1 of iteration 2 as %s, not by residue", label,
             model.seq.kind[model.seq.edges+3].name());
      errors++;
    end
    extreme = '{0, 0, 0, 0};
    for (int unsigned h = 0; h < (dual ? 2 : 1); h++) begin
      for (int unsigned j = 0; j < zc; j++) begin
        residue = record_message(h, 0, 0, j) - old_a[h][j];
        sum = sat(first[h][j] - old_b[h][j], model.soft_sat) + record_message(h, 1, 0, j)
            + residue;
        if (residue < extreme[0]) extreme[0] = residue;
        if (residue > extreme[1]) extreme[1] = residue;
        if (sum < extreme[2]) extreme[2] = sum;
        if (sum > extreme[3]) extreme[3] = sum;
      end
    end
    $display("%s: model residue %0d to %0d, limit %0d", label, extreme[0], extreme[1], limit[0]);
    $display("%s: model write-by-residue sum %0d to %0d, limit %0d", label, extreme[2], extreme[3],
             limit[1]);
    if (extreme[0] != -limit[0] || extreme[1] != limit[0] || extreme[2] != -limit[1]
        || extreme[3] != limit[1]) begin
      $error("%s: the model does not reach the residue and write-sum limits", label);
      errors++;
    end
    issue(item);
    issue(make_item($sformatf("%s, 5 iterations", label), ModelBg2, zc, 5, 1'b0, low, high));
  endtask

  // columns of the decoded block at the limit of P, as -1, 0 or 1
  function automatic void saturated_columns(bit bg, int unsigned zc, output int count[2],
                                            ref byte at_limit[NumColsMax][ModelZMax]);
    int value;
    count = '{0, 0};
    for (int unsigned c = 0; c < bg_cols(bg); c++) begin
      for (int unsigned j = 0; j < zc; j++) begin
        value = model.written[0][c] ? int'(model.v[0][c][j]) : 0;
        at_limit[c][j] = 8'sd0;
        if (value == model.soft_sat) at_limit[c][j] = 8'sd1;
        if (value == -model.soft_sat) at_limit[c][j] = -8'sd1;
        if (value == model.soft_sat) count[0]++;
        if (value == -model.soft_sat) count[1]++;
      end
    end
  endfunction

  // P reaches both of its limits and stays there from iteration 3 to 4, on channel values of
  // the largest magnitude, of random sign or mostly positive
  task automatic run_saturation(bit bg, int unsigned zc, bit mostly);
    mnc_model_slot slot;
    dec_item       item;
    string         label;
    byte           third  [NumColsMax] [ModelZMax];
    byte           fourth [NumColsMax] [ModelZMax];
    int            count  [2];
    int            held   [2];
    slot = new(zc);
    for (int unsigned c = 2; c < bg_cols(bg); c++) begin
      for (int unsigned j = 0; j < zc; j++) begin
        slot.ch[c][j] = ($urandom_range(5) < (mostly ? 5 : 3)) ? 8'sd127 : -8'sd127;
      end
    end
    label = $sformatf("BG%0d Zc %0d P at both limits, %s", bg + 1, zc,
                      mostly ? "one in six at -127" : "random signs at 127");
    model.decode_pair(sched, slot, null, bg, zc, ctrl, 3, 1'b0);
    saturated_columns(bg, zc, count, third);
    item = make_item(label, bg, zc, 4, 1'b0, slot);
    saturated_columns(bg, zc, count, fourth);
    held = '{0, 0};
    for (int unsigned c = 0; c < bg_cols(bg); c++) begin
      for (int unsigned j = 0; j < zc; j++) begin
        if (third[c][j] == 1 && fourth[c][j] == 1) held[0]++;
        if (third[c][j] == -1 && fourth[c][j] == -1) held[1]++;
      end
    end
    $display("%s: model P at %0d in %0d values, at -%0d in %0d, held from iteration 3 in %0d, %0d",
             label, model.soft_sat, count[0], model.soft_sat, count[1], held[0], held[1]);
    if (held[0] == 0 || held[1] == 0) begin
      $error("%s: the model does not hold P at both limits", label);
      errors++;
    end
    issue(item);
  endtask

  // bits of the largest-message register seen at 0 and at 1 where an extension-parity column is
  // written in both halves after the layer's first write, which is where its check reads it
  bit          largest_watch;
  logic [63:0] largest_ones;
  logic [63:0] largest_zeros;

  always @(posedge clk) begin
    if (largest_watch && u_dut.u_dp.wr_valid_i && !u_dut.u_dp.wr_first_i && u_dut.u_dp.wr_ext_i
        && u_dut.u_dp.wr_we_i == 2'b11) begin
      largest_ones  |= 64'(u_dut.u_dp.top_q);
      largest_zeros |= ~64'(u_dut.u_dp.top_q);
    end
  end

  function automatic mnc_ctrl_t every_alpha(int unsigned code);
    mnc_ctrl_t value;
    value = mnc_model_case::default_ctrl();
    for (int d = 0; d < NumDegClasses; d++) begin
      for (int b = 0; b < NumAlphaBins; b++) value.alpha[d][b] = 4'(code);
    end
    return value;
  endfunction

  // Every alpha code in turn, with pairs of both base graphs. Code 0 makes every message and the
  // largest message zero, so every lane of an extension layer is settled and a block whose
  // only wrong sign is on an extension-parity column converges in iteration 1. A bit of the register that
  // holds one value under every code is reported, because it carries nothing.
  task automatic run_alpha_codes();
    mnc_model_slot slot;
    int unsigned   width;
    int unsigned   dead;
    width = $bits(u_dut.u_dp.top_q);
    largest_ones  = '0;
    largest_zeros = '0;
    for (int unsigned code = 0; code < 16; code++) begin
      set_ctrl(every_alpha(code));
      largest_watch = 1'b1;
      issue(make_item($sformatf("alpha code %0d, BG2 Zc 16 pair", code), ModelBg2, 16, 3, 1'b0,
                      zero_codeword(ModelBg2, 16, 0, 800, 0, 0, 2, 8, 6),
                      zero_codeword(ModelBg2, 16, 0, 600, 0, 0, 2, 6, 6)));
      issue(make_item($sformatf("alpha code %0d, BG1 Zc 24 pair", code), ModelBg1, 24, 3, 1'b0,
                      zero_codeword(ModelBg1, 24, 0, 1584, 0, 0, 2, 8, 6),
                      random_slot(ModelBg1, 24, ColsBg1)));
      slot = zero_codeword(ModelBg2, 52, 0, 2600, 0, 0, 2, 24, 4);
      slot.ch[30][7] = -8'sd127;
      issue(make_item($sformatf("alpha code %0d, BG2 Zc 52, column 30 lane 7 at -127", code),
                      ModelBg2, 52, 6, 1'b1, slot));
      drain();
      largest_watch = 1'b0;
      if (code == 0 && (!model.converged || model.iters != 1)) begin
        $error("alpha code 0: the model took %0d iterations, converged %0d, expected 1 and 1",
               model.iters, model.converged);
        errors++;
      end
    end
    dead = 0;
    for (int unsigned b = 0; b < width; b++) begin
      if (!largest_ones[b] || !largest_zeros[b]) begin
        $display("largest message register bit %0d of %0d: always %0d", b, width, largest_ones[b]);
        dead++;
      end
    end
    $display("largest message register: %0d bits, %0d of them constant under alpha codes 0 to 15",
             width, dead);
    if (dead != 0) begin
      $error("the largest message register holds %0d constant bits", dead);
      errors++;
    end
  endtask

  task automatic run_limits();
    mnc_model_sched saved;
    set_ctrl(largest_alpha());
    run_saturation(ModelBg1, 384, 1'b0);
    run_saturation(ModelBg2, 52, 1'b0);
    run_saturation(ModelBg1, 64, 1'b1);
    run_saturation(ModelBg2, 384, 1'b1);
    set_ctrl(mnc_model_case::default_ctrl());
    run_saturation(ModelBg1, 384, 1'b0);
    drain();
    set_ctrl(largest_alpha());
    saved = sched;
    sched = limit_sched();
    run_limit(4, 1'b0);
    run_limit(384, 1'b0);
    run_limit(192, 1'b1);
    drain();
    sched = saved;
    run_alpha_codes();
  endtask

  // every path is seen in full mode, and in dual mode also a residue read of a half whose
  // previous layer was inactive
  function automatic void check_paths();
    string names[NumPaths];
    names = '{"fresh", "forwarded from the write stage", "forwarded from the forward register",
              "residue", "residue on a last edge", "stall on the write before the newest",
              "stall of a last edge", "stall of a forward from a layer of one half",
              "residue applied", "residue without a write in the half"};
    for (int mode = 0; mode < 2; mode++) begin
      for (int p = 0; p < NumPaths; p++) begin
        $display("cover %s mode, %s: %0d reads", mode ? "dual" : "full", names[p],
                 path_seen[mode][p]);
        if (path_seen[mode][p] == 0 &&
            !(mode == 0 && (p == PathResidueMasked || p == PathStallSplit))) begin
          $error("cover point missed: %s mode, %s", mode ? "dual" : "full", names[p]);
          errors++;
        end
      end
    end
  endfunction

  // the sequencer's counts of each iteration against the model's, for the decode in progress
  int unsigned paths_compared;
  int unsigned path_sample[6];

  function automatic void check_rtl_paths(int unsigned sample[6]);
    dec_item     item;
    int unsigned t;
    string       text;
    if (pending.size() == 0) begin
      $error("sequencer counts of iteration %0d without a decode", sample[0]);
      errors++;
      return;
    end
    item = pending[0];
    t    = sample[0] - 1;
    if (t >= item.path_cycles.size()) begin
      $error("%s: sequencer counts of iteration %0d, the model plans %0d", item.label, sample[0],
             item.path_cycles.size());
      errors++;
      return;
    end
    text = $sformatf("%0d cycles, reads %0d fresh, %0d forwarded, %0d residue, %0d stalled",
                     sample[5], sample[1], sample[2], sample[3], sample[4]);
    if (sample[1] != item.path_fresh[t] || sample[2] != item.path_forward[t] ||
        sample[3] != item.path_residue[t] || sample[4] != item.path_stalled[t] ||
        longint'(sample[5]) != item.path_cycles[t]) begin
      $error("%s iteration %0d: decoder %s, model %0d cycles, reads %0d fresh, %0d forwarded, %0d residue, %0d stalled",
             item.label, sample[0], text, item.path_cycles[t], item.path_fresh[t],
             item.path_forward[t], item.path_residue[t], item.path_stalled[t]);
      errors++;
    end
    if (item.report) $display("decoder paths %s iteration %0d: %s", item.label, sample[0], text);
    paths_compared++;

    // the sequencer's own count is the figure of the paths run at Zc 384
    if (item.report && item.zc == 384 && !item.dual) begin
      if (iter_counted[item.bg] == 0 || longint'(sample[5]) > iter_worst[item.bg]) begin
        iter_worst[item.bg] = longint'(sample[5]);
      end
      iter_counted[item.bg]++;
    end
  endfunction

  always @(posedge clk) begin
    int unsigned sample[6];
    sample = '{u_dut.u_ctl.u_paths.path_last.iteration, u_dut.u_ctl.u_paths.path_last.fresh,
               u_dut.u_ctl.u_paths.path_last.forward, u_dut.u_ctl.u_paths.path_last.residue,
               u_dut.u_ctl.u_paths.path_last.stalled, u_dut.u_ctl.u_paths.path_last.cycles};
    if (rst_n && sample != path_sample && sample[0] != 0) check_rtl_paths(sample);
    path_sample = sample;
  end

  function automatic void check_done_paths();
    $display("sequencer counts compared for %0d iterations", paths_compared);
    if (paths_compared == 0) begin
      $error("no sequencer counts seen");
      errors++;
    end
  endfunction

  // cycles per iteration at Zc 384 against 1.25 cycles an edge; every figure is printed before
  // the first error, because the simulator stops at it
  function automatic void judge_iterations(string source, bit measured[2], real figure[2]);
    real   target;
    string verdict;
    bit    missed;
    missed = 1'b0;
    for (int bg = 0; bg < 2; bg++) begin
      target = (bg == 0) ? TargetBg1 : TargetBg2;
      if (!measured[bg]) begin
        $display("cycles per iteration BG%0d Zc 384: not measured, target %0.0f, MISSED", bg + 1,
                 target);
        missed = 1'b1;
      end else begin
        verdict = (figure[bg] <= target) ? "met" : "MISSED";
        $display("cycles per iteration BG%0d Zc 384: %0.1f (%s), target %0.0f, %s", bg + 1,
                 figure[bg], source, target, verdict);
        if (figure[bg] > target) missed = 1'b1;
      end
    end
    if (missed) begin
      $error("cycles per iteration at Zc 384 missed or not measured");
      errors++;
    end
  endfunction

  // read classes per iteration at Zc 384 and at a small size with every layer active, then
  // pairs at a small size whose stream holds every layer, in both halves or in one
  task automatic report_paths(string label, bit bg, int unsigned zc, mnc_model_slot low,
                              mnc_model_slot high = null);
    dec_item item;
    item = make_item(label, bg, zc, 4, 1'b0, low, high);
    item.report = 1'b1;
    foreach (item.path_cycles[t]) begin
      $display("model paths %s iteration %0d: %0d cycles, reads %0d fresh, %0d forwarded, %0d residue, %0d stalled",
               label, t + 1, item.path_cycles[t], item.path_fresh[t], item.path_forward[t],
               item.path_residue[t], item.path_stalled[t]);
    end
    issue(item);
    drain();
  endtask

  task automatic run_paths();
    int unsigned zcs        [2];
    int unsigned upper_cols [2];
    zcs        = '{384, 16};
    upper_cols = '{30, 20};
    for (int bg = 0; bg < 2; bg++) begin
      foreach (zcs[i]) begin
        report_paths($sformatf("BG%0d Zc %0d all layers", bg + 1, zcs[i]), bg[0], zcs[i],
                     random_slot(bg[0], zcs[i], bg_cols(bg[0])));
      end
      report_paths($sformatf("BG%0d Zc 16 pair, all layers in both halves", bg + 1), bg[0], 16,
                   random_slot(bg[0], 16, bg_cols(bg[0])), random_slot(bg[0], 16, bg_cols(bg[0])));
      report_paths($sformatf("BG%0d Zc 16 pair, upper half without columns from %0d", bg + 1,
                             upper_cols[bg]), bg[0], 16, random_slot(bg[0], 16, bg_cols(bg[0])),
                   random_slot(bg[0], 16, upper_cols[bg]));
    end
  endtask

  // a flipped bit in each half of the record of layer 0 in mid-iteration 2 is found when layer 0
  // is read in iteration 3; the decode ends with a retry status and one parity event that counts
  // the second half in more_uncorrectable, and the next block decodes normally
  task automatic run_fault();
    dec_item item;
    drain();
    fault_events = 0;
    more_uncorrectable = 0;
    item = make_item("record upset in iteration 2", ModelBg1, 384, 6, 1'b0,
                     random_slot(ModelBg1, 384, ColsBg1));
    item.fault = 1'b1;
    issue(item);
    repeat (540) @(posedge clk);
    fault_window = 1'b1;
    u_dut.u_dp.u_rec_ram.flip_bit(0, 0);
    u_dut.u_dp.u_rec_ram.flip_bit(0, $bits(u_dut.u_dp.u_rec_ram.mem[0]) / 2);
    drain();
    repeat (20) @(posedge clk);
    fault_window = 1'b0;
    $display("record upset: %0d parity events, %0d more", fault_events, more_uncorrectable);
    if (fault_events != 1 || more_uncorrectable != 1) begin
      $error("record upset: %0d parity events and %0d more, expected 1 and 1", fault_events,
             more_uncorrectable);
      errors++;
    end
    issue(make_item("first block after a parity fault", ModelBg2, 52, 8, 1'b1,
                    zero_codeword(ModelBg2, 52, 0, 2600, 0, 0, 2, 8, 4)));
    drain();
  endtask

  // upsets of the decoder's flops, one bit in one decode each
  typedef enum int {
    UpsetPending,
    UpsetMark,
    UpsetIssueAddr,
    UpsetPopPointer,
    UpsetRecordValid,
    UpsetIterCount,
    UpsetStage,
    UpsetForward,
    UpsetHeldRecord,
    UpsetNormRecord,
    UpsetCheckNode,
    UpsetQValue,
    UpsetQMagnitude,
    UpsetOldSign,
    UpsetReadSign,
    UpsetResidueShift,
    UpsetResidueHalves,
    UpsetReadoutColumn,
    UpsetReadShift,
    UpsetReadShiftControl,
    UpsetResidueShiftControl,
    UpsetRowParity,
    UpsetSettled,
    UpsetLargest,
    UpsetBlockState,
    NumUpsetCases
  } upset_case_e;

  logic [4095:0] flip_value;

  // the flop takes its flipped value and keeps it until its next clock edge, as in an upset
`define MNC_TB_FLIP(path, bit_index) \
  begin \
    flip_value = 4096'(path); \
    flip_value[bit_index] = ~flip_value[bit_index]; \
    force path = type(path)'(flip_value); \
    release path; \
  end

  // true in the cycle in which the case's flop is about to be used, and for the pending bit
  // while column 0 has no write pending, because clearing a bit whose write lands before the
  // column is read again changes nothing
  function automatic bit upset_ready(upset_case_e kind);
    case (kind)
      UpsetPending: return !u_dut.u_ctl.u_look.g_sb[0].u_sb.pending_q[0];
      UpsetForward:
      return u_dut.u_ctl.s2_q.valid && u_dut.u_ctl.s2_q.src_fwd[0] && !u_dut.u_ctl.s2_q.fwd_now;
      UpsetHeldRecord: return u_dut.u_dp.res_shift_valid_i && u_dut.u_dp.wr_we_i[0];
      UpsetNormRecord:
      return u_dut.u_dp.wr_valid_i && !u_dut.u_dp.wr_first_i && u_dut.u_dp.wr_we_i[0];
      UpsetCheckNode: return u_dut.u_dp.cnu_valid_i && !u_dut.u_dp.cnu_first_i;
      UpsetQValue, UpsetQMagnitude, UpsetOldSign: return u_dut.u_dp.cnu_valid_i;
      UpsetReadSign: return u_dut.u_ctl.s4_q.valid && u_dut.u_ctl.s4_q.readout;
      UpsetResidueShift: return u_dut.u_dp.u_res_shift.valid_mid_q;
      UpsetResidueHalves: return u_dut.u_dp.wr_residue_i;
      UpsetReadoutColumn: return u_dut.u_ctl.u_readout.active_i;
      UpsetReadShift, UpsetReadShiftControl: return u_dut.u_shift.valid_mid_q;
      UpsetResidueShiftControl: return u_dut.u_dp.u_res_shift.valid_mid_q;
      UpsetRowParity, UpsetSettled: return u_dut.u_dp.written_q;
      UpsetLargest:
      return u_dut.u_dp.wr_valid_i && !u_dut.u_dp.wr_first_i && u_dut.u_dp.wr_ext_i
          && u_dut.u_dp.wr_we_i[0];
      default: return 1'b1;
    endcase
  endfunction

  task automatic flip_upset(upset_case_e kind);
    case (kind)
      UpsetPending: `MNC_TB_FLIP(u_dut.u_ctl.u_look.g_sb[0].u_sb.pending_q, 0)
      UpsetMark: `MNC_TB_FLIP(u_dut.u_ctl.u_look.g_sb[0].u_sb.mark_q, 0)
      UpsetIssueAddr: `MNC_TB_FLIP(u_dut.u_ctl.u_lockstep.g_copy[0].u_issue.issue_addr_q, 1)
      UpsetPopPointer: `MNC_TB_FLIP(u_dut.u_ctl.u_lockstep.g_copy[1].u_wseq.rd_ptr_q, 0)
      UpsetRecordValid: `MNC_TB_FLIP(u_dut.u_ctl.u_look.u_tables.rec_valid_q, 5)
      UpsetIterCount: `MNC_TB_FLIP(u_dut.u_ctl.u_lockstep.g_copy[0].u_iter.iter_q, 0)
      UpsetStage: `MNC_TB_FLIP(u_dut.u_ctl.s3_q, 10)
      UpsetForward: `MNC_TB_FLIP(u_dut.u_dp.fwd_q, 0)
      UpsetHeldRecord: `MNC_TB_FLIP(u_dut.u_dp.hold_n1_q, 0)
      UpsetNormRecord: `MNC_TB_FLIP(u_dut.u_dp.n1_q, 0)
      UpsetCheckNode: `MNC_TB_FLIP(u_dut.u_dp.min1_q, 0)
      UpsetQValue: `MNC_TB_FLIP(u_dut.u_dp.q_value_q, 7)
      UpsetQMagnitude: `MNC_TB_FLIP(u_dut.u_dp.q_mag_q, 0)
      UpsetOldSign: `MNC_TB_FLIP(u_dut.u_dp.old_sign_q, 0)
      UpsetReadSign: `MNC_TB_FLIP(u_dut.u_dp.read_sign_q, 0)
      UpsetResidueShift: `MNC_TB_FLIP(u_dut.u_dp.u_res_shift.data_q[0], 0)
      UpsetResidueHalves: `MNC_TB_FLIP(u_dut.u_dp.res_wrote_q, 0)
      UpsetReadoutColumn: `MNC_TB_FLIP(u_dut.u_ctl.u_readout.col_q, 0)
      UpsetReadShift: `MNC_TB_FLIP(u_dut.u_shift.data_q[0], 3)
      UpsetReadShiftControl: `MNC_TB_FLIP(u_dut.u_shift.take_down_q, 0)
      UpsetResidueShiftControl: `MNC_TB_FLIP(u_dut.u_dp.u_res_shift.down_amount_q, 0)
      UpsetRowParity: `MNC_TB_FLIP(u_dut.u_dp.g_row[0].u_row.row_par_q, 0)
      UpsetSettled: `MNC_TB_FLIP(u_dut.u_dp.g_row[0].u_row.ext_sure_q, 0)
      UpsetLargest: `MNC_TB_FLIP(u_dut.u_dp.top_q, 1)
      UpsetBlockState: `MNC_TB_FLIP(u_dut.u_ctl.u_block.u_control.u_copy1.value_q, 0)
      default: $fatal(1, "no upset case %0d", kind);
    endcase
  endtask

  // the check that the case's flip must raise, for the checks that have one of their own
  function automatic bit upset_caught(upset_case_e kind);
    case (kind)
      UpsetReadShift: return u_dut.u_dp.read_shift_err;
      UpsetReadShiftControl: return u_dut.u_shift.ctl_err;
      UpsetResidueShiftControl: return u_dut.u_dp.res_ctl_err;
      UpsetRowParity, UpsetSettled: return u_dut.u_dp.row_err;
      UpsetLargest: return u_dut.u_dp.top_err != 2'b00;
      default: return 1'b1;
    endcase
  endfunction

  // Each case flips one bit some cycles into a BG1 decode, at the first cycle in which the flop
  // is used. Every case but the outvoted block state must end in a retry, and the block state
  // must give the model's result and one corrected event. The assertions of the decoder are off
  // meanwhile, because an upset breaks their invariants on purpose.
  task automatic run_upsets();
    dec_item     item;
    upset_case_e kind;
    int unsigned waited;
    bit          caught;
    drain();
    for (int k = 0; k < NumUpsetCases; k++) begin
      kind = upset_case_e'(k);
      item = make_item($sformatf("upset of %s", kind.name()), ModelBg1, 64, 4, 1'b0,
                       random_slot(ModelBg1, 64, ColsBg1));
      item.upset = (kind != UpsetBlockState);
      tmr_events = 0;
      fault_events = 0;
      fault_window = 1'b1;
      $assertoff(0, u_dut);
      issue(item);
      repeat (200) @(posedge clk);
      waited = 0;
      @(negedge clk);
      while (!upset_ready(kind) && waited < 4000) begin
        @(negedge clk);
        waited++;
      end
      if (waited == 4000) begin
        $error("upset of %s: the flop was not used within 4000 cycles", kind.name());
        errors++;
      end
      flip_upset(kind);
      caught = 1'b0;
      for (int unsigned c = 0; c < 8 && !caught; c++) begin
        #1;
        caught = upset_caught(kind);
        @(negedge clk);
      end
      if (!caught) begin
        $error("upset of %s: its own check did not fire within 8 cycles", kind.name());
        errors++;
      end
      drain();
      repeat (5) @(posedge clk);
      fault_window = 1'b0;
      $asserton(0, u_dut);
      if (kind == UpsetBlockState && tmr_events != 1) begin
        $error("upset of %s: %0d corrected events, expected 1", kind.name(), tmr_events);
        errors++;
      end
      if (fault_events != 0) begin
        $error("upset of %s: %0d memory error events, expected none", kind.name(), fault_events);
        errors++;
      end
    end
    issue(make_item("first block after the upsets", ModelBg2, 52, 8, 1'b1,
                    zero_codeword(ModelBg2, 52, 0, 2600, 0, 0, 2, 8, 4)));
    drain();
  endtask
  // read-out FIFO count and pointers
  typedef enum int {
    FifoCount,
    FifoWrite,
    FifoRead
  } fifo_reg_e;

  typedef enum int {
    FifoIdle,
    FifoDecode,
    FifoReadout
  } fifo_phase_e;

  function automatic int unsigned fifo_bits(fifo_reg_e target);
    case (target)
      FifoCount: return $bits(u_dut.u_ctl.u_readout.u_hd_fifo.count_q);
      FifoWrite: return $bits(u_dut.u_ctl.u_readout.u_hd_fifo.wr_ptr_q);
      default: return $bits(u_dut.u_ctl.u_readout.u_hd_fifo.rd_ptr_q);
    endcase
  endfunction

  task automatic flip_fifo(fifo_reg_e target, int unsigned bit_index);
    case (target)
      FifoCount: `MNC_TB_FLIP(u_dut.u_ctl.u_readout.u_hd_fifo.count_q, bit_index)
      FifoWrite: `MNC_TB_FLIP(u_dut.u_ctl.u_readout.u_hd_fifo.wr_ptr_q, bit_index)
      default: `MNC_TB_FLIP(u_dut.u_ctl.u_readout.u_hd_fifo.rd_ptr_q, bit_index)
    endcase
  endtask

  // Every bit of the FIFO's count and pointers is flipped while the decoder is idle, while it
  // decodes with the FIFO empty, and in the read-out while the FIFO holds columns. The FIFO must
  // raise its error in the cycle of the flip. Only the read-out case may end in a retry, and the
  // idle and decode cases must leave the model's results for their own block or the next one.
  task automatic run_fifo_upsets();
    dec_item     item;
    fifo_reg_e   target;
    fifo_phase_e phase;
    string       label;
    int unsigned waited;
    int unsigned runs;
    drain();
    runs = 0;
    for (int t = 0; t < 3; t++) begin
      target = fifo_reg_e'(t);
      for (int unsigned b = 0; b < fifo_bits(target); b++) begin
        for (int p = 0; p < 3; p++) begin
          phase = fifo_phase_e'(p);
          label = $sformatf("FIFO %s bit %0d, %s", target.name(), b, phase.name());
          tmr_events = 0;
          fault_events = 0;
          fault_window = 1'b1;
          $assertoff(0, u_dut);
          item = make_item(label, ModelBg1, 64, 4, 1'b0, random_slot(ModelBg1, 64, ColsBg1));
          item.upset = phase == FifoReadout;
          if (phase != FifoIdle) issue(item);
          waited = 0;
          @(negedge clk);
          while (waited < 4000 && !(phase == FifoIdle
              || phase == FifoDecode && u_dut.u_ctl.state_q == mnc_dec_pkg::StRun && waited > 100
              || phase == FifoReadout && u_dut.u_ctl.u_readout.active_i
                 && u_dut.u_ctl.u_readout.u_hd_fifo.count_q != '0)) begin
            @(negedge clk);
            waited++;
          end
          if (waited == 4000) begin
            $error("%s: the phase was not reached within 4000 cycles", label);
            errors++;
          end
          flip_fifo(target, b);
          #1;
          if (u_dut.u_ctl.u_readout.u_hd_fifo.error_o !== 1'b1) begin
            $error("%s: no FIFO error in the cycle of the flip", label);
            errors++;
          end
          @(negedge clk);
          if (u_dut.u_ctl.u_readout.u_hd_fifo.error_o !== 1'b0) begin
            $error("%s: the FIFO error lasted beyond the cycle of the flip", label);
            errors++;
          end
          if (phase == FifoIdle) begin
            repeat (3) @(negedge clk);
            $asserton(0, u_dut);
            issue(item);
          end
          drain();
          repeat (5) @(posedge clk);
          fault_window = 1'b0;
          $asserton(0, u_dut);
          if (tmr_events != 0 || fault_events != 0) begin
            $error("%s: %0d corrected and %0d memory error events, expected none", label,
                   tmr_events, fault_events);
            errors++;
          end
          runs++;
        end
      end
    end
    issue(make_item("first block after the FIFO upsets", ModelBg2, 52, 8, 1'b1,
                    zero_codeword(ModelBg2, 52, 0, 2600, 0, 0, 2, 8, 4)));
    drain();
    $display("read-out FIFO: %0d flips", runs);
  endtask
`undef MNC_TB_FLIP

  // every column active, no early termination, for the iteration time
  task automatic run_measure(bit bg);
    dec_item item;
    item = make_item(
        $sformatf(
            "BG%0d Zc 384 all layers, cycle count", bg + 1
        ),
        bg,
        384,
        5,
        1'b0,
        random_slot(
            bg, 384, bg_cols(bg))
    );
    item.measure = 1'b1;
    issue(item);
    drain();
  endtask

  initial begin
    string       cases;
    string       image;
    int unsigned quick;
    int unsigned zcs     [$];
    bit          measured[2];
    real         figure  [2];

    errors             = 0;
    blocks_checked     = 0;
    cycle              = 0;
    last_progress      = 0;
    next_slot          = 1'b0;
    next_buf           = 1'b0;
    next_cb            = 0;
    slot_busy          = '{default: 1'b0};
    iter_measured      = '{default: 1'b0};
    iter_worst         = '{default: 0};
    iter_counted       = '{default: 0};
    path_seen          = '{default: '{default: 0}};
    paths_compared     = 0;
    fault_window       = 1'b0;
    largest_watch      = 1'b0;
    tmr_events         = 0;
    more_uncorrectable = 0;
    cmd_valid          = 1'b0;
    cmd                = '0;
    ch_active          = '0;
    edge_layer_row     = $test$plusargs("edge_layer_row");

    // diagnosis only: stream the layers of the slot's activity instead of the decoder's
    activity_from_slot = $test$plusargs("activity_from_slot");
    if (!$value$plusargs("hd_ready_pct=%d", hd_ready_pct)) hd_ready_pct = 70;
    if (!$value$plusargs("done_ready_pct=%d", done_ready_pct)) done_ready_pct = 60;
    if (!$value$plusargs("cases=%s", cases)) cases = "dv/tests/cases";
    if (!$value$plusargs("sched=%s", image)) image = "dv/tests/cases/sched/sched_image.hex";
    if (!$value$plusargs("quick=%d", quick)) quick = 0;

    sched = new();
    model = new();
    if (sched.load_hex(image) != 0) $fatal(1, "cannot parse schedule image %s", image);
    ctrl = mnc_model_case::default_ctrl();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    if ($test$plusargs("upsets")) begin
      set_ctrl(random_ctrl());
      run_upsets();
      run_fifo_upsets();
      if (errors != 0) $fatal(1, "%0d errors, %0d blocks checked", errors, blocks_checked);
      $display("PASS dec");
      $finish;
    end

    if ($test$plusargs("limits")) begin
      run_limits();
      if (errors != 0) $fatal(1, "%0d errors, %0d blocks checked", errors, blocks_checked);
      $display("%0d blocks checked", blocks_checked);
      $display("PASS dec");
      $finish;
    end

    if ($test$plusargs("paths")) begin
      run_paths();
      check_done_paths();
      foreach (iter_counted[bg]) begin
        measured[bg] = iter_counted[bg] != 0;
        figure[bg]   = real'(iter_worst[bg]);
      end
      judge_iterations("worst iteration of the sequencer counts", measured, figure);
      if (errors != 0) $fatal(1, "%0d errors, %0d blocks checked", errors, blocks_checked);
      $display("PASS dec");
      $finish;
    end

    // first block after reset, whatever the RAMs hold
    issue(make_item(
          "first block after reset, BG1 Zc 384 random",
          ModelBg1,
          384,
          2,
          1'b0,
          random_slot(
              ModelBg1, 384, ColsBg1)
          ));
    issue(make_item(
          "BG1 Zc 384 codeword",
          ModelBg1,
          384,
          8,
          1'b1,
          zero_codeword(
              ModelBg1, 384, 40, 25344, 0, 0, 2, 8, 4)
          ));

    run_strong_parity(ModelBg2, 52, 40);
    run_strong_parity(ModelBg1, 384, 60);
    run_parity_only(ModelBg2, 40);
    run_parity_only(ModelBg1, 64);

    // generated transport blocks, back to back
    run_cases(cases, (quick != 0) ? 3 : 64);

    // lifting sizes
    zcs = '{2, 3, 4, 5, 6, 7, 9, 11, 13, 15, 16, 22, 36, 52, 64, 104, 144, 192, 208, 256, 320, 384};
    if (quick != 0) zcs = '{2, 15, 52, 384};
    foreach (zcs[i]) begin
      set_ctrl(random_ctrl());
      run_sweep(ModelBg1, zcs[i]);
      run_sweep(ModelBg2, zcs[i]);
    end

    // dual-block pairs
    set_ctrl(random_ctrl());
    zcs = '{2, 13, 52, 96, 192};
    if (quick != 0) zcs = '{52};
    foreach (zcs[i]) begin
      run_dual(ModelBg2, zcs[i]);
      run_dual(ModelBg1, zcs[i]);
    end

    // directed read paths
    set_ctrl(random_ctrl());
    run_directed();

    // parity fault in mid-decode
    set_ctrl(random_ctrl());
    run_fault();

    // resets under traffic
    set_ctrl(random_ctrl());
    run_reset(40);
    run_reset(700);

    // cycles per iteration
    set_ctrl(mnc_model_case::default_ctrl());
    run_measure(ModelBg1);
    run_measure(ModelBg2);
    drain();

    judge_iterations("edge stream between iteration ends", iter_measured, iter_cycles);
    check_paths();
    check_done_paths();
    if (readouts.size() != 0) begin
      $error("%0d read-outs without a done record", readouts.size());
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors, %0d blocks checked", errors, blocks_checked);
    $display("%0d blocks checked", blocks_checked);
    $display("PASS dec");
    $finish;
  end

`ifndef SYNTHESIS
  // nothing is offered while the decoder is in reset, and a ready in reset is noted once
  bit ready_in_reset_noted;

  always @(posedge clk) begin
    if (!rst_n && cycle > 0) begin
      if (done_valid || hd_valid || sched_cmd_valid || ch_rd_en) begin
        $error("decoder output valid in reset: done %b hd %b sched_cmd %b ch_rd_en %b", done_valid,
               hd_valid, sched_cmd_valid, ch_rd_en);
        errors++;
      end
      if ((cmd_ready || edge_ready) && !ready_in_reset_noted) begin
        $display("note: decoder ready in reset (cmd_ready %b edge_ready %b)", cmd_ready,
                 edge_ready);
        ready_in_reset_noted = 1'b1;
      end
    end
  end

  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));
  a_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && !done_ready |=> done_valid && $stable(
      done
  ));
  // a FIFO error, and a flush when the decode ends in a fault, take back the column on offer
  a_hd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    hd_valid && !hd_ready && !u_dut.u_ctl.u_readout.flush_i |=> hd_valid && $stable(
      hd_ctl
  ) && $stable(
      hd_bits
  ) || u_dut.u_ctl.u_readout.hd_lost);
  a_sched_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_cmd_valid && !sched_cmd_ready |=> sched_cmd_valid && $stable(
      sched_cmd
  ));
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cmd_ready, done_valid, sched_cmd_valid, edge_ready, sched_stop, ch_rd_en, hd_valid}
  ));
`endif

endmodule
