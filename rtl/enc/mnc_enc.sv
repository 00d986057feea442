module mnc_enc
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgCodec,
  parameter type cmd_t = mnc_blk_cmd_t,
  parameter type done_t = mnc_load_done_t,
  parameter type col_t = mnc_col_t,
  parameter type sched_cmd_t = mnc_sched_cmd_t,
  parameter type edge_t = mnc_edge_t,
  localparam int unsigned ZMax = Cfg.ZMax
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  // block commands from job control
  input  logic              cmd_valid_i,
  output logic              cmd_ready_o,
  // verilator lint_off UNUSEDSIGNAL
  // the command is shared by every stage, and this one reads only a few fields
  input  cmd_t              cmd_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic              done_valid_o,
  input  logic              done_ready_i,
  output done_t             done_o,

  // information columns from the crc stage
  input  logic              info_valid_i,
  output logic              info_ready_o,
  input  col_t              info_col_i,
  input  logic [ZMax-1:0]   info_bits_i,

  // checked codeword columns to the rate matcher
  output logic              cw_valid_o,
  input  logic              cw_ready_i,
  output col_t              cw_col_o,
  output logic [ZMax-1:0]   cw_bits_o,

  // schedule passes
  output logic              sched_cmd_valid_o,
  input  logic              sched_cmd_ready_i,
  output sched_cmd_t        sched_cmd_o,
  input  logic              edge_valid_i,
  output logic              edge_ready_o,
  input  edge_t             edge_i,

  input  logic [1:0]        abort_job_i,
  output logic [1:0]        idle_job_o,
  output mnc_err_t          err_o
);

  localparam int unsigned NumBufs = 2;
  localparam int unsigned NumSegs = (ZMax % 128 == 0) ? ZMax / 128 : 1;
  localparam int unsigned SegWidth = ZMax / NumSegs;
  localparam int unsigned SegCheck = secded_check_width(SegWidth);
  localparam int unsigned SegHamming = SegCheck - 1;
  localparam int unsigned WordWidth = ZMax + NumSegs * SegCheck;

  typedef enum logic [2:0] {
    BufFree,
    BufLoading,
    BufLoaded,
    BufEncoding,
    BufSending,
    BufSent
  } buf_state_e;

  typedef struct packed {
    buf_state_e         state;
    logic               job;
    logic [CbWidth-1:0] cb;
  } buf_entry_t;

  typedef logic [ZMax-1:0] col_bits_t;

  // buffer table, voted
  buf_entry_t [NumBufs-1:0] entry;
  buf_entry_t [NumBufs-1:0] entry_next;
  logic       [NumBufs-1:0] entry_en;
  logic       [NumBufs-1:0] entry_mismatch;

  for (genvar b = 0; b < NumBufs; b++) begin : g_table
    mnc_tmr_reg #(
      .T(buf_entry_t)
    ) u_entry (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (entry_en[b]),
      .d_i       (entry_next[b]),
      .q_o       (entry[b]),
      .mismatch_o(entry_mismatch[b])
    );
  end

  // control registers, voted
  typedef struct packed {
    logic               done_valid;
    done_t              done;
    logic               core_buf;
    logic               out_buf;
    logic               core_bg;
    logic [NumBufs-1:0] rd_en;
    logic [1:0]         abort_job;
    logic               awake;
  } control_t;

  control_t control;
  control_t control_next;
  logic     control_mismatch;

  mnc_tmr_reg #(
    .T(control_t)
  ) u_control (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (control_next),
    .q_o       (control),
    .mismatch_o(control_mismatch)
  );

  logic [1:0]         abort_q;
  logic               awake_q;
  logic               done_valid_q;
  done_t              done_q;
  logic               core_buf_q;
  logic               out_buf_q;
  logic               core_bg_q;
  logic [NumBufs-1:0] rd_en_q;
  logic [NumBufs-1:0] buf_rd_en;

  assign abort_q      = control.abort_job;
  assign awake_q      = control.awake;
  assign done_valid_q = control.done_valid;
  assign done_q       = control.done;
  assign core_buf_q   = control.core_buf;
  assign out_buf_q    = control.out_buf;
  assign core_bg_q    = control.core_bg;
  assign rd_en_q      = control.rd_en;

  // engines
  logic                core_start;
  logic                core_idle;
  logic                core_result_valid;
  logic                core_result_ready;
  mnc_stage_e          core_status;
  mnc_fault_e          core_kind;
  logic                core_rd_en;
  logic [ColWidth-1:0] core_rd_col;
  logic                core_wr_en;
  logic [ColWidth-1:0] core_wr_col;
  col_bits_t           core_wr_data;
  logic                out_start;
  logic                out_idle;
  logic                out_finish_valid;
  logic                out_finish_ready;
  logic                out_lost;
  mnc_fault_e          out_kind;
  logic                out_fifo_error;
  logic                out_header_error;
  logic                out_bits_error;
  logic                out_control_mismatch;
  logic                out_rd_en;
  logic [ColWidth-1:0] out_rd_col;
  col_bits_t           [NumBufs-1:0] rd_data;
  logic [NumBufs-1:0][NumSegs-1:0]   rd_parity;
  logic                [NumBufs-1:0] rd_corrected;
  logic                [NumBufs-1:0] rd_uncorrectable;

  // information column intake
  logic                load_any;
  logic                load_buf;
  logic                free_any;
  logic                free_buf;
  logic                info_drop;
  logic                info_fire;
  logic                info_store;

  always_comb begin
    load_any = 1'b0;
    load_buf = 1'b0;
    free_any = 1'b0;
    free_buf = 1'b0;
    for (int b = NumBufs - 1; b >= 0; b--) begin
      if (entry[b].state == BufLoading) begin
        load_any = 1'b1;
        load_buf = 1'(b);
      end
      if (entry[b].state == BufFree) begin
        free_any = 1'b1;
        free_buf = 1'(b);
      end
    end
  end

  assign info_drop    = abort_q[info_col_i.job];
  assign info_ready_o = info_valid_i && awake_q &&
      (info_drop || (info_col_i.col == '0 ? (free_any && !load_any) : load_any));
  assign info_fire    = info_valid_i && info_ready_o;
  assign info_store   = info_fire && !info_drop;

  // command intake, a loaded block first and then a sent one to be delivered again
  logic [NumBufs-1:0] cmd_match;
  logic [NumBufs-1:0] sent_match;
  logic               cmd_buf;
  logic               sent_buf;
  logic               cmd_drop;
  logic               cmd_fire;
  logic               resend_ok;
  logic               resend_start;

  always_comb begin
    cmd_buf  = 1'b0;
    sent_buf = 1'b0;
    for (int b = 0; b < NumBufs; b++) begin
      cmd_match[b] = entry[b].state == BufLoaded && entry[b].job == cmd_i.job &&
          entry[b].cb == cmd_i.cb;
      sent_match[b] = entry[b].state == BufSent && entry[b].job == cmd_i.job &&
          entry[b].cb == cmd_i.cb;
    end
    if (!cmd_match[0]) begin
      cmd_buf = 1'b1;
    end
    if (!sent_match[0]) begin
      sent_buf = 1'b1;
    end
  end

  assign resend_ok    = cmd_match == '0 && sent_match != '0 && out_idle && !core_result_valid;
  assign cmd_drop     = abort_q[cmd_i.job];
  assign cmd_ready_o  = cmd_valid_i && awake_q &&
      (cmd_drop || (core_idle && cmd_match != '0) || resend_ok);
  assign cmd_fire     = cmd_valid_i && cmd_ready_o;
  assign core_start   = cmd_fire && !cmd_drop && cmd_match != '0;
  assign resend_start = cmd_fire && !cmd_drop && cmd_match == '0;

  // done record, the finished delivery ahead of a failed encode
  logic  core_drop;
  logic  out_drop;
  logic  out_to_done;
  logic  core_to_done;
  logic  core_to_out;

  assign core_drop = abort_q[entry[core_buf_q].job];
  assign out_drop  = abort_q[entry[out_buf_q].job];

  assign out_to_done      = out_finish_valid && !out_drop && !done_valid_q;
  assign out_finish_ready = out_finish_valid && (out_drop || !done_valid_q);
  assign core_to_out      = core_result_valid && !core_drop && core_status == StageOk && out_idle;
  assign core_to_done     = core_result_valid && !core_drop && core_status != StageOk &&
      !done_valid_q && !out_finish_valid;
  assign core_result_ready = core_result_valid && (core_drop || core_to_out || core_to_done);
  assign out_start         = core_to_out || resend_start;

  // control updates
  always_comb begin
    control_next           = control;
    control_next.abort_job = abort_job_i;
    // inputs are refused in reset and in the first cycle after it
    control_next.awake     = 1'b1;
    control_next.rd_en     = buf_rd_en;
    if (done_valid_o && done_ready_i) begin
      control_next.done_valid = 1'b0;
    end
    if (out_to_done) begin
      control_next.done_valid  = 1'b1;
      control_next.done        = '0;
      control_next.done.job    = entry[out_buf_q].job;
      control_next.done.cb     = entry[out_buf_q].cb;
      control_next.done.status = out_lost ? StageRetry : StageOk;
      control_next.done.kind   = out_kind;
    end else if (core_to_done) begin
      control_next.done_valid  = 1'b1;
      control_next.done        = '0;
      control_next.done.job    = entry[core_buf_q].job;
      control_next.done.cb     = entry[core_buf_q].cb;
      control_next.done.status = core_status;
      control_next.done.kind   = core_kind;
    end
    if (core_start) begin
      control_next.core_buf = cmd_buf;
      control_next.core_bg  = cmd_i.bg;
    end
    if (resend_start) begin
      control_next.out_buf = sent_buf;
    end else if (out_start) begin
      control_next.out_buf = core_buf_q;
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o       = done_q;

  // table updates
  always_comb begin
    entry_next = entry;
    entry_en   = '0;
    // a sent block is kept until the next command, which either asks for it again or
    // shows that the rate matcher has finished with it
    for (int b = 0; b < NumBufs; b++) begin
      if (entry[b].state inside {BufLoading, BufLoaded, BufSent} && abort_q[entry[b].job]) begin
        entry_next[b].state = BufFree;
        entry_en[b]         = 1'b1;
      end
      if (entry[b].state == BufSent && (core_start || (resend_start && sent_buf != 1'(b)))) begin
        entry_next[b].state = BufFree;
        entry_en[b]         = 1'b1;
      end
    end
    // a delivery whose last column carries err is dropped, and the crc stage sends it again
    if (info_store && info_col_i.col == '0) begin
      entry_next[free_buf].state = !info_col_i.last ? BufLoading
                                 : info_col_i.err ? BufFree : BufLoaded;
      entry_next[free_buf].job   = info_col_i.job;
      entry_next[free_buf].cb    = info_col_i.cb;
      entry_en[free_buf]         = 1'b1;
    end else if (info_store && info_col_i.last) begin
      entry_next[load_buf].state = info_col_i.err ? BufFree : BufLoaded;
      entry_en[load_buf]         = 1'b1;
    end
    if (core_start) begin
      entry_next[cmd_buf].state = BufEncoding;
      entry_en[cmd_buf]         = 1'b1;
    end
    if (resend_start) begin
      entry_next[sent_buf].state = BufSending;
      entry_en[sent_buf]         = 1'b1;
    end
    if (core_result_ready) begin
      entry_next[core_buf_q].state = core_drop ? BufFree : core_to_out ? BufSending : BufLoaded;
      entry_en[core_buf_q]         = 1'b1;
    end
    if (out_finish_ready) begin
      entry_next[out_buf_q].state = out_drop ? BufFree : out_lost ? BufLoaded : BufSent;
      entry_en[out_buf_q]         = 1'b1;
    end
  end

  mnc_enc_core #(
    .Cfg        (Cfg),
    .sched_cmd_t(sched_cmd_t),
    .edge_t     (edge_t)
  ) u_core (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .start_i           (core_start),
    .start_job_i       (cmd_i.job),
    .start_bg_i        (cmd_i.bg),
    .start_zc_i        (cmd_i.zc),
    .idle_o            (core_idle),
    .result_valid_o    (core_result_valid),
    .result_ready_i    (core_result_ready),
    .result_status_o   (core_status),
    .result_kind_o     (core_kind),
    .sched_cmd_valid_o (sched_cmd_valid_o),
    .sched_cmd_ready_i (sched_cmd_ready_i),
    .sched_cmd_o       (sched_cmd_o),
    .edge_valid_i      (edge_valid_i),
    .edge_ready_o      (edge_ready_o),
    .edge_i            (edge_i),
    .rd_en_o           (core_rd_en),
    .rd_col_o          (core_rd_col),
    .rd_data_i         (rd_data[core_buf_q]),
    .rd_uncorrectable_i(rd_uncorrectable[core_buf_q]),
    .wr_en_o           (core_wr_en),
    .wr_col_o          (core_wr_col),
    .wr_data_o         (core_wr_data)
  );

  mnc_enc_out #(
    .Cfg    (Cfg),
    .col_t  (col_t),
    .NumSegs(NumSegs)
  ) u_out (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .start_i           (out_start),
    .start_job_i       (resend_start ? entry[sent_buf].job : entry[core_buf_q].job),
    .start_cb_i        (resend_start ? entry[sent_buf].cb : entry[core_buf_q].cb),
    .start_bg_i        (resend_start ? cmd_i.bg : core_bg_q),
    .idle_o            (out_idle),
    .finish_valid_o    (out_finish_valid),
    .finish_ready_i    (out_finish_ready),
    .finish_lost_o     (out_lost),
    .finish_kind_o     (out_kind),
    .fifo_error_o      (out_fifo_error),
    .header_error_o    (out_header_error),
    .bits_error_o      (out_bits_error),
    .control_mismatch_o(out_control_mismatch),
    .rd_en_o           (out_rd_en),
    .rd_col_o          (out_rd_col),
    .rd_data_i         (rd_data[out_buf_q]),
    .rd_parity_i       (rd_parity[out_buf_q]),
    .rd_uncorrectable_i(rd_uncorrectable[out_buf_q]),
    .cw_valid_o        (cw_valid_o),
    .cw_ready_i        (cw_ready_i),
    .cw_col_o          (cw_col_o),
    .cw_bits_o         (cw_bits_o)
  );

  // write check bits, one encoder bank for the intake and one for the parity writes
  logic [NumSegs*SegCheck-1:0] info_check;
  logic [NumSegs*SegCheck-1:0] parity_check;

  for (genvar s = 0; s < NumSegs; s++) begin : g_wr_ecc
    mnc_secded_enc #(
      .DataWidth(SegWidth)
    ) u_info_ecc (
      .data_i (info_bits_i[s*SegWidth+:SegWidth]),
      .check_o(info_check[s*SegCheck+:SegCheck])
    );

    mnc_secded_enc #(
      .DataWidth(SegWidth)
    ) u_parity_ecc (
      .data_i (core_wr_data[s*SegWidth+:SegWidth]),
      .check_o(parity_check[s*SegCheck+:SegCheck])
    );
  end

  // codeword buffers
  // a single flipped data bit has its position as syndrome, never zero or a power of two
  function automatic logic data_position(logic [SegHamming-1:0] syndrome);
    return syndrome != '0 && (syndrome & (syndrome - 1'b1)) != '0 &&
        32'(syndrome) <= SegWidth + SegHamming;
  endfunction

  for (genvar b = 0; b < NumBufs; b++) begin : g_buf
    logic                 wr_en;
    logic [ColWidth-1:0]  wr_addr;
    logic [WordWidth-1:0] wr_word;
    logic                 rd_en;
    logic [ColWidth-1:0]  rd_addr;
    logic [WordWidth-1:0] rd_word;
    logic [NumSegs-1:0]   seg_corrected;
    logic [NumSegs-1:0]   seg_uncorrectable;

    always_comb begin
      wr_en   = 1'b0;
      wr_addr = '0;
      wr_word = '0;
      if (info_store && (info_col_i.col == '0 ? free_buf : load_buf) == 1'(b)) begin
        wr_en   = 1'b1;
        wr_addr = info_col_i.col;
        wr_word = {info_check, info_bits_i};
      end else if (core_wr_en && core_buf_q == 1'(b)) begin
        wr_en   = 1'b1;
        wr_addr = core_wr_col;
        wr_word = {parity_check, core_wr_data};
      end
      rd_en   = 1'b0;
      rd_addr = '0;
      if (core_rd_en && core_buf_q == 1'(b)) begin
        rd_en   = 1'b1;
        rd_addr = core_rd_col;
      end else if (out_rd_en && out_buf_q == 1'(b)) begin
        rd_en   = 1'b1;
        rd_addr = out_rd_col;
      end
    end

    mnc_ram_1r1w #(
      .Width(WordWidth),
      .Depth(NumColsMax)
    ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_word),
      .wr_mask_i(1'b1),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_word)
    );

    for (genvar s = 0; s < NumSegs; s++) begin : g_rd_ecc
      logic [SegCheck-1:0]   check;
      // only the hamming bits of the recomputed check go into the syndrome
      /* verilator lint_off UNUSEDSIGNAL */
      logic [SegCheck-1:0]   recheck;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [SegHamming-1:0] syndrome;

      assign check = rd_word[ZMax+s*SegCheck+:SegCheck];

      mnc_secded_dec #(
        .DataWidth(SegWidth)
      ) u_ecc (
        .data_i         (rd_word[s*SegWidth+:SegWidth]),
        .check_i        (check),
        .data_o         (rd_data[b][s*SegWidth+:SegWidth]),
        .corrected_o    (seg_corrected[s]),
        .uncorrectable_o(seg_uncorrectable[s])
      );

      mnc_secded_enc #(
        .DataWidth(SegWidth)
      ) u_recheck (
        .data_i (rd_word[s*SegWidth+:SegWidth]),
        .check_o(recheck)
      );

      // The parity of the corrected segment is the parity of the stored check bits, inverted
      // when the decoder saw an odd error that it did not fix in the data. It is formed from
      // the syndrome beside the correction, because a tree over the corrected bits would
      // lengthen the buffer read into the output fifo by about 2 ns.
      assign syndrome        = recheck[SegHamming-1:0] ^ check[SegHamming-1:0];
      assign rd_parity[b][s] = (^check) ^ (seg_corrected[s] && !data_position(syndrome));

`ifndef SYNTHESIS
      a_read_parity: assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_en_q[b] |-> rd_parity[b][s] == ^rd_data[b][s*SegWidth+:SegWidth]);
`endif
    end

    assign rd_corrected[b]     = rd_en_q[b] && seg_corrected != '0;
    assign rd_uncorrectable[b] = rd_en_q[b] && seg_uncorrectable != '0;
    assign buf_rd_en[b]        = rd_en;
  end

  // error events, merged into one a cycle
  // An output fifo error or a withheld beat counts as corrected beside the voting mismatches,
  // because the block is sent again whole from its buffer or the fifo held nothing. A beat
  // sent marked for its bits counts as uncorrectable, because the block is encoded again.
  logic               control_upset;
  logic               lost_event;
  logic [NumBufs-1:0] buf_event;

  assign control_upset = entry_mismatch != '0 || control_mismatch || out_fifo_error ||
      out_control_mismatch;
  assign lost_event    = rd_uncorrectable != '0 || out_bits_error;
  assign buf_event     = rd_corrected | rd_uncorrectable | entry_mismatch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o               <= '0;
      err_o.valid         <= rd_corrected != '0 || lost_event || control_upset || out_header_error;
      err_o.corrected     <= rd_corrected != '0 || control_upset || out_header_error;
      err_o.uncorrectable <= lost_event;
      err_o.kind          <= rd_uncorrectable != '0 ? FaultEccUncorr :
          out_bits_error || out_header_error ? FaultParity :
          control_upset && rd_corrected == '0 ? FaultTmr : FaultNone;
      err_o.job           <= buf_event[0] ? entry[0].job :
          buf_event[1] ? entry[1].job : entry[out_buf_q].job;
    end
  end

  // idle per job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_job_o <= '1;
    end else begin
      // a kept block is left out, because nothing waits on it and an abort frees it
      for (int j = 0; j < 2; j++) begin
        idle_job_o[j] <= !(done_valid_q && done_q.job == 1'(j));
        for (int b = 0; b < NumBufs; b++) begin
          if (!(entry[b].state inside {BufFree, BufSent}) && entry[b].job == 1'(j)) begin
            idle_job_o[j] <= 1'b0;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_done_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && !done_ready_i |=> done_valid_o && $stable(done_o));
  a_write_one_source: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(info_store && core_wr_en && (info_col_i.col == '0 ? free_buf : load_buf) == core_buf_q));
  a_read_one_source: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(core_rd_en && out_rd_en && core_buf_q == out_buf_q));
  a_core_owns_buffer: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !core_idle && !core_start |-> entry[core_buf_q].state == BufEncoding);
  a_out_owns_buffer: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !out_idle && !out_start |-> entry[out_buf_q].state == BufSending);
  a_info_in_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
    info_store && info_col_i.col != '0 |-> entry[load_buf].job == info_col_i.job &&
      entry[load_buf].cb == info_col_i.cb);
  a_parity_col: assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_wr_en |-> core_wr_col >= ColWidth'(InfoColsBg2) && core_wr_col < ColWidth'(NumColsMax));
  // never a codeword column of a block whose check has not passed
  a_cw_checked: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cw_valid_o |-> !out_idle);
  a_one_sent: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(sent_match[0] && sent_match[1]));
`endif

endmodule
