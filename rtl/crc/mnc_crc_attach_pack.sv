module mnc_crc_attach_pack
  import mnc_pkg::*;
#(
  parameter int unsigned ZMax = 384,
  parameter type col_t = mnc_col_t,
  localparam int unsigned WordWidth = AxiDataWidth,
  localparam int unsigned SkipWidth = $clog2(WordWidth)
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 start_i,
  input  logic                 job_i,
  input  logic [CbWidth-1:0]   cb_i,
  input  logic [ZcWidth-1:0]   zc_i,
  input  logic [ColWidth-1:0]  kb_i,
  input  logic [SkipWidth-1:0] skip_i,
  input  logic                 drop_i,
  input  logic                 err_i,
  input  logic                 in_parity_i,
  input  logic                 word_valid_i,
  output logic                 word_ready_o,
  input  logic [WordWidth-1:0] word_i,
  output logic                 info_valid_o,
  input  logic                 info_ready_i,
  output col_t                 info_col_o,
  output logic [ZMax-1:0]      info_bits_o,
  output logic                 finished_o,
  output logic                 parity_fail_o,
  output logic                 tmr_mismatch_o
);

  localparam int unsigned AccWidth = ZMax + WordWidth;
  localparam int unsigned FillWidth = $clog2(AccWidth + 1);

  // the fill less the next consume is kept beside the fill, so the position of a word
  // appended behind a consume needs no subtraction
  typedef struct packed {
    logic [FillWidth-1:0] fill;
    logic [FillWidth-1:0] fill_left;
    logic [ColWidth-1:0]  col;
    logic                 skip;
    logic                 finished;
    logic                 out_valid;
    logic [ColWidth-1:0]  out_col;
    logic                 out_last;
  } pack_ctl_t;

  pack_ctl_t            ctl_q;
  pack_ctl_t            ctl_d;
  logic [AccWidth-1:0]  acc_q;
  logic [AccWidth-1:0]  acc_d;
  logic [ZMax-1:0]      bits_q;
  logic                 out_parity_q;
  logic [ZMax-1:0]      lane_mask;
  logic                 out_fire;
  logic                 out_free;
  logic                 do_skip;
  logic                 emit_due;
  logic                 do_emit;
  logic                 consumed;
  logic [FillWidth-1:0] consume;
  logic                 room_skip;
  logic                 room_emit;
  logic                 take_consumed;
  logic                 take_kept;
  logic [AccWidth-1:0]  acc_consumed;
  logic [AccWidth-1:0]  acc_kept;
  logic                 take;
  logic                 mismatch;

  always_comb begin
    for (int unsigned j = 0; j < ZMax; j++) begin
      lane_mask[j] = ZcWidth'(j) < zc_i;
    end
  end

  // consume then append
  assign out_fire = ctl_q.out_valid && info_ready_i;
  assign out_free = !ctl_q.out_valid || out_fire;
  assign do_skip  = ctl_q.skip && ctl_q.fill >= FillWidth'(skip_i);
  assign emit_due = !ctl_q.skip && !ctl_q.finished && ctl_q.fill >= FillWidth'(zc_i) && !drop_i;
  assign do_emit  = emit_due && out_free;
  assign consumed = do_skip || do_emit;

  // The room, take and accumulator after a skip or an emit are formed beside those with
  // nothing consumed, from registers and the word alone. A block skips only before its first
  // emit, so the skip flag picks the consume. The fill compares and the output handshake,
  // which comes late through the encoder's intake, only select at the end, and the word read
  // of the beat buffer waits on the take.
  assign consume       = ctl_q.skip ? FillWidth'(skip_i) : FillWidth'(zc_i);
  assign room_skip     = ctl_q.fill <= FillWidth'(ZMax) + FillWidth'(skip_i);
  assign room_emit     = ctl_q.fill <= FillWidth'(ZMax) + FillWidth'(zc_i);
  assign take_consumed = word_valid_i && !ctl_q.finished && !drop_i &&
      (ctl_q.skip ? room_skip : room_emit);
  assign take_kept     = word_valid_i && !ctl_q.finished && !drop_i &&
      ctl_q.fill <= FillWidth'(ZMax);
  assign acc_consumed  = (acc_q >> consume) |
      (take_consumed ? (AccWidth'(word_i) << ctl_q.fill_left) : '0);
  assign acc_kept      = acc_q | (take_kept ? (AccWidth'(word_i) << ctl_q.fill) : '0);

  assign take         = consumed ? take_consumed : take_kept;
  assign acc_d        = consumed ? acc_consumed : acc_kept;
  assign word_ready_o = take;

  always_comb begin
    ctl_d = ctl_q;
    if (start_i) begin
      ctl_d           = '0;
      ctl_d.skip      = skip_i != '0;
      ctl_d.fill_left = '0 - ((skip_i != '0) ? FillWidth'(skip_i) : FillWidth'(zc_i));
    end else begin
      // after a consume the next one is an emit
      if (consumed) begin
        ctl_d.fill      = ctl_q.fill_left + (take_consumed ? FillWidth'(WordWidth) : '0);
        ctl_d.fill_left = ctl_q.fill_left - FillWidth'(zc_i) +
            (take_consumed ? FillWidth'(WordWidth) : '0);
      end else begin
        ctl_d.fill      = ctl_q.fill + (take_kept ? FillWidth'(WordWidth) : '0);
        ctl_d.fill_left = ctl_q.fill_left + (take_kept ? FillWidth'(WordWidth) : '0);
      end
      if (do_skip) begin
        ctl_d.skip = 1'b0;
      end
      if (out_fire || drop_i) begin
        ctl_d.out_valid = 1'b0;
      end
      if (do_emit) begin
        ctl_d.out_valid = 1'b1;
        ctl_d.out_col   = ctl_q.col;
        ctl_d.out_last  = ctl_q.col == kb_i - 1'b1;
        ctl_d.col       = ctl_q.col + 1'b1;
        ctl_d.finished  = ctl_q.col == kb_i - 1'b1;
      end
    end
  end

  mnc_tmr_reg #(
    .T(pack_ctl_t)
  ) u_control_tmr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (ctl_d),
    .q_o       (ctl_q),
    .mismatch_o(tmr_mismatch_o)
  );

  // data path, covered by the block parity
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q        <= '0;
      bits_q       <= '0;
      out_parity_q <= 1'b0;
    end else if (start_i) begin
      acc_q        <= '0;
      out_parity_q <= 1'b0;
    end else begin
      acc_q <= acc_d;
      if (do_emit) begin
        bits_q <= acc_q[ZMax-1:0] & lane_mask;
      end
      if (out_fire) begin
        out_parity_q <= out_parity_q ^ (^bits_q);
      end
    end
  end

  // every bit that entered the block must have left it by the last column, because the
  // words past the block are zero. The check reads the output register itself, so an
  // upset there is caught before the column is taken.
  assign mismatch = in_parity_i ^ out_parity_q ^ (^bits_q);

  assign info_valid_o  = ctl_q.out_valid && !drop_i;
  assign info_bits_o   = bits_q;
  assign finished_o    = ctl_q.finished && !ctl_q.out_valid;
  assign parity_fail_o = out_fire && ctl_q.out_last && mismatch;

  always_comb begin
    info_col_o      = '0;
    info_col_o.job  = job_i;
    info_col_o.cb   = cb_i;
    info_col_o.col  = ctl_q.out_col;
    info_col_o.last = ctl_q.out_last;
    info_col_o.err  = err_i || (ctl_q.out_last && mismatch);
  end

`ifndef SYNTHESIS
  a_one_consume: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(do_skip && emit_due));
  a_fill_left: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !drop_i |-> ctl_q.fill_left == ctl_q.fill - consume);
`endif

endmodule
