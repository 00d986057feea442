module mnc_crc_extract
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  localparam int unsigned WordWidth = AxiDataWidth,
  localparam int unsigned WordCountWidth = $clog2(WordWidth)
) (
  input  logic clk_i,
  input  logic rst_ni,

  // pass parameters, taken with start
  input  logic                      start_i,
  input  logic                      abort_i,
  input  logic                      buf_i,
  input  logic                      half_i,
  input  logic [ZcWidth-1:0]        zc_i,
  input  logic [KWidth-1:0]         len_i,
  input  logic                      flush_i,
  input  logic                      sink_ready_i,
  input  logic [WordWidth-1:0]      residue_i,
  input  logic [WordCountWidth-1:0] residue_count_i,
  output logic                      busy_o,
  output logic                      tmr_mismatch_o,
  output logic                      parity_o,
  output logic [WordWidth-1:0]      residue_o,
  output logic [WordCountWidth-1:0] residue_count_o,

  // buffer read port
  output logic                rd_en_o,
  output logic                rd_buf_o,
  output logic [ColWidth-1:0] rd_col_o,
  input  logic [Cfg.ZMax-1:0] rd_data_i,
  input  logic [1:0]          rd_corrected_i,
  input  logic [1:0]          rd_uncorrectable_i,
  output logic [1:0]          corrected_o,
  output logic [1:0]          uncorrectable_o,

  // packed words
  output logic                 word_valid_o,
  input  logic                 word_ready_i,
  output logic [WordWidth-1:0] word_o
);

  localparam int unsigned HalfWidth = Cfg.ZMax / 2;
  localparam int unsigned AccWidth = WordWidth + Cfg.ZMax;
  localparam int unsigned CountWidth = $clog2(AccWidth + 1);

  // pass control
  typedef struct packed {
    logic                  active;
    logic                  buf_sel;
    logic                  half;
    logic [ZcWidth-1:0]    zc;
    logic                  flush;
    logic                  sink_ready;
    logic [ColWidth-1:0]   col;
    logic [KWidth-1:0]     issue_left;
    logic [KWidth-1:0]     pending;
    logic                  read_valid;
    logic [ZcWidth-1:0]    read_take;
    logic                  lanes_valid;
    logic [ZcWidth-1:0]    lanes_take;
    logic [CountWidth-1:0] count;
  } control_t;

  control_t              ctl_q;
  control_t              ctl_d;

  logic                  active_q;
  logic                  buf_q;
  logic                  half_q;
  logic [ZcWidth-1:0]    zc_q;
  logic                  flush_q;
  logic                  sink_ready_q;
  logic [ColWidth-1:0]   col_q;
  logic [KWidth-1:0]     issue_left_q;
  logic [KWidth-1:0]     pending_q;
  logic                  read_valid_q;
  logic [ZcWidth-1:0]    read_take_q;
  logic                  lanes_valid_q;
  logic [ZcWidth-1:0]    lanes_take_q;
  logic [Cfg.ZMax-1:0]   lanes_q;
  logic                  lanes_parity_q;
  logic                  parity_q;
  logic [AccWidth-1:0]   acc_q;
  logic [CountWidth-1:0] count_q;

  logic                  finish;
  logic                  word_avail;
  logic                  emit;
  logic [CountWidth-1:0] count_after;
  logic [AccWidth-1:0]   acc_after;
  logic                  consume;
  logic                  read_advance;
  logic [ZcWidth-1:0]    issue_take;
  logic [1:0]            halves_used;
  logic [Cfg.ZMax-1:0]   lanes_selected;
  logic [Cfg.ZMax-1:0]   lanes_masked;
  logic [WordWidth-1:0]  residue_masked;

  // word output
  assign finish = active_q && pending_q == '0 &&
                  (flush_q ? count_q == '0 : count_q < CountWidth'(WordWidth));
  assign word_avail = active_q && (count_q >= CountWidth'(WordWidth) ||
                                   (flush_q && pending_q == '0 && count_q != '0));
  assign word_valid_o = word_avail;
  assign word_o = acc_q[WordWidth-1:0];
  assign emit = word_avail && (sink_ready_q || word_ready_i);

  always_comb begin
    count_after = count_q;
    acc_after   = acc_q;
    if (emit) begin
      count_after = (count_q >= CountWidth'(WordWidth)) ? count_q - CountWidth'(WordWidth) : '0;
      acc_after   = acc_q >> WordWidth;
    end
  end

  // Append a column only while fewer than one word is held. The fill level
  // after a word then equals the low bits of the registered level, so the
  // shifter takes those directly and stays off the subtractor.
  assign consume = lanes_valid_q && (count_q < CountWidth'(WordWidth) ||
                                     (emit && 32'(count_q) < 2 * WordWidth));
  assign read_advance = read_valid_q && (!lanes_valid_q || consume);

  // column read
  assign issue_take = (issue_left_q < KWidth'(zc_q)) ? ZcWidth'(issue_left_q) : zc_q;
  assign rd_en_o = active_q && issue_left_q != '0 && (!read_valid_q || read_advance);
  assign rd_buf_o = buf_q;
  assign rd_col_o = col_q;

  // lanes of this block
  assign lanes_selected = half_q ? Cfg.ZMax'(rd_data_i[Cfg.ZMax-1:HalfWidth]) : rd_data_i;

  always_comb begin
    for (int unsigned i = 0; i < Cfg.ZMax; i++) begin
      lanes_masked[i] = lanes_selected[i] && ZcWidth'(i) < read_take_q;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < WordWidth; i++) begin
      residue_masked[i] = residue_i[i] && WordCountWidth'(i) < residue_count_i;
    end
  end

  always_comb begin
    if (half_q) begin
      halves_used = 2'b10;
    end else if (zc_q > ZcWidth'(HalfWidth)) begin
      halves_used = 2'b11;
    end else begin
      halves_used = 2'b01;
    end
  end

  assign corrected_o     = read_advance ? rd_corrected_i & halves_used : '0;
  assign uncorrectable_o = read_advance ? rd_uncorrectable_i & halves_used : '0;

  // control, triplicated so an upset cannot stall or stretch a pass
  assign active_q      = ctl_q.active;
  assign buf_q         = ctl_q.buf_sel;
  assign half_q        = ctl_q.half;
  assign zc_q          = ctl_q.zc;
  assign flush_q       = ctl_q.flush;
  assign sink_ready_q  = ctl_q.sink_ready;
  assign col_q         = ctl_q.col;
  assign issue_left_q  = ctl_q.issue_left;
  assign pending_q     = ctl_q.pending;
  assign read_valid_q  = ctl_q.read_valid;
  assign read_take_q   = ctl_q.read_take;
  assign lanes_valid_q = ctl_q.lanes_valid;
  assign lanes_take_q  = ctl_q.lanes_take;
  assign count_q       = ctl_q.count;

  always_comb begin
    ctl_d = ctl_q;

    if (abort_i) begin
      ctl_d.active      = 1'b0;
      ctl_d.read_valid  = 1'b0;
      ctl_d.lanes_valid = 1'b0;
    end else if (start_i) begin
      ctl_d.active      = 1'b1;
      ctl_d.buf_sel     = buf_i;
      ctl_d.half        = half_i;
      ctl_d.zc          = zc_i;
      ctl_d.flush       = flush_i;
      ctl_d.sink_ready  = sink_ready_i;
      ctl_d.col         = '0;
      ctl_d.issue_left  = len_i;
      ctl_d.pending     = len_i;
      ctl_d.count       = CountWidth'(residue_count_i);
      ctl_d.read_valid  = 1'b0;
      ctl_d.lanes_valid = 1'b0;
    end else begin
      if (finish) begin
        ctl_d.active = 1'b0;
      end

      if (rd_en_o) begin
        ctl_d.col        = col_q + 1'b1;
        ctl_d.issue_left = issue_left_q - KWidth'(issue_take);
        ctl_d.read_take  = issue_take;
        ctl_d.read_valid = 1'b1;
      end else if (read_advance) begin
        ctl_d.read_valid = 1'b0;
      end

      if (read_advance) begin
        ctl_d.lanes_take  = read_take_q;
        ctl_d.lanes_valid = 1'b1;
      end else if (consume) begin
        ctl_d.lanes_valid = 1'b0;
      end

      if (consume) begin
        ctl_d.pending = pending_q - KWidth'(lanes_take_q);
      end
      ctl_d.count = count_after + (consume ? CountWidth'(lanes_take_q) : '0);
    end
  end

  mnc_tmr_reg #(
    .T(control_t)
  ) u_control_tmr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (ctl_d),
    .q_o       (ctl_q),
    .mismatch_o(tmr_mismatch_o)
  );

  // column and accumulator data
  // Parity of every bit taken into the pass, from the residue and from the
  // corrected columns, to be compared with the parity of the words sent.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_q <= 1'b0;
    end else if (start_i) begin
      parity_q <= ^residue_masked;
    end else if (consume) begin
      parity_q <= parity_q ^ lanes_parity_q;
    end
  end

  assign parity_o = parity_q;

  always_ff @(posedge clk_i) begin
    if (read_advance) begin
      lanes_parity_q <= ^lanes_masked;
    end
    if (start_i) begin
      acc_q <= AccWidth'(residue_masked);
    end else begin
      acc_q <= acc_after | (consume ? AccWidth'(lanes_q) << count_q[WordCountWidth-1:0] : '0);
    end
    if (read_advance) begin
      lanes_q <= lanes_masked;
    end
  end

  assign busy_o          = active_q;
  assign residue_o       = acc_q[WordWidth-1:0];
  assign residue_count_o = count_q[WordCountWidth-1:0];

  // verilog_format: off
`ifndef SYNTHESIS
  a_no_overflow: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q |-> count_q <= CountWidth'(AccWidth));
  a_take_nonzero: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_en_o |-> issue_take != '0);
  a_start_idle: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> !active_q);
  a_start_len: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> len_i != '0 && zc_i != '0);
  a_half_fits: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && half_i |-> zc_i <= ZcWidth'(HalfWidth));
  a_word_stable: assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    word_valid_o && !emit |=> word_valid_o && $stable(word_o));
  a_append_fits: assert property (@(posedge clk_i) disable iff (!rst_ni)
    consume |-> count_after == CountWidth'(count_q[WordCountWidth-1:0]));
  a_pending_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q |-> pending_q >= issue_left_q);
`endif
// verilog_format: on

endmodule
