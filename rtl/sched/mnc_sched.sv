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

  assign load_start = load_pending_q && !load_busy && !stream_active;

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
    .wr_data_o       (load_wr_data)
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
  logic            read_corrected_q2;
  logic            read_uncorrectable_q2;
  logic            read_any_q2;

  // edge stream
  logic            stream_req;
  mnc_sched_addr_t stream_addr;
  logic            stream_grant;
  logic            stream_parity_err;
  logic            uncorrectable_seen;

  logic [1:0][NumLayersWidth-1:0] num_layers;

  assign num_layers = held_q.geom.num_layers;

  mnc_sched_stream #(
    .Cfg(Cfg)
  ) u_stream (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .image_ready_i     (held_q.ready && !load_pending_q),
    .num_layers_i      (num_layers),
    .fail_i            (uncorrectable_seen),
    .cmd_valid_i       (cmd_valid_i),
    .cmd_ready_o       (cmd_ready_o),
    .cmd_i             (cmd_i),
    .col_active_i      (col_active_i),
    .edge_valid_o      (edge_valid_o),
    .edge_ready_i      (edge_ready_i),
    .edge_o            (edge_o),
    .stop_i            (stop_i),
    .active_o          (stream_active),
    .parity_err_o      (stream_parity_err),
    .rd_req_o          (stream_req),
    .rd_addr_o         (stream_addr),
    .rd_grant_i        (stream_grant),
    .rd_valid_i        (read_owner_q2.stream),
    .rd_data_i         (read_data_q2),
    .rd_uncorrectable_i(read_uncorrectable_q2)
  );

  // scrubber walks the written words only
  logic                  scrub_active;
  logic [TimerWidth-1:0] scrub_timer_q;
  mnc_sched_addr_t       scrub_addr_q;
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

  // write-back of a corrected word
  logic            repair_pending_q;
  mnc_sched_addr_t repair_addr_q;
  mnc_sched_data_t repair_data_q;

  // the encoder read port joins here, below the decoder. the decode-only build has none.
  logic enc_req;

  assign enc_req = 1'b0;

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
    scrub_grant  = 1'b0;
    if (load_wr_valid) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = load_wr_addr;
      ram_wdata = load_wr_data;
    end else if (repair_pending_q) begin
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
    end else if (enc_req) begin
      ram_en = 1'b1;
    end else if (scrub_want) begin
      ram_en      = 1'b1;
      ram_addr    = scrub_addr_q;
      scrub_grant = 1'b1;
    end
    read_owner.stream = stream_grant;
    read_owner.scrub  = scrub_grant;
    read_owner.enc    = ram_en && !ram_we && !stream_grant && !scrub_grant;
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

  // read data corrected a cycle after the ram
  owner_t          read_owner_q1;
  mnc_sched_addr_t read_addr_q1;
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
    read_addr_q1 <= ram_addr;
    read_addr_q2 <= read_addr_q1;
    read_data_q2 <= read_fixed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_owner_q1         <= '0;
      read_owner_q2         <= '0;
      read_corrected_q2     <= 1'b0;
      read_uncorrectable_q2 <= 1'b0;
    end else begin
      read_owner_q1         <= read_owner;
      read_owner_q2         <= read_owner_q1;
      read_corrected_q2     <= (read_owner_q1 != '0) && read_corrected;
      read_uncorrectable_q2 <= (read_owner_q1 != '0) && read_uncorrectable;
    end
  end

  assign read_any_q2        = read_owner_q2 != '0;
  assign uncorrectable_seen = read_any_q2 && read_uncorrectable_q2;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_pending_q   <= 1'b0;
      scrub_timer_q    <= '0;
      scrub_addr_q     <= '0;
      repair_pending_q <= 1'b0;
      repair_addr_q    <= '0;
      repair_data_q    <= '0;
    end else begin
      // a load, or a reload after an uncorrectable word, waits for the stream to end
      if (load_start) begin
        load_pending_q <= 1'b0;
      end else if (load_i || (uncorrectable_seen && held_q.ready)) begin
        load_pending_q <= 1'b1;
      end

      if (load_done || !scrub_active) begin
        scrub_timer_q <= '0;
      end else if (scrub_grant) begin
        scrub_timer_q <= '0;
      end else if (scrub_timer_q != '1) begin
        scrub_timer_q <= scrub_timer_q + 1'b1;
      end
      if (load_done) begin
        scrub_addr_q <= '0;
      end else if (scrub_grant) begin
        scrub_addr_q <= scrub_next;
      end

      if (load_start) begin
        repair_pending_q <= 1'b0;
      end else if (repair_pending_q && !load_wr_valid) begin
        repair_pending_q <= 1'b0;
      end else if (read_any_q2 && read_corrected_q2 && held_q.ready) begin
        repair_pending_q <= 1'b1;
        repair_addr_q    <= read_addr_q2;
        repair_data_q    <= read_data_q2;
      end
    end
  end

  // busy covers the cycle of the result, so ready and load_err are valid when it falls
  assign busy_o     = load_busy || load_pending_q || load_done || load_fail;
  assign ready_o    = held_q.ready;
  assign load_err_o = held_q.load_err;

  // error events, one a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o <= '0;
      if (uncorrectable_seen) begin
        err_o.valid         <= 1'b1;
        err_o.uncorrectable <= 1'b1;
        err_o.kind          <= FaultSchedErr;
      end else if (stream_parity_err) begin
        err_o.valid         <= 1'b1;
        err_o.uncorrectable <= 1'b1;
        err_o.kind          <= FaultParity;
      end else if (read_any_q2 && read_corrected_q2) begin
        err_o.valid     <= 1'b1;
        err_o.corrected <= 1'b1;
        err_o.kind      <= FaultSchedErr;
      end else if (held_mismatch) begin
        err_o.valid     <= 1'b1;
        err_o.corrected <= 1'b1;
        err_o.kind      <= FaultTmr;
      end
    end
  end

  // the rest of the register state belongs to other units
  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl_i.enable, ctrl_i.overlap, ctrl_i.dual_en, ctrl_i.cfg_ok,
                         ctrl_i.retry_limit, ctrl_i.wdog_limit, ctrl_i.alpha, ctrl_i.thresh,
                         read_owner_q2.enc};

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
      {stream_grant, scrub_grant, read_owner.enc, ram_we}
  ));
  a_load_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_wr_valid |-> !stream_active && !held_q.ready);
  a_img_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    img_req_valid_o && !img_req_ready_i |=> img_req_valid_o);
`endif

endmodule
