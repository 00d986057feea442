(* keep_hierarchy *)
module mnc_ratmatch_fill
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgCodec,
  parameter type col_t = mnc_col_t,
  parameter int unsigned WordAddrWidth = 8,
  localparam int unsigned ZMax = Cfg.ZMax,
  localparam int unsigned WordWidth = 128
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,

  // block geometry, stable for three cycles before enable_i rises and while it is high
  input  logic                     enable_i,
  input  logic                     bg_i,
  input  logic [ZcWidth-1:0]       zc_i,
  input  logic [NcbWidth-1:0]      info_end_i,
  input  logic [NcbWidth-1:0]      ncb_i,

  // codeword columns 2 and up
  input  logic                     cw_valid_i,
  output logic                     cw_ready_o,
  // verilator lint_off UNUSEDSIGNAL
  // job and block are checked by the caller
  input  col_t                     cw_col_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [ZMax-1:0]          cw_bits_i,

  // packed circular buffer words, fillers and bits past Ncb left out
  output logic                     wr_en_o,
  output logic [WordAddrWidth-1:0] wr_word_o,
  output logic [WordWidth-1:0]     wr_data_o,

  // whole block in the buffer
  output logic                     filled_o,
  output logic                     bad_o,
  output logic [NcbWidth-1:0]      length_o
);

  localparam int unsigned AccWidth = ZMax + WordWidth;
  localparam int unsigned CountWidth = $clog2(AccWidth + 1);
  localparam int unsigned TakeWidth = $clog2(ZMax + 1);

  logic [AccWidth-1:0]      acc_q;
  logic [CountWidth-1:0]    count_q;
  logic [WordAddrWidth-1:0] word_q;
  logic [ZcWidth-1:0]       zc_q;
  logic [ColWidth-1:0]      info_cols_q;
  logic [NcbWidth-1:0]      info_end_q;
  logic [NcbWidth-1:0]      ncb_q;
  logic [NcbWidth-1:0]      second_info_left_q;
  logic [NcbWidth-1:0]      second_ncb_left_q;
  logic [TakeWidth-1:0]     second_take_q;
  logic [ColWidth-1:0]      col_q;
  logic [NcbWidth-1:0]      info_left_q;
  logic [NcbWidth-1:0]      ncb_left_q;
  logic [TakeWidth-1:0]     take_q;
  logic [TakeWidth-1:0]     first_take_q;
  logic [NcbWidth-1:0]      length_q;
  logic                     cols_done_q;
  logic                     filled_q;
  logic                     bad_q;

  // valid prefix of a column, fillers sit at the end of the information part
  function automatic logic [TakeWidth-1:0] take_of(logic is_info, logic [NcbWidth-1:0] info_left,
                                                   logic [NcbWidth-1:0] ncb_left,
                                                   logic [ZcWidth-1:0] zc);
    logic [TakeWidth-1:0] result;
    result = TakeWidth'(zc);
    if (is_info && info_left < NcbWidth'(zc)) begin
      result = TakeWidth'(info_left);
    end
    if (ncb_left < NcbWidth'(result)) begin
      result = TakeWidth'(ncb_left);
    end
    return result;
  endfunction

  function automatic logic [NcbWidth-1:0] less_zc(logic [NcbWidth-1:0] left,
                                                  logic [ZcWidth-1:0] zc);
    return (left > NcbWidth'(zc)) ? left - NcbWidth'(zc) : '0;
  endfunction

  logic [ColWidth-1:0]      load_info_cols;
  logic [TakeWidth-1:0]     load_take;
  logic                     restart;
  logic [ZMax-1:0]          take_mask;
  logic [ZMax-1:0]          first_mask;
  logic                     emit;
  logic [CountWidth-1:0]    count_kept;
  logic                     col_fire;
  logic                     flush;
  logic [AccWidth-1:0]      acc_kept;
  logic [AccWidth-1:0]      acc_append;
  logic [AccWidth-1:0]      acc_restart;
  logic [AccWidth-1:0]      acc_next;
  logic [CountWidth-1:0]    count_append;
  logic [CountWidth-1:0]    count_next;
  logic [NcbWidth-1:0]      length_append;
  logic [ColWidth-1:0]      next_col;
  logic [NcbWidth-1:0]      next_info_left;
  logic [NcbWidth-1:0]      next_ncb_left;
  logic [TakeWidth-1:0]     next_take;
  logic [NcbWidth-1:0]      load_second_info_left;
  logic [NcbWidth-1:0]      load_second_ncb_left;
  logic [TakeWidth-1:0]     load_second_take;

  assign load_info_cols = bg_i ? ColWidth'(InfoColsBg2) : ColWidth'(InfoColsBg1);
  assign load_take      = take_of(1'b1, info_end_q, ncb_q, zc_q);

  // one word out a cycle, a column in once fewer than a word's bits wait
  assign emit       = count_q >= CountWidth'(WordWidth) || (flush && count_q != '0);
  assign count_kept = emit ? ((count_q >= CountWidth'(WordWidth)) ?
      count_q - CountWidth'(WordWidth) : '0) : count_q;
  assign cw_ready_o = enable_i && !cols_done_q && count_kept < CountWidth'(WordWidth);
  assign col_fire   = cw_valid_i && cw_ready_o;
  assign flush      = cols_done_q && !filled_q;

  // a delivery that starts again at column 2 replaces the block
  assign restart = col_fire && cw_col_i.col == ColWidth'(2) && (count_q != '0 || word_q != '0);

  always_comb begin
    for (int unsigned j = 0; j < ZMax; j++) begin
      take_mask[j]  = TakeWidth'(j) < take_q;
      first_mask[j] = TakeWidth'(j) < first_take_q;
    end
  end

  // The outcomes of an appended column, a restart and no column are each formed from
  // registers and the column bits alone. The handshake and the restart arrive late from the
  // voted control and the encoder's output fifo, so they only select at the end.
  assign acc_kept      = emit ? (acc_q >> WordWidth) : acc_q;
  assign acc_append    = acc_kept | (AccWidth'(cw_bits_i & take_mask) << count_kept);
  assign acc_restart   = AccWidth'(cw_bits_i & first_mask);
  assign count_append  = count_kept + CountWidth'(take_q);
  assign length_append = length_q + NcbWidth'(take_q);

  always_comb begin
    acc_next   = acc_kept;
    count_next = count_kept;
    if (restart) begin
      acc_next   = acc_restart;
      count_next = CountWidth'(first_take_q);
    end else if (col_fire) begin
      acc_next   = acc_append;
      count_next = count_append;
    end
  end

  // The take of the next column is formed a cycle ahead from registers alone, and the state
  // after column 2 of a fresh fill is kept from the load, so a late restart only selects. The
  // next take compares the present counts with twice Zc instead of the reduced counts with Zc.
  // The reduced counts keep their order, so the subtractions run beside the compares.
  logic [NcbWidth-1:0] twice_zc;
  logic                next_is_info;
  logic                info_short;
  logic                ncb_short;
  logic                info_first;

  always_comb begin
    next_info_left = (col_q < info_cols_q) ? less_zc(info_left_q, zc_q) : info_left_q;
    next_ncb_left  = less_zc(ncb_left_q, zc_q);
    next_col       = col_q + ColWidth'(1);
    twice_zc       = NcbWidth'(zc_q) << 1;
    next_is_info   = next_col < info_cols_q;
    info_short     = next_is_info && info_left_q < twice_zc;
    ncb_short      = ncb_left_q < twice_zc;
    info_first     = info_left_q < ncb_left_q;
    if (info_short && (!ncb_short || info_first)) begin
      next_take = TakeWidth'(next_info_left);
    end else if (ncb_short) begin
      next_take = TakeWidth'(next_ncb_left);
    end else begin
      next_take = TakeWidth'(zc_q);
    end
  end

  assign load_second_info_left = less_zc(info_end_q, zc_q);
  assign load_second_ncb_left  = less_zc(ncb_q, zc_q);
  assign load_second_take      = take_of(ColWidth'(3) < info_cols_q, second_info_left_q,
                                         second_ncb_left_q, zc_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q        <= '0;
      count_q      <= '0;
      word_q       <= '0;
      zc_q         <= '0;
      info_cols_q  <= '0;
      info_end_q         <= '0;
      ncb_q              <= '0;
      second_info_left_q <= '0;
      second_ncb_left_q  <= '0;
      second_take_q      <= '0;
      col_q        <= '0;
      info_left_q  <= '0;
      ncb_left_q   <= '0;
      take_q       <= '0;
      first_take_q <= '0;
      length_q     <= '0;
      cols_done_q  <= 1'b0;
      filled_q     <= 1'b0;
      bad_q        <= 1'b0;
    end else if (!enable_i) begin
      acc_q        <= '0;
      count_q      <= '0;
      word_q       <= '0;
      // the load takes three steps: inputs, then the first take and the counts after
      // column 2, then the take of column 3 from those counts
      zc_q         <= zc_i;
      info_cols_q  <= load_info_cols;
      info_end_q   <= info_end_i;
      ncb_q        <= ncb_i;
      second_info_left_q <= load_second_info_left;
      second_ncb_left_q  <= load_second_ncb_left;
      second_take_q      <= load_second_take;
      col_q        <= ColWidth'(2);
      info_left_q  <= info_end_q;
      ncb_left_q   <= ncb_q;
      take_q       <= load_take;
      first_take_q <= load_take;
      length_q     <= '0;
      cols_done_q  <= 1'b0;
      filled_q     <= 1'b0;
      bad_q        <= 1'b0;
    end else begin
      if (emit && !restart) begin
        word_q <= word_q + WordAddrWidth'(1);
      end else if (restart) begin
        word_q <= '0;
      end
      acc_q   <= acc_next;
      count_q <= count_next;
      if (col_fire) begin
        col_q       <= restart ? ColWidth'(3) : next_col;
        info_left_q <= restart ? second_info_left_q : next_info_left;
        ncb_left_q  <= restart ? second_ncb_left_q : next_ncb_left;
        take_q      <= restart ? second_take_q : next_take;
        length_q    <= restart ? NcbWidth'(first_take_q) : length_append;
        cols_done_q <= cw_col_i.last;
        if (cw_col_i.err) begin
          bad_q <= 1'b1;
        end else if (restart) begin
          bad_q <= 1'b0;
        end
      end
      if (flush && count_kept == '0) begin
        filled_q <= 1'b1;
      end
    end
  end

  assign wr_en_o   = enable_i && emit;
  assign wr_word_o = word_q;
  assign wr_data_o = acc_q[WordWidth-1:0];
  assign filled_o  = filled_q;
  assign bad_o     = bad_q;
  assign length_o  = length_q;

`ifndef SYNTHESIS
  a_next_take: assert property (@(posedge clk_i) disable iff (!rst_ni)
    enable_i |-> next_take == take_of(next_is_info, next_info_left, next_ncb_left, zc_q));
  a_load_settled: assert property (@(posedge clk_i) disable iff (!rst_ni)
    enable_i |-> second_take_q == load_second_take);
  a_count_fits: assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q <= CountWidth'(AccWidth));
  a_col_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
    col_fire && !restart |-> cw_col_i.col == col_q);
  a_last_col: assert property (@(posedge clk_i) disable iff (!rst_ni)
    col_fire && cw_col_i.last |-> cw_col_i.col == (info_cols_q == ColWidth'(InfoColsBg2) ?
      ColWidth'(ColsBg2 - 1) : ColWidth'(ColsBg1 - 1)));
`endif

endmodule
