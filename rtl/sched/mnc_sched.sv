module mnc_sched
  import mnc_pkg::*;
  import mnc_sched_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault
) (
  input  logic                       clk_i,
  // the assertions' disable iff samples the reset, which is simulation only
  /* verilator lint_off SYNCASYNCNET */
  input  logic                       rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  mnc_ctrl_t                  ctrl_i,
  input  logic                       load_i,
  output logic                       busy_o,
  output logic                       ready_o,
  output logic                       load_err_o,
  output logic                       img_req_valid_o,
  input  logic                       img_req_ready_i,
  output mnc_dma_req_t               img_req_o,
  input  logic                       img_data_valid_i,
  output logic                       img_data_ready_o,
  input  mnc_dma_rdata_t             img_data_i,
  input  logic                       cmd_valid_i,
  output logic                       cmd_ready_o,
  input  mnc_sched_cmd_t             cmd_i,
  input  logic [1:0][NumColsMax-1:0] col_active_i,
  output logic                       edge_valid_o,
  input  logic                       edge_ready_i,
  output mnc_edge_t                  edge_o,
  input  logic                       stop_i,
  input  logic                       enc_cmd_valid_i,
  output logic                       enc_cmd_ready_o,
  input  mnc_sched_cmd_t             enc_cmd_i,
  output logic                       enc_edge_valid_o,
  input  logic                       enc_edge_ready_i,
  output mnc_edge_t                  enc_edge_o,
  input  logic                       enc_stop_i,
  output mnc_err_t                   err_o
);

  localparam int unsigned TableBase = Cfg.SchedWords - TableRegion;
  localparam int unsigned RamWidth = RamDataWidth + RamCheckWidth;
  localparam int unsigned TimerWidth = 6;
  localparam int unsigned ScrubEarly = 16;
  localparam int unsigned ScrubForce = 48;

  // image state, triplicated
  typedef struct packed {
    logic            ready;
    logic            load_err;
    mnc_sched_geom_t geom;
  } held_t;

  held_t held_q;
  held_t held_d;
  logic  held_en;
  logic  held_mismatch;

  mnc_tmr_reg #(
    .T(held_t)
  ) u_held (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (held_en),
    .d_i       (held_d),
    .q_o       (held_q),
    .mismatch_o(held_mismatch)
  );

  // loads, scrubber and repair flag, triplicated
  typedef struct packed {
    logic                  load_pending;
    logic [TimerWidth-1:0] scrub_timer;
    mnc_sched_addr_t       scrub_addr;
    logic                  repair_pending;
  } ctl_t;

  ctl_t ctl_q;
  ctl_t ctl_d;
  logic ctl_mismatch;

  // loader
  logic            load_pending_q;
  logic            load_start;
  logic            load_busy;
  logic            load_done;
  logic            load_fail;
  mnc_sched_geom_t load_geom;
  logic            load_wr_valid;
  mnc_sched_addr_t load_wr_addr;
  mnc_sched_data_t load_wr_data;
  logic            stream_active;
  logic            load_tmr_err;
  logic            load_wr_err;

  logic            enc_active;

  assign load_start = load_pending_q && !load_busy && !stream_active && !enc_active;

  mnc_sched_load #(
    .Cfg(Cfg)
  ) u_load (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .start_i         (load_start),
    .base_i          (ctrl_i.sched_base),
    .busy_o          (load_busy),
    .done_o          (load_done),
    .fail_o          (load_fail),
    .geom_o          (load_geom),
    .img_req_valid_o (img_req_valid_o),
    .img_req_ready_i (img_req_ready_i),
    .img_req_o       (img_req_o),
    .img_data_valid_i(img_data_valid_i),
    .img_data_ready_o(img_data_ready_o),
    .img_data_i      (img_data_i),
    .wr_valid_o      (load_wr_valid),
    .wr_addr_o       (load_wr_addr),
    .wr_data_o       (load_wr_data),
    .tmr_err_o       (load_tmr_err),
    .wr_err_o        (load_wr_err)
  );

  // one ram access a cycle
  typedef struct packed {
    logic stream;
    logic scrub;
    logic enc;
  } owner_t;

  owner_t          read_owner_q2;
  mnc_sched_addr_t read_addr_q2;
  mnc_sched_data_t read_data_q2;
  logic            read_parity_q2;
  logic            read_corrected_q2;
  logic            read_uncorrectable_q2;
  logic            read_any_q2;

  // decoder edge stream
  logic            stream_req;
  mnc_sched_addr_t stream_addr;
  logic            stream_grant;
  logic            stream_parity_err;
  logic            stream_lock_err;
  logic            stream_tmr_err;
  logic            stream_job;
  logic            uncorrectable_seen;
  logic            stream_fail;
  logic            read_job;
  logic            image_ready;

  logic [1:0][NumLayersWidth-1:0] num_layers;

  assign num_layers  = held_q.geom.num_layers;
  assign image_ready = held_q.ready && !load_pending_q;

  mnc_sched_lockstep #(
    .Cfg(Cfg)
  ) u_stream (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .image_ready_i     (image_ready),
    .num_layers_i      (num_layers),
    .fail_i            (stream_fail),
    .cmd_valid_i       (cmd_valid_i),
    .cmd_ready_o       (cmd_ready_o),
    .cmd_i             (cmd_i),
    .col_active_i      (col_active_i),
    .edge_valid_o      (edge_valid_o),
    .edge_ready_i      (edge_ready_i),
    .edge_o            (edge_o),
    .stop_i            (stop_i),
    .active_o          (stream_active),
    .job_o             (stream_job),
    .parity_err_o      (stream_parity_err),
    .lock_err_o        (stream_lock_err),
    .tmr_err_o         (stream_tmr_err),
    .rd_req_o          (stream_req),
    .rd_addr_o         (stream_addr),
    .rd_grant_i        (stream_grant),
    .rd_valid_i        (read_owner_q2.stream),
    .rd_data_i         (read_data_q2),
    .rd_uncorrectable_i(read_uncorrectable_q2)
  );

  // encoder edge stream, one pass over every layer
  logic            enc_req;
  mnc_sched_addr_t enc_addr;
  logic            enc_grant;
  logic            enc_parity_err;
  logic            enc_lock_err;
  logic            enc_tmr_err;
  logic            enc_job;

  if (Cfg.HasEncoder) begin : g_enc
    logic      pass_done_q;
    logic      inner_cmd_ready;
    logic      inner_edge_valid;
    mnc_edge_t inner_edge;
    logic      inner_stop;

    mnc_sched_cmd_t             pass_cmd;
    logic [1:0][NumColsMax-1:0] pass_col_active;

    always_comb begin
      pass_cmd        = enc_cmd_i;
      pass_cmd.dual   = 1'b0;
      pass_col_active = '1;
    end

    // the pass ends on its final edge or on an err edge, the stream is then closed. the
    // edges prefetched past the end are taken and dropped while stop flushes them.
    assign inner_stop       = pass_done_q || enc_stop_i;
    assign enc_cmd_ready_o  = inner_cmd_ready && !pass_done_q && !enc_stop_i;
    assign enc_edge_valid_o = inner_edge_valid && !pass_done_q;
    assign enc_edge_o       = inner_edge;

    mnc_sched_lockstep #(
      .Cfg(Cfg)
    ) u_enc_stream (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .image_ready_i     (image_ready),
      .num_layers_i      (num_layers),
      .fail_i            (stream_fail),
      .cmd_valid_i       (enc_cmd_valid_i && !pass_done_q && !enc_stop_i),
      .cmd_ready_o       (inner_cmd_ready),
      .cmd_i             (pass_cmd),
      .col_active_i      (pass_col_active),
      .edge_valid_o      (inner_edge_valid),
      .edge_ready_i      (enc_edge_ready_i || pass_done_q),
      .edge_o            (inner_edge),
      .stop_i            (inner_stop),
      .active_o          (enc_active),
      .job_o             (enc_job),
      .parity_err_o      (enc_parity_err),
      .lock_err_o        (enc_lock_err),
      .tmr_err_o         (enc_tmr_err),
      .rd_req_o          (enc_req),
      .rd_addr_o         (enc_addr),
      .rd_grant_i        (enc_grant),
      .rd_valid_i        (read_owner_q2.enc),
      .rd_data_i         (read_data_q2),
      .rd_uncorrectable_i(read_uncorrectable_q2)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pass_done_q <= 1'b0;
      end else if (pass_done_q) begin
        pass_done_q <= 1'b0;
      end else if (enc_edge_valid_o && enc_edge_ready_i && (inner_edge.iter_last || inner_edge.err)) begin
        pass_done_q <= 1'b1;
      end
    end
  end else begin : g_no_enc
    assign enc_cmd_ready_o  = 1'b0;
    assign enc_edge_valid_o = 1'b0;
    assign enc_edge_o       = '0;
    assign enc_active       = 1'b0;
    assign enc_job          = 1'b0;
    assign enc_parity_err   = 1'b0;
    assign enc_lock_err     = 1'b0;
    assign enc_tmr_err      = 1'b0;
    assign enc_req          = 1'b0;
    assign enc_addr         = '0;

    logic unused_enc;
    assign unused_enc = ^{enc_cmd_valid_i, enc_cmd_i, enc_edge_ready_i, enc_stop_i, enc_grant};
  end

  // scrubber walks the written words only
  logic                  scrub_active;
  logic [TimerWidth-1:0] scrub_timer_q;
  mnc_sched_addr_t       scrub_addr_q;

  assign load_pending_q = ctl_q.load_pending;
  assign scrub_timer_q  = ctl_q.scrub_timer;
  assign scrub_addr_q   = ctl_q.scrub_addr;
  mnc_sched_addr_t       scrub_next;
  logic                  scrub_want;
  logic                  scrub_force;
  logic                  scrub_grant;
  mnc_sched_addr_t       bg1_table_end;
  mnc_sched_addr_t       bg2_table_end;

  assign scrub_active = held_q.ready && !load_busy;
  assign scrub_want   = scrub_active && scrub_timer_q >= TimerWidth'(ScrubEarly);
  assign scrub_force  = scrub_active && scrub_timer_q >= TimerWidth'(ScrubForce);

  logic [1:0][NumLayersWidth-1:0] table_words;

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      table_words[b] = (num_layers[b] + NumLayersWidth'(EntriesPerWord - 1)) >> 2;
    end
    bg1_table_end = mnc_sched_addr_t'(TableBase) + mnc_sched_addr_t'(table_words[0]);
    bg2_table_end = mnc_sched_addr_t'(TableBase + TableWords) + mnc_sched_addr_t'(table_words[1]);
    scrub_next = scrub_addr_q + 1'b1;
    if (scrub_next == held_q.geom.edge_end) begin
      scrub_next = mnc_sched_addr_t'(TableBase);
    end else if (scrub_next == bg1_table_end) begin
      scrub_next = mnc_sched_addr_t'(TableBase + TableWords);
    end else if (scrub_next == bg2_table_end) begin
      scrub_next = '0;
    end
  end

  // Write-back of a corrected word. Address and data keep the parity they had on the read
  // path, and a repair that fails it is dropped, so an upset never writes a wrong word with good
  // check bits. The word keeps its single-bit error until the scrubber reads it again.
  logic            repair_pending_q;
  mnc_sched_addr_t repair_addr_q;
  logic            repair_addr_parity_q;
  mnc_sched_data_t repair_data_q;
  logic            repair_data_parity_q;
  logic            repair_ok;
  logic            repair_drop;

  assign repair_pending_q = ctl_q.repair_pending;
  assign repair_ok        = (^repair_addr_q == repair_addr_parity_q) &&
                            (^repair_data_q == repair_data_parity_q);
  assign repair_drop      = repair_pending_q && !load_wr_valid && !repair_ok;

  logic            ram_en;
  logic            ram_we;
  mnc_sched_addr_t ram_addr;
  mnc_sched_data_t ram_wdata;
  owner_t          read_owner;

  always_comb begin
    ram_en       = 1'b0;
    ram_we       = 1'b0;
    ram_addr     = stream_addr;
    ram_wdata    = repair_data_q;
    read_owner   = '0;
    stream_grant = 1'b0;
    enc_grant    = 1'b0;
    scrub_grant  = 1'b0;
    if (load_wr_valid) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = load_wr_addr;
      ram_wdata = load_wr_data;
    end else if (repair_pending_q && repair_ok) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = repair_addr_q;
    end else if (scrub_force) begin
      ram_en      = 1'b1;
      ram_addr    = scrub_addr_q;
      scrub_grant = 1'b1;
    end else if (stream_req) begin
      ram_en       = 1'b1;
      ram_addr     = stream_addr;
      stream_grant = 1'b1;
    end else if (scrub_want) begin
      ram_en      = 1'b1;
      ram_addr    = scrub_addr_q;
      scrub_grant = 1'b1;
    end else if (enc_req) begin
      ram_en    = 1'b1;
      ram_addr  = enc_addr;
      enc_grant = 1'b1;
    end
    read_owner.stream = stream_grant;
    read_owner.scrub  = scrub_grant;
    read_owner.enc    = enc_grant;
  end

  logic [RamCheckWidth-1:0] ram_check;
  logic [RamWidth-1:0]      ram_rdata;

  mnc_secded_enc #(
    .DataWidth(RamDataWidth)
  ) u_secded_enc (
    .data_i (ram_wdata),
    .check_o(ram_check)
  );

  mnc_ram_1rw #(
    .Width(RamWidth),
    .Depth(Cfg.SchedWords)
  ) u_ram (
    .clk_i  (clk_i),
    .en_i   (ram_en),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i({ram_check, ram_wdata}),
    .wmask_i(1'b1),
    .rdata_o(ram_rdata)
  );

  // read data corrected a cycle after the ram. the owners and flags are triplicated, the
  // address carries a parity bit for the repair
  typedef struct packed {
    owner_t owner_q1;
    owner_t owner_q2;
    logic   corrected_q2;
    logic   uncorrectable_q2;
  } read_ctl_t;

  read_ctl_t       read_ctl_q;
  read_ctl_t       read_ctl_d;
  logic            read_ctl_mismatch;
  mnc_sched_addr_t read_addr_q1;
  logic            read_addr_parity_q1;
  logic            read_addr_parity_q2;
  logic            read_addr_err;
  mnc_sched_data_t read_fixed;
  logic            read_corrected;
  logic            read_uncorrectable;

  mnc_secded_dec #(
    .DataWidth(RamDataWidth)
  ) u_secded_dec (
    .data_i         (ram_rdata[RamDataWidth-1:0]),
    .check_i        (ram_rdata[RamWidth-1:RamDataWidth]),
    .data_o         (read_fixed),
    .corrected_o    (read_corrected),
    .uncorrectable_o(read_uncorrectable)
  );

  always_ff @(posedge clk_i) begin
    read_addr_q1        <= ram_addr;
    read_addr_parity_q1 <= ^ram_addr;
    read_addr_q2        <= read_addr_q1;
    read_addr_parity_q2 <= read_addr_parity_q1;
    read_data_q2        <= read_fixed;
    read_parity_q2      <= ^read_fixed;
  end

  always_comb begin
    read_ctl_d                  = '0;
    read_ctl_d.owner_q1         = read_owner;
    read_ctl_d.owner_q2         = read_ctl_q.owner_q1;
    read_ctl_d.corrected_q2     = (read_ctl_q.owner_q1 != '0) && read_corrected;
    read_ctl_d.uncorrectable_q2 = (read_ctl_q.owner_q1 != '0) && read_uncorrectable;
  end

  mnc_tmr_reg #(
    .T(read_ctl_t)
  ) u_read_ctl (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (read_ctl_d),
    .q_o       (read_ctl_q),
    .mismatch_o(read_ctl_mismatch)
  );

  assign read_owner_q2         = read_ctl_q.owner_q2;
  assign read_corrected_q2     = read_ctl_q.corrected_q2;
  assign read_uncorrectable_q2 = read_ctl_q.uncorrectable_q2;
  assign read_addr_err         = read_any_q2 && (^read_addr_q2 != read_addr_parity_q2);

  assign read_any_q2        = read_owner_q2 != '0;
  assign uncorrectable_seen = read_any_q2 && read_uncorrectable_q2;

  // The corrected word waits a cycle in read_data_q2, where an upset would pass to both
  // copies of a stream alike. A parity bit over it fails the open streams a cycle later,
  // before the word's edges leave the shift stages.
  logic read_parity_err;
  logic data_parity_err_q;
  logic data_parity_job_q;

  assign read_parity_err = read_any_q2 && (^read_data_q2 != read_parity_q2);
  assign stream_fail     = uncorrectable_seen || data_parity_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_parity_err_q <= 1'b0;
      data_parity_job_q <= 1'b0;
    end else begin
      data_parity_err_q <= read_parity_err;
      data_parity_job_q <= read_job;
    end
  end

  // image state updates
  always_comb begin
    held_d  = held_q;
    held_en = 1'b0;
    if (load_start) begin
      held_d.ready    = 1'b0;
      held_d.load_err = 1'b0;
      held_en         = 1'b1;
    end else if (load_done) begin
      held_d.ready = 1'b1;
      held_d.geom  = load_geom;
      held_en      = 1'b1;
    end else if (load_fail) begin
      held_d.load_err = 1'b1;
      held_en         = 1'b1;
    end else if (uncorrectable_seen && held_q.ready) begin
      held_d.ready = 1'b0;
      held_en      = 1'b1;
    end
  end

  logic repair_take;

  assign repair_take = !load_start && !(repair_pending_q && !load_wr_valid) && read_any_q2 &&
                       read_corrected_q2 && held_q.ready && !read_parity_err && !read_addr_err;

  always_comb begin
    ctl_d = ctl_q;

    // a load, or a reload after an uncorrectable word, waits for the stream to end
    if (load_start) begin
      ctl_d.load_pending = 1'b0;
    end else if (load_i || (uncorrectable_seen && held_q.ready)) begin
      ctl_d.load_pending = 1'b1;
    end

    if (load_done || !scrub_active) begin
      ctl_d.scrub_timer = '0;
    end else if (scrub_grant) begin
      ctl_d.scrub_timer = '0;
    end else if (scrub_timer_q != '1) begin
      ctl_d.scrub_timer = scrub_timer_q + 1'b1;
    end
    if (load_done) begin
      ctl_d.scrub_addr = '0;
    end else if (scrub_grant) begin
      ctl_d.scrub_addr = scrub_next;
    end

    if (load_start) begin
      ctl_d.repair_pending = 1'b0;
    end else if (repair_pending_q && !load_wr_valid) begin
      ctl_d.repair_pending = 1'b0;
    end else if (repair_take) begin
      ctl_d.repair_pending = 1'b1;
    end
  end

  mnc_tmr_reg #(
    .T(ctl_t)
  ) u_ctl (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (ctl_d),
    .q_o       (ctl_q),
    .mismatch_o(ctl_mismatch)
  );

  always_ff @(posedge clk_i) begin
    if (repair_take) begin
      repair_addr_q        <= read_addr_q2;
      repair_addr_parity_q <= read_addr_parity_q2;
      repair_data_q        <= read_data_q2;
      repair_data_parity_q <= read_parity_q2;
    end
  end

  // busy covers the cycle of the result, so ready and load_err are valid when it falls
  assign busy_o     = load_busy || load_pending_q || load_done || load_fail;
  assign ready_o    = held_q.ready;
  assign load_err_o = held_q.load_err;

  // error events, one a cycle, charged to the job whose stream read the word. a scrub
  // read belongs to no job, so its error is charged to the open decoder stream it fails.
  always_comb begin
    read_job = stream_job;
    if (read_owner_q2.enc || (read_owner_q2.scrub && !stream_active && enc_active)) begin
      read_job = enc_job;
    end
  end

  // Events of one cycle beyond the reported one go into the more_ counts, charged to the same
  // job. Masked upsets of the triplicated registers and dropped repairs count as corrected.
  localparam int unsigned NumUncorr = 6;
  localparam int unsigned NumCorr = 8;

  logic [NumUncorr-1:0] uncorr_events;
  logic [NumCorr-1:0]   corr_events;
  logic                 report_uncorr;
  logic                 report_corr;
  mnc_err_t             err_d;

  function automatic logic [ErrCountWidth-1:0] more_count(logic [7:0] events, logic reported);
    int unsigned total;
    total = 0;
    for (int unsigned i = 0; i < 8; i++) begin
      total += 32'(events[i]);
    end
    if (reported) total -= 1;
    return (total >= (1 << ErrCountWidth)) ? '1 : ErrCountWidth'(total);
  endfunction

  assign uncorr_events = {uncorrectable_seen, data_parity_err_q, stream_lock_err, enc_lock_err,
                          stream_parity_err, enc_parity_err};
  assign corr_events   = {read_any_q2 && read_corrected_q2, held_mismatch, ctl_mismatch,
                          read_ctl_mismatch, stream_tmr_err, enc_tmr_err, load_tmr_err,
                          repair_drop || load_wr_err};
  // a masked upset belongs to no read, so it is charged like a scrub read
  logic tmr_job;

  assign tmr_job       = stream_active ? stream_job : (enc_active && enc_job);
  assign report_uncorr = |uncorr_events;
  assign report_corr   = !report_uncorr && |corr_events;

  always_comb begin
    err_d = '0;
    if (uncorrectable_seen) begin
      err_d.valid         = 1'b1;
      err_d.job           = read_job;
      err_d.uncorrectable = 1'b1;
      err_d.kind          = FaultSchedErr;
    end else if (data_parity_err_q) begin
      err_d.valid         = 1'b1;
      err_d.job           = data_parity_job_q;
      err_d.uncorrectable = 1'b1;
      err_d.kind          = FaultParity;
    end else if (stream_lock_err || enc_lock_err) begin
      err_d.valid         = 1'b1;
      err_d.job           = stream_lock_err ? stream_job : enc_job;
      err_d.uncorrectable = 1'b1;
      err_d.kind          = FaultTmr;
    end else if (stream_parity_err || enc_parity_err) begin
      err_d.valid         = 1'b1;
      err_d.job           = stream_parity_err ? stream_job : enc_job;
      err_d.uncorrectable = 1'b1;
      err_d.kind          = FaultParity;
    end else if (read_any_q2 && read_corrected_q2) begin
      err_d.valid     = 1'b1;
      err_d.job       = read_job;
      err_d.corrected = 1'b1;
      err_d.kind      = FaultSchedErr;
    end else if (repair_drop || load_wr_err) begin
      err_d.valid     = 1'b1;
      err_d.job       = read_job;
      err_d.corrected = 1'b1;
      err_d.kind      = FaultParity;
    end else if (|corr_events) begin
      err_d.valid     = 1'b1;
      err_d.job       = tmr_job;
      err_d.corrected = 1'b1;
      err_d.kind      = FaultTmr;
    end
    err_d.more_uncorrectable = more_count(8'(uncorr_events), report_uncorr);
    err_d.more_corrected     = more_count(8'(corr_events), report_corr);
  end

  mnc_err_reg u_err_reg (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (err_d),
    .q_o   (err_o)
  );

  // the rest of the register state belongs to other units
  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl_i.enable, ctrl_i.overlap, ctrl_i.dual_en, ctrl_i.cfg_ok,
                         ctrl_i.retry_limit, ctrl_i.wdog_limit, ctrl_i.alpha, ctrl_i.thresh};

`ifndef SYNTHESIS
  logic [TimerWidth:0] since_scrub_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_scrub_q <= '0;
    end else if (scrub_grant || !scrub_active) begin
      since_scrub_q <= '0;
    end else if (since_scrub_q != '1) begin
      since_scrub_q <= since_scrub_q + 1'b1;
    end
  end

  a_scrub_period :
  assert property (@(posedge clk_i) disable iff (!rst_ni) since_scrub_q < (TimerWidth + 1)'(64));
  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {stream_grant, scrub_grant, enc_grant, ram_we}
  ));
  a_load_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_wr_valid |-> !stream_active && !held_q.ready);
  a_img_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    img_req_valid_o && !img_req_ready_i |=> img_req_valid_o);

  // edges held off, from a running stream and from one that failed
  c_edge_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    edge_valid_o && !edge_ready_i && !edge_o.err);
  c_edge_held_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    edge_valid_o && !edge_ready_i && edge_o.err);
  c_enc_edge_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    enc_edge_valid_o && !enc_edge_ready_i && !enc_edge_o.err);
  c_enc_edge_held_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    enc_edge_valid_o && !enc_edge_ready_i && enc_edge_o.err);
`endif

endmodule
