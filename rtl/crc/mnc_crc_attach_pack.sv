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

  typedef struct packed {
    logic [FillWidth-1:0] fill;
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
  logic                 do_emit;
  logic [FillWidth-1:0] consume;
  logic [FillWidth-1:0] fill_left;
  logic                 take;
  logic                 room;
  logic                 mismatch;

  always_comb begin
    for (int unsigned j = 0; j < ZMax; j++) begin
      lane_mask[j] = ZcWidth'(j) < zc_i;
    end
  end

  // consume then append
  assign out_fire     = ctl_q.out_valid && info_ready_i;
  assign out_free     = !ctl_q.out_valid || out_fire;
  assign do_skip      = ctl_q.skip && ctl_q.fill >= FillWidth'(skip_i);
  assign do_emit      = !ctl_q.skip && !ctl_q.finished && ctl_q.fill >= FillWidth'(zc_i) &&
                        out_free && !drop_i;
  assign consume      = do_skip ? FillWidth'(skip_i) : (do_emit ? FillWidth'(zc_i) : '0);
  assign fill_left    = ctl_q.fill - consume;

  // room for a word after this cycle's consume, compared ahead of the consume select because
  // the word read of the beat buffer waits on it
  always_comb begin
    if (do_skip) begin
      room = ctl_q.fill <= FillWidth'(ZMax) + FillWidth'(skip_i);
    end else if (do_emit) begin
      room = ctl_q.fill <= FillWidth'(ZMax) + FillWidth'(zc_i);
    end else begin
      room = ctl_q.fill <= FillWidth'(ZMax);
    end
  end

  assign take         = word_valid_i && !ctl_q.finished && room && !drop_i;
  assign word_ready_o = take;

  always_comb begin
    acc_d = acc_q >> consume;
    if (take) begin
      acc_d = acc_d | (AccWidth'(word_i) << fill_left);
    end
  end

  always_comb begin
    ctl_d = ctl_q;
    if (start_i) begin
      ctl_d          = '0;
      ctl_d.skip     = skip_i != '0;
    end else begin
      ctl_d.fill = fill_left + (take ? FillWidth'(WordWidth) : '0);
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

endmodule
