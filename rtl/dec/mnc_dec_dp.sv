module mnc_dec_dp
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  parameter int unsigned PosWidth = 5,
  parameter int unsigned CountWidth = 8,
  localparam int unsigned ZMax = Cfg.ZMax,
  localparam int unsigned ValueWidth = Cfg.PWidth,
  localparam int unsigned DataWidth = ZMax * ValueWidth,
  localparam int unsigned ChBits = ZMax * Cfg.ChWidth,
  localparam int unsigned QAddrWidth = $clog2(Cfg.QFifoDepth),
  localparam int unsigned EdgeWidth = $clog2(EdgesBg1)
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic [ZcWidth-1:0]             zc_i,
  input  logic                           dual_i,
  // P read
  input  logic                           p_rd_en_i,
  input  logic [ColWidth-1:0]            p_rd_col_i,
  // source select into the shifter
  input  logic                           shift_valid_i,
  input  logic [1:0]                     src_p_i,
  input  logic [1:0]                     src_ch_i,
  input  logic [1:0]                     src_fwd_i,
  input  logic                           fwd_now_i,
  input  logic [ChBits-1:0]              ch_data_i,
  output logic [1:0]                     p_par_err_o,
  output logic [DataWidth-1:0]           shift_data_o,
  // old record
  input  logic                           rec_rd_en_i,
  input  logic [LayerWidth-1:0]          rec_rd_layer_i,
  input  logic [EdgeWidth-1:0]           sign_rd_edge_i,
  input  logic [1:0]                     old_valid_i,
  input  logic [PosWidth-1:0]            old_pos_i,
  input  logic                           rec_hold_i,
  output logic [1:0]                     rec_par_err_o,
  // check-node update
  input  logic                           cnu_valid_i,
  input  logic                           cnu_first_i,
  input  logic [PosWidth-1:0]            cnu_pos_i,
  input  logic [DataWidth-1:0]           shift_data_i,
  input  logic                           q_valid_i,
  output logic [ZMax-1:0]                hd_bits_o,
  input  logic                           q_push_i,
  input  logic [QAddrWidth-1:0]          q_push_addr_i,
  // normalization
  input  logic                           norm_i,
  input  logic [1:0][AlphaWidth-1:0]     alpha_i,
  input  logic [1:0]                     rec_we_i,
  input  logic [LayerWidth-1:0]          rec_wr_layer_i,
  // write
  input  logic                           q_pop_i,
  input  logic [QAddrWidth-1:0]          q_pop_addr_i,
  input  logic                           wr_valid_i,
  input  logic                           wr_first_i,
  input  logic [PosWidth-1:0]            wr_pos_i,
  input  logic [ColWidth-1:0]            wr_col_i,
  input  logic                           wr_ext_i,
  input  logic [EdgeWidth-1:0]           wr_edge_i,
  input  logic [1:0]                     wr_we_i,
  input  logic                           wr_residue_i,
  output logic                           q_par_err_o,
  // residue
  input  logic                           res_shift_valid_i,
  input  logic [ShiftWidth-1:0]          res_rot_i,
  input  logic                           res_wr_en_i,
  input  logic [QAddrWidth-1:0]          res_wr_addr_i,
  input  logic                           res_rd_en_i,
  input  logic [QAddrWidth-1:0]          res_rd_addr_i,
  output logic [1:0]                     res_par_err_o,
  output logic [1:0]                     flip_o,
  output logic [1:0][CountWidth-1:0]     fail_count_o,
  output logic [1:0]                     ext_fail_o,
  output logic                           check_err_o
);

  localparam int unsigned Half = ZMax / 2;
  localparam int unsigned MagWidth = Cfg.MsgMagWidth;
  localparam int unsigned RecWidth = 2 * MagWidth + PosWidth;
  localparam int unsigned QWidth = ValueWidth + 2;
  localparam logic [MagWidth-1:0] MagMax = '1;
  localparam int signed ValueMax = 2 ** (ValueWidth - 1) - 1;

  // message arithmetic
  localparam int unsigned AlphaMax = 2 ** AlphaWidth - 1;
  localparam int unsigned OffsetScaled = Cfg.MsgOffset << AlphaWidth;
  localparam int unsigned ProductMax = (2 ** MagWidth - 1) * AlphaMax;
  localparam int unsigned ScaledWidth =
      $clog2(((ProductMax > OffsetScaled) ? ProductMax : OffsetScaled) + 1) + 1;
  localparam int unsigned MsgMax =
      ((ProductMax >> AlphaWidth) > Cfg.MsgOffset) ? (ProductMax >> AlphaWidth) - Cfg.MsgOffset : 0;
  localparam int unsigned ResMax = 2 * MsgMax;
  localparam int unsigned SumMax = ValueMax + 3 * MsgMax;
  localparam int unsigned SumWidth = $clog2(SumMax + 1) + 1;

  // parity groups in bits
  localparam int unsigned PGroup = 8 * ValueWidth;
  localparam int unsigned RecGroup = 4 * RecWidth;
  localparam int unsigned SignGroup = 16;
  localparam int unsigned QGroup = 8 * QWidth;

  localparam int unsigned PHalfData = Half * ValueWidth;
  localparam int unsigned PHalfPar = PHalfData / PGroup;
  localparam int unsigned PSeg = PHalfData + PHalfPar;
  localparam int unsigned RecHalfData = Half * RecWidth;
  localparam int unsigned RecHalfPar = RecHalfData / RecGroup;
  localparam int unsigned RecSeg = RecHalfData + RecHalfPar;
  localparam int unsigned SignHalfPar = Half / SignGroup;
  localparam int unsigned SignSeg = Half + SignHalfPar;
  localparam int unsigned QData = ZMax * QWidth;
  localparam int unsigned QPar = QData / QGroup;
  localparam int unsigned ResWidth = $clog2(ResMax + 1) + 1;
  localparam int unsigned ResElem = ResWidth + 1;
  localparam int unsigned ResGroup = 8 * ResElem;
  localparam int unsigned ResHalfData = Half * ResElem;
  localparam int unsigned ResHalfPar = ResHalfData / ResGroup;
  localparam int unsigned ResSeg = ResHalfData + ResHalfPar;

  typedef logic signed [ValueWidth-1:0] value_t;
  typedef logic signed [Cfg.ChWidth-1:0] channel_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic [MagWidth-1:0] mag_t;
  typedef logic [PosWidth-1:0] pos_t;
  typedef logic signed [ResWidth-1:0] res_t;
  typedef logic [ScaledWidth-1:0] scaled_t;
  typedef logic [AlphaWidth-1:0] alpha_t;

  function automatic value_t saturate(sum_t x);
    if (x > sum_t'(ValueMax)) begin
      return value_t'(ValueMax);
    end else if (x < -sum_t'(ValueMax)) begin
      return value_t'(-ValueMax);
    end
    return value_t'(x);
  endfunction

  function automatic mag_t magnitude(value_t x);
    sum_t size = x[ValueWidth-1] ? -sum_t'(x) : sum_t'(x);
    return (size > sum_t'(MagMax)) ? MagMax : mag_t'(size);
  endfunction

  // Adders on the paths into the P write and the Q registers are prefix trees written out, because
  // synthesis maps a plus to a ripple adder where its estimate of the layout sees time to spare.
  localparam int unsigned FastWidth = (SumWidth > ScaledWidth) ? SumWidth : ScaledWidth;

  typedef logic [FastWidth-1:0] fast_t;

  function automatic fast_t fast_add(fast_t a, fast_t b, logic carry);
    fast_t propagate_bits;
    fast_t group_generate;
    fast_t group_propagate;
    fast_t generate_before;
    fast_t propagate_before;
    propagate_bits     = a ^ b;
    group_generate     = a & b;
    group_propagate    = propagate_bits;
    group_generate[0]  = group_generate[0] | (propagate_bits[0] & carry);
    for (int unsigned span = 1; span < FastWidth; span = span * 2) begin
      generate_before  = group_generate;
      propagate_before = group_propagate;
      for (int unsigned i = span; i < FastWidth; i++) begin
        group_generate[i]  = generate_before[i] | (propagate_before[i] & generate_before[i-span]);
        group_propagate[i] = propagate_before[i] & propagate_before[i-span];
      end
    end
    return propagate_bits ^ {group_generate[FastWidth-2:0], carry};
  endfunction

  // a + b + c as a sum and a carry word
  function automatic fast_t carry_save_sum(fast_t a, fast_t b, fast_t c);
    return a ^ b ^ c;
  endfunction

  function automatic fast_t carry_save_carry(fast_t a, fast_t b, fast_t c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  function automatic sum_t sum_add(sum_t a, sum_t b, logic carry);
    return sum_t'(fast_add(fast_t'(unsigned'(a)), fast_t'(unsigned'(b)), carry));
  endfunction

  // min(|x|, M) of an unsaturated sum, which equals the magnitude of the saturated value because
  // M is below the saturation limit
  function automatic mag_t limit(sum_t x);
    sum_t flipped;
    logic big;
    mag_t low;
    flipped = x[SumWidth-1] ? ~x : x;
    if (x[SumWidth-1]) begin
      big = flipped >= sum_t'(MagMax);
      low = mag_t'(fast_add(fast_t'(mag_t'(flipped)), '0, 1'b1));
    end else begin
      big = flipped > sum_t'(MagMax);
      low = mag_t'(flipped);
    end
    return big ? MagMax : low;
  endfunction

  // parity of the saturated value, taken from the sum beside the saturation
  function automatic logic saturated_parity(sum_t x);
    if (x > sum_t'(ValueMax)) begin
      return ^value_t'(ValueMax);
    end else if (x < -sum_t'(ValueMax)) begin
      return ^value_t'(-ValueMax);
    end
    return ^x[ValueWidth-1:0];
  endfunction

  // The four partial products and the offset are added in carry-save form before one prefix adder.
  // The offset is taken off the product before the shift, so no subtraction follows it.
  function automatic mag_t normalize(mag_t mag, alpha_t alpha);
    fast_t part[AlphaWidth];
    fast_t partial_sum;
    fast_t partial_carry;
    fast_t scaled;
    for (int unsigned k = 0; k < AlphaWidth; k++) begin
      part[k] = alpha[k] ? fast_t'(mag) << k : '0;
    end
    partial_sum   = part[0];
    partial_carry = part[1];
    for (int unsigned k = 2; k < AlphaWidth; k++) begin
      fast_t next_sum;
      next_sum      = carry_save_sum(partial_sum, partial_carry, part[k]);
      partial_carry = carry_save_carry(partial_sum, partial_carry, part[k]);
      partial_sum   = next_sum;
    end
    scaled = fast_add(carry_save_sum(partial_sum, partial_carry, -fast_t'(OffsetScaled)),
                      carry_save_carry(partial_sum, partial_carry, -fast_t'(OffsetScaled)), 1'b0);
    return scaled[ScaledWidth-1] ? '0 : mag_t'(scaled[ScaledWidth-1:0] >> AlphaWidth);
  endfunction

  // bits of the largest message that some alpha code sets and another clears
  function automatic mag_t top_live_bits();
    mag_t ones  = '0;
    mag_t zeros = '0;
    for (int unsigned a = 0; a <= AlphaMax; a++) begin
      ones  |= normalize(MagMax, alpha_t'(a));
      zeros |= ~normalize(MagMax, alpha_t'(a));
    end
    return ones & zeros;
  endfunction

  function automatic int unsigned count_ones(mag_t bits);
    int unsigned count = 0;
    for (int unsigned b = 0; b < MagWidth; b++) begin
      count += int'(bits[b]);
    end
    return count;
  endfunction

  localparam mag_t TopLive = top_live_bits();
  localparam mag_t TopFixed = normalize(MagMax, '0) & ~TopLive;
  localparam int unsigned TopWidth = count_ones(TopLive);

  typedef logic [TopWidth-1:0] top_t;

  function automatic top_t top_pack(mag_t top);
    top_t packed_top = '0;
    int unsigned k = 0;
    for (int unsigned b = 0; b < MagWidth; b++) begin
      if (TopLive[b]) begin
        packed_top[k] = top[b];
        k++;
      end
    end
    return packed_top;
  endfunction

  function automatic mag_t top_unpack(top_t packed_top);
    mag_t top = TopFixed;
    int unsigned k = 0;
    for (int unsigned b = 0; b < MagWidth; b++) begin
      if (TopLive[b]) begin
        top[b] = packed_top[k];
        k++;
      end
    end
    return top;
  endfunction

  // lanes counted in checks and flips
  logic [ZMax-1:0] lane_used;

  always_comb begin
    for (int unsigned j = 0; j < ZMax; j++) begin
      if (dual_i) begin
        lane_used[j] = ZcWidth'(j % Half) < zc_i;
      end else begin
        lane_used[j] = ZcWidth'(j) < zc_i;
      end
    end
  end

  // P RAM, stored rotated, one parity segment per half
  logic [2*PSeg-1:0]        p_rdata;
  logic [2*PSeg-1:0]        p_wdata;
  logic [DataWidth-1:0]     p_new;
  logic [ZMax-1:0]          p_lane_par;
  logic [1:0][PHalfPar-1:0] p_wpar;
  logic [1:0][PHalfPar-1:0] p_rpar;

  for (genvar h = 0; h < 2; h++) begin : g_p_par
    mnc_dec_parity #(
      .Width     (Half),
      .GroupWidth(PGroup / ValueWidth)
    ) u_wpar (
      .data_i  (p_lane_par[h*Half+:Half]),
      .parity_o(p_wpar[h])
    );

    mnc_dec_parity #(
      .Width     (PHalfData),
      .GroupWidth(PGroup)
    ) u_rpar (
      .data_i  (p_rdata[h*PSeg+:PHalfData]),
      .parity_o(p_rpar[h])
    );

    assign p_wdata[h*PSeg+:PSeg] = {p_wpar[h], p_new[h*PHalfData+:PHalfData]};
    assign p_par_err_o[h]        = p_rpar[h] != p_rdata[h*PSeg+PHalfData+:PHalfPar];
  end

  mnc_ram_1r1w #(
    .Width    (2 * PSeg),
    .Depth    (NumColsMax),
    .MaskWidth(2)
  ) u_p_ram (
    .clk_i    (clk_i),
    .wr_en_i  (wr_valid_i && wr_we_i != 2'b00),
    .wr_addr_i(wr_col_i),
    .wr_data_i(p_wdata),
    .wr_mask_i(wr_we_i),
    .rd_en_i  (p_rd_en_i),
    .rd_addr_i(p_rd_col_i),
    .rd_data_o(p_rdata)
  );

  // source select, columns 0 and 1 read as zero before their first write
  // A forwarded word comes from the write of this cycle or from the one before it.
  logic [DataWidth-1:0]     fwd_q;
  logic [1:0][PHalfPar-1:0] fwd_par_q;
  logic [1:0][PHalfPar-1:0] fwd_par;
  logic [1:0]               fwd_err;

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      fwd_q     <= p_new;
      fwd_par_q <= p_wpar;
    end
  end

  // the P RAM's own check bits go with the forwarded word
  for (genvar h = 0; h < 2; h++) begin : g_fwd_par
    mnc_dec_parity #(
      .Width     (PHalfData),
      .GroupWidth(PGroup)
    ) u_fwd_par (
      .data_i  (fwd_q[h*PHalfData+:PHalfData]),
      .parity_o(fwd_par[h])
    );

    assign fwd_err[h] = src_fwd_i[h] && !fwd_now_i && fwd_par[h] != fwd_par_q[h];
  end

  // The read shifter's check sums its input without the write of this cycle, which is late,
  // and takes that word from fwd_q a cycle later.
  logic [DataWidth-1:0] shift_early;

  always_comb begin
    for (int unsigned j = 0; j < ZMax; j++) begin
      if (src_fwd_i[j/Half]) begin
        shift_early[j*ValueWidth+:ValueWidth] = fwd_now_i ? '0 : fwd_q[j*ValueWidth+:ValueWidth];
      end else if (src_p_i[j/Half]) begin
        shift_early[j*ValueWidth+:ValueWidth] =
          p_rdata[(j/Half)*PSeg+(j%Half)*ValueWidth+:ValueWidth];
      end else if (src_ch_i[j/Half]) begin
        shift_early[j*ValueWidth+:ValueWidth] =
          value_t'(channel_t'(ch_data_i[j*Cfg.ChWidth+:Cfg.ChWidth])) <<< Cfg.FracBits;
      end else begin
        shift_early[j*ValueWidth+:ValueWidth] = '0;
      end
      if (src_fwd_i[j/Half] && fwd_now_i) begin
        shift_data_o[j*ValueWidth+:ValueWidth] = p_new[j*ValueWidth+:ValueWidth];
      end else begin
        shift_data_o[j*ValueWidth+:ValueWidth] = shift_early[j*ValueWidth+:ValueWidth];
      end
    end
  end

  // check-node record RAM and sign RAM
  logic [2*RecSeg-1:0]        rec_rdata;
  logic [2*RecSeg-1:0]        rec_wdata;
  logic [2*RecHalfData-1:0]   rec_new;
  logic [1:0][RecHalfPar-1:0] rec_wpar;
  logic [1:0][RecHalfPar-1:0] rec_rpar;
  logic [2*SignSeg-1:0]       sign_rdata;
  logic [2*SignSeg-1:0]       sign_wdata;
  logic [ZMax-1:0]            sign_new;
  logic [1:0][SignHalfPar-1:0] sign_wpar;
  logic [1:0][SignHalfPar-1:0] sign_rpar;

  for (genvar h = 0; h < 2; h++) begin : g_rec_par
    mnc_dec_parity #(
      .Width     (RecHalfData),
      .GroupWidth(RecGroup)
    ) u_rec_wpar (
      .data_i  (rec_new[h*RecHalfData+:RecHalfData]),
      .parity_o(rec_wpar[h])
    );

    mnc_dec_parity #(
      .Width     (RecHalfData),
      .GroupWidth(RecGroup)
    ) u_rec_rpar (
      .data_i  (rec_rdata[h*RecSeg+:RecHalfData]),
      .parity_o(rec_rpar[h])
    );

    mnc_dec_parity #(
      .Width     (Half),
      .GroupWidth(SignGroup)
    ) u_sign_wpar (
      .data_i  (sign_new[h*Half+:Half]),
      .parity_o(sign_wpar[h])
    );

    mnc_dec_parity #(
      .Width     (Half),
      .GroupWidth(SignGroup)
    ) u_sign_rpar (
      .data_i  (sign_rdata[h*SignSeg+:Half]),
      .parity_o(sign_rpar[h])
    );

    assign rec_wdata[h*RecSeg+:RecSeg]    = {rec_wpar[h], rec_new[h*RecHalfData+:RecHalfData]};
    assign sign_wdata[h*SignSeg+:SignSeg] = {sign_wpar[h], sign_new[h*Half+:Half]};
    assign rec_par_err_o[h] = rec_rpar[h] != rec_rdata[h*RecSeg+RecHalfData+:RecHalfPar]
                           || sign_rpar[h] != sign_rdata[h*SignSeg+Half+:SignHalfPar];
  end

  mnc_ram_1r1w #(
    .Width    (2 * RecSeg),
    .Depth    (NumLayersMax),
    .MaskWidth(2)
  ) u_rec_ram (
    .clk_i    (clk_i),
    .wr_en_i  (norm_i && rec_we_i != 2'b00),
    .wr_addr_i(rec_wr_layer_i),
    .wr_data_i(rec_wdata),
    .wr_mask_i(rec_we_i),
    .rd_en_i  (rec_rd_en_i),
    .rd_addr_i(rec_rd_layer_i),
    .rd_data_o(rec_rdata)
  );

  mnc_ram_1r1w #(
    .Width    (2 * SignSeg),
    .Depth    (EdgesBg1),
    .MaskWidth(2)
  ) u_sign_ram (
    .clk_i    (clk_i),
    .wr_en_i  (wr_valid_i && wr_we_i != 2'b00),
    .wr_addr_i(wr_edge_i),
    .wr_data_i(sign_wdata),
    .wr_mask_i(wr_we_i),
    .rd_en_i  (rec_rd_en_i),
    .rd_addr_i(sign_rd_edge_i),
    .rd_data_o(sign_rdata)
  );

  // record fields of each lane as read
  mag_t [ZMax-1:0] rec_n1;
  mag_t [ZMax-1:0] rec_n2;
  pos_t [ZMax-1:0] rec_idx;

  always_comb begin
    for (int unsigned j = 0; j < ZMax; j++) begin
      {rec_idx[j], rec_n2[j], rec_n1[j]} = rec_rdata[(j/Half)*RecSeg+(j%Half)*RecWidth+:RecWidth];
    end
  end

  // Q is registered in the shifter's last cycle, off the path from the update into the first write
  value_t [ZMax-1:0] q_value_q;
  mag_t   [ZMax-1:0] q_mag_q;
  logic   [ZMax-1:0] read_sign_q;
  logic   [ZMax-1:0] old_sign_q;
  logic   [ZMax-1:0] q_par_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < ZMax; j++) begin
      logic   old_sign;
      mag_t   old_mag;
      value_t read_value;
      value_t q_plus, q_minus;
      sum_t   sum_plus, sum_minus;
      old_sign   = old_valid_i[j/Half] && sign_rdata[(j/Half)*SignSeg+(j%Half)];
      old_mag    = !old_valid_i[j/Half] ? '0 : (rec_idx[j] == old_pos_i) ? rec_n2[j] : rec_n1[j];
      read_value = value_t'(shift_data_i[j*ValueWidth+:ValueWidth]);
      // Q for either old sign, the sign chosen last to keep the sign RAM's read off the adders
      sum_plus  = sum_add(sum_t'(read_value), ~sum_t'({1'b0, old_mag}), 1'b1);
      sum_minus = sum_add(sum_t'(read_value), sum_t'({1'b0, old_mag}), 1'b0);
      q_plus    = saturate(sum_plus);
      q_minus   = saturate(sum_minus);
      q_value_q[j]   <= old_sign ? q_minus : q_plus;
      q_mag_q[j]     <= old_sign ? limit(sum_minus) : limit(sum_plus);
      read_sign_q[j] <= read_value[ValueWidth-1];
      old_sign_q[j]  <= old_sign;
      q_par_q[j]     <= read_value[ValueWidth-1] ^ old_sign
                        ^ (old_sign ? saturated_parity(sum_minus) : saturated_parity(sum_plus));
    end
  end

  // The magnitude is checked against Q rather than given a parity bit, to keep
  // the parity off the end of the magnitude's path in the shifter.
  logic [ZMax-1:0] q_lane_err;
  logic            q_err;

  always_comb begin
    for (int unsigned j = 0; j < ZMax; j++) begin
      q_lane_err[j] = ^{q_par_q[j], read_sign_q[j], old_sign_q[j], q_value_q[j]}
                   || q_mag_q[j] != magnitude(q_value_q[j]);
    end
  end

  assign q_err = q_valid_i && q_lane_err != '0;

  // The read shifter's lane sums are compared in the cycle of Q. Its output sums are
  // registered, to keep the tree off the path from the shifter into Q.
  logic read_shift_err;

  mnc_dec_rot_check #(
    .ZMax      (ZMax),
    .ElemWidth (ValueWidth),
    .Latency   (ShiftLatency),
    .GroupLanes(8),
    .OutputRank(1'b1)
  ) u_read_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .zc_i       (zc_i),
    .split_i    (dual_i),
    .in_valid_i (shift_valid_i),
    .in_data_i  (shift_early),
    .late_i     (src_fwd_i & {2{fwd_now_i}}),
    .late_data_i(fwd_q),
    .out_valid_i(q_valid_i),
    .out_data_i (shift_data_i),
    .err_o      (read_shift_err)
  );

  // old record of the layer being written, which the record RAM no longer holds
  mag_t [ZMax-1:0]            hold_n1_q;
  mag_t [ZMax-1:0]            hold_n2_q;
  pos_t [ZMax-1:0]            hold_idx_q;
  logic [1:0][RecHalfPar-1:0] hold_par_q;

  // the record's check bits are held with it, zero for a cleared half
  always_ff @(posedge clk_i) begin
    if (rec_hold_i) begin
      for (int unsigned h = 0; h < 2; h++) begin
        hold_par_q[h] <= old_valid_i[h] ? rec_rdata[h*RecSeg+RecHalfData+:RecHalfPar] : '0;
      end
      for (int unsigned j = 0; j < ZMax; j++) begin
        if (!old_valid_i[j/Half]) begin
          hold_n1_q[j]  <= '0;
          hold_n2_q[j]  <= '0;
          hold_idx_q[j] <= '0;
        end else begin
          hold_n1_q[j]  <= rec_n1[j];
          hold_n2_q[j]  <= rec_n2[j];
          hold_idx_q[j] <= rec_idx[j];
        end
      end
    end
  end

  // variable-to-check values and the serial check-node update
  logic   [QData-1:0]           q_wdata;
  logic   [QPar-1:0]            q_wpar;

  always_comb begin
    for (int unsigned j = 0; j < ZMax; j++) begin
      q_wdata[j*QWidth+:QWidth] = {read_sign_q[j], old_sign_q[j], q_value_q[j]};
      hd_bits_o[j] = read_sign_q[j];
    end
  end

  mnc_dec_parity #(
    .Width     (QData),
    .GroupWidth(QGroup)
  ) u_q_wpar (
    .data_i  (q_wdata),
    .parity_o(q_wpar)
  );

  mag_t [ZMax-1:0] min1_q;
  mag_t [ZMax-1:0] min2_q;
  pos_t [ZMax-1:0] idx_q;
  logic [ZMax-1:0] prod_q;
  mag_t [ZMax-1:0] min1_next;
  mag_t [ZMax-1:0] min2_next;
  pos_t [ZMax-1:0] idx_next;
  logic [ZMax-1:0] prod_next;

  logic [ZMax-1:0] below1;
  logic [ZMax-1:0] below2;

  always_comb begin
    for (int unsigned j = 0; j < ZMax; j++) begin
      below1[j] = q_mag_q[j] < min1_q[j];
      below2[j] = q_mag_q[j] < min2_q[j];
      if (cnu_first_i) begin
        min1_next[j] = q_mag_q[j];
        min2_next[j] = MagMax;
        idx_next[j]  = cnu_pos_i;
        prod_next[j] = q_value_q[j][ValueWidth-1];
      end else begin
        min1_next[j] = min1_q[j];
        min2_next[j] = min2_q[j];
        idx_next[j]  = idx_q[j];
        if (below1[j]) begin
          min1_next[j] = q_mag_q[j];
          min2_next[j] = min1_q[j];
          idx_next[j]  = cnu_pos_i;
        end else if (below2[j]) begin
          min2_next[j] = q_mag_q[j];
        end
        prod_next[j] = prod_q[j] ^ q_value_q[j][ValueWidth-1];
      end
    end
  end

  // check bits of the running minima, in the record's layout, and of the sign product
  logic [2*RecHalfData-1:0]    cnu_next_word;
  logic [2*RecHalfData-1:0]    cnu_word;
  logic [1:0][RecHalfPar-1:0]  cnu_next_par;
  logic [1:0][RecHalfPar-1:0]  cnu_par;
  logic [1:0][RecHalfPar-1:0]  cnu_par_q;
  logic [1:0][SignHalfPar-1:0] prod_par;
  logic [1:0][SignHalfPar-1:0] prod_q_par;
  logic [1:0][SignHalfPar-1:0] prod_par_q;
  logic [1:0]                  cnu_err;

  always_comb begin
    for (int unsigned j = 0; j < ZMax; j++) begin
      cnu_next_word[(j/Half)*RecHalfData+(j%Half)*RecWidth+:RecWidth] =
          {idx_next[j], min2_next[j], min1_next[j]};
      cnu_word[(j/Half)*RecHalfData+(j%Half)*RecWidth+:RecWidth] = {idx_q[j], min2_q[j], min1_q[j]};
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_cnu_par
    mnc_dec_parity #(
      .Width     (RecHalfData),
      .GroupWidth(RecGroup)
    ) u_next_par (
      .data_i  (cnu_next_word[h*RecHalfData+:RecHalfData]),
      .parity_o(cnu_next_par[h])
    );

    mnc_dec_parity #(
      .Width     (RecHalfData),
      .GroupWidth(RecGroup)
    ) u_par (
      .data_i  (cnu_word[h*RecHalfData+:RecHalfData]),
      .parity_o(cnu_par[h])
    );

    mnc_dec_parity #(
      .Width     (Half),
      .GroupWidth(SignGroup)
    ) u_prod_par (
      .data_i  (prod_next[h*Half+:Half]),
      .parity_o(prod_par[h])
    );

    mnc_dec_parity #(
      .Width     (Half),
      .GroupWidth(SignGroup)
    ) u_prod_q_par (
      .data_i  (prod_q[h*Half+:Half]),
      .parity_o(prod_q_par[h])
    );

    assign cnu_err[h] = cnu_valid_i && !cnu_first_i
                     && (cnu_par[h] != cnu_par_q[h] || prod_q_par[h] != prod_par_q[h]);
  end

  always_ff @(posedge clk_i) begin
    if (cnu_valid_i) begin
      min1_q     <= min1_next;
      min2_q     <= min2_next;
      idx_q      <= idx_next;
      prod_q     <= prod_next;
      cnu_par_q  <= cnu_next_par;
      prod_par_q <= prod_par;
    end
  end

  // Q FIFO data
  logic [QData+QPar-1:0] q_rdata;
  logic [QPar-1:0]       q_rpar;

  mnc_ram_1r1w #(
    .Width    (QData + QPar),
    .Depth    (Cfg.QFifoDepth),
    .MaskWidth(1)
  ) u_q_ram (
    .clk_i    (clk_i),
    .wr_en_i  (q_push_i),
    .wr_addr_i(q_push_addr_i),
    .wr_data_i({q_wpar, q_wdata}),
    .wr_mask_i(1'b1),
    .rd_en_i  (q_pop_i),
    .rd_addr_i(q_pop_addr_i),
    .rd_data_o(q_rdata)
  );

  mnc_dec_parity #(
    .Width     (QData),
    .GroupWidth(QGroup)
  ) u_q_rpar (
    .data_i  (q_rdata[QData-1:0]),
    .parity_o(q_rpar)
  );

  assign q_par_err_o = q_rpar != q_rdata[QData+:QPar];

  // normalization by alpha of the lane's half and the offset, in the cycle of the layer's last edge
  mag_t [ZMax-1:0] norm1;
  mag_t [ZMax-1:0] norm2;
  mag_t [ZMax-1:0] n1_q;
  mag_t [ZMax-1:0] n2_q;
  pos_t [ZMax-1:0] nidx_q;
  logic [ZMax-1:0] nprod_q;

  // Every candidate minimum is scaled beside the compare, which then only
  // selects, to keep the multiplier off the path into the first write.
  always_comb begin
    for (int unsigned j = 0; j < ZMax; j++) begin
      mag_t norm_q;
      mag_t norm_min1;
      mag_t norm_min2;
      norm_q    = normalize(q_mag_q[j], alpha_i[j/Half]);
      norm_min1 = normalize(min1_q[j], alpha_i[j/Half]);
      norm_min2 = normalize(min2_q[j], alpha_i[j/Half]);
      if (cnu_first_i) begin
        norm1[j] = norm_q;
        norm2[j] = normalize(MagMax, alpha_i[j/Half]);
      end else if (below1[j]) begin
        norm1[j] = norm_q;
        norm2[j] = norm_min1;
      end else begin
        norm1[j] = norm_min1;
        norm2[j] = below2[j] ? norm_q : norm_min2;
      end
      rec_new[(j/Half)*RecHalfData+(j%Half)*RecWidth+:RecWidth] = {idx_next[j], norm2[j], norm1[j]};
    end
  end

  logic [1:0][RecHalfPar-1:0]  n_par_q;
  logic [1:0][SignHalfPar-1:0] nprod_par_q;

  // largest message of the layer, for the extension check, with a parity bit per half
  // Only its bits that some alpha code can change are stored, so that no flop holds a constant.
  top_t [1:0] top_now;
  top_t [1:0] top_q;
  logic [1:0] top_par_q;
  mag_t [1:0] top;
  logic [1:0] top_err;

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      top_now[h] = top_pack(normalize(MagMax, alpha_i[h]));
      top[h]     = top_unpack(wr_first_i ? top_now[h] : top_q[h]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (norm_i) begin
      top_q <= top_now;
      for (int unsigned h = 0; h < 2; h++) begin
        top_par_q[h] <= ^top_now[h];
      end
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_top_check
    assign top_err[h] = wr_valid_i && !wr_first_i && wr_ext_i && wr_we_i[h]
                     && ^{top_par_q[h], top_q[h]};
  end

  // the record RAM's write check bits serve the registered record too
  always_ff @(posedge clk_i) begin
    if (norm_i) begin
      n1_q        <= norm1;
      n2_q        <= norm2;
      nidx_q      <= idx_next;
      nprod_q     <= prod_next;
      n_par_q     <= rec_wpar;
      nprod_par_q <= prod_par;
    end
  end

  // checks of the held and registered records, made where a write uses them
  logic [2*RecHalfData-1:0]    hold_word;
  logic [2*RecHalfData-1:0]    n_word;
  logic [1:0][RecHalfPar-1:0]  hold_par;
  logic [1:0][RecHalfPar-1:0]  n_par;
  logic [1:0][SignHalfPar-1:0] nprod_par;
  logic [1:0]                  hold_err;
  logic [1:0]                  n_err;

  always_comb begin
    for (int unsigned j = 0; j < ZMax; j++) begin
      hold_word[(j/Half)*RecHalfData+(j%Half)*RecWidth+:RecWidth] =
          {hold_idx_q[j], hold_n2_q[j], hold_n1_q[j]};
      n_word[(j/Half)*RecHalfData+(j%Half)*RecWidth+:RecWidth] = {nidx_q[j], n2_q[j], n1_q[j]};
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_rec_check
    mnc_dec_parity #(
      .Width     (RecHalfData),
      .GroupWidth(RecGroup)
    ) u_hold_par (
      .data_i  (hold_word[h*RecHalfData+:RecHalfData]),
      .parity_o(hold_par[h])
    );

    mnc_dec_parity #(
      .Width     (RecHalfData),
      .GroupWidth(RecGroup)
    ) u_n_par (
      .data_i  (n_word[h*RecHalfData+:RecHalfData]),
      .parity_o(n_par[h])
    );

    mnc_dec_parity #(
      .Width     (Half),
      .GroupWidth(SignGroup)
    ) u_nprod_par (
      .data_i  (nprod_q[h*Half+:Half]),
      .parity_o(nprod_par[h])
    );

    assign hold_err[h] = res_shift_valid_i && wr_we_i[h] && hold_par[h] != hold_par_q[h];
    assign n_err[h]    = wr_valid_i && !wr_first_i && wr_we_i[h]
                      && (n_par[h] != n_par_q[h] || nprod_par[h] != nprod_par_q[h]);
  end

  // halves that a write with a residue stored, kept with the residue and a parity bit
  logic [2:0]                     res_we_d1_q;
  logic [2:0]                     res_we_d2_q;
  logic [Cfg.QFifoDepth-1:0][2:0] res_wrote_mem_q;
  logic [2:0]                     res_wrote_q;
  logic                           res_wrote_err;

  always_ff @(posedge clk_i) begin
    res_we_d1_q <= {^wr_we_i, wr_we_i};
    res_we_d2_q <= res_we_d1_q;
    if (res_wr_en_i) begin
      res_wrote_mem_q[res_wr_addr_i] <= res_we_d2_q;
    end
    if (res_rd_en_i) begin
      res_wrote_q <= res_wrote_mem_q[res_rd_addr_i];
    end
  end

  // new messages and P values
  // The first write of a layer coincides with the normalization, so it takes
  // the record before the record is registered.
  logic [ZMax-1:0]              new_sign;
  logic [ZMax-1:0]              flip;
  logic [ZMax-1:0]              sure;
  logic [2*ResHalfData-1:0]     res_new;
  logic [2*ResSeg-1:0]          res_rdata;

  always_comb begin
    for (int unsigned j = 0; j < ZMax; j++) begin
      mag_t   n1;
      mag_t   n2;
      pos_t   idx;
      logic   prod;
      value_t q;
      mag_t   mag;
      mag_t   old_mag;
      sum_t   addend;
      sum_t   total;
      sum_t   old_negated;
      res_t   residue;
      sum_t   sum;
      logic   before_sign;
      q = value_t'(q_rdata[j*QWidth+:ValueWidth]);
      if (wr_first_i) begin
        n1   = norm1[j];
        n2   = norm2[j];
        idx  = idx_next[j];
        prod = prod_next[j];
      end else begin
        n1   = n1_q[j];
        n2   = n2_q[j];
        idx  = nidx_q[j];
        prod = nprod_q[j];
      end
      mag         = (idx == wr_pos_i) ? n2 : n1;
      sign_new[j] = prod ^ q[ValueWidth-1];
      sure[j]     = wr_ext_i && mag == top[j/Half];

      // Q plus the stored residue is formed beside the new message
      if (wr_residue_i) begin
        sum = sum_add(sum_t'(q), sum_t'(res_t'(res_rdata[(j/Half)*ResSeg+(j%Half)*ResElem+:ResWidth])),
                      1'b0);
      end else begin
        sum = sum_t'(q);
      end
      // the message is added as its ones' complement and a carry, so no negation comes first
      addend = sum_t'({1'b0, mag}) ^ {$bits(sum_t){sign_new[j]}};
      total  = sum_add(sum, addend, sign_new[j]);
      p_new[j*ValueWidth+:ValueWidth] = saturate(total);

      // the lane's check bit is taken from the sum beside the saturation, not after it
      p_lane_par[j] = saturated_parity(total);
      new_sign[j] = p_new[j*ValueWidth+ValueWidth-1];

      // residue of this write and the sign it writes, for a read that went ahead of it, zero
      // in a masked half
      old_mag     = (hold_idx_q[j] == wr_pos_i) ? hold_n2_q[j] : hold_n1_q[j];
      old_negated = q_rdata[j*QWidth+ValueWidth] ? sum_t'({1'b0, old_mag}) : -sum_t'({1'b0, old_mag});
      residue     = res_t'(sum_add(addend, old_negated, sign_new[j]));
      res_new[(j/Half)*ResHalfData+(j%Half)*ResElem+:ResElem] =
          wr_we_i[j/Half] ? {new_sign[j], residue} : '0;

      // A write by residue flips against the sign that the write it went ahead of stored.
      if (wr_residue_i && res_wrote_q[j/Half]) begin
        before_sign = res_rdata[(j/Half)*ResSeg+(j%Half)*ResElem+ResWidth];
      end else begin
        before_sign = q_rdata[j*QWidth+ValueWidth+1];
      end
      flip[j] = lane_used[j] && (new_sign[j] != before_sign);
    end
  end

  assign res_wrote_err = wr_residue_i && ^res_wrote_q;

  // residue rotated into the reader's order and stored at the reader's Q FIFO address
  logic [2*ResHalfData-1:0]     res_rotated;
  logic [2*ResSeg-1:0]          res_wdata;
  logic [1:0][ResHalfPar-1:0]   res_wpar;
  logic [1:0][ResHalfPar-1:0]   res_rpar;
  logic                         res_rotated_valid;

  mnc_shift #(
    .ZMax        (ZMax),
    .ElemWidth   (ResElem),
    .CheckControl(1'b1)
  ) u_res_shift (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(res_shift_valid_i),
    .data_i (res_new),
    .zc_i   (zc_i),
    .split_i(dual_i),
    .shift_i({res_rot_i, res_rot_i}),
    .valid_o(res_rotated_valid),
    .data_o (res_rotated)
  );

  // The check follows the residue RAM's write enable, not the shifter's own
  // valid, so that an upset of the shifter's valid is caught as well. The
  // shifter clears its valid when its control rank fails its check bit.
  logic res_shift_err;
  logic res_ctl_err;

  assign res_ctl_err = res_wr_en_i && !res_rotated_valid;

  mnc_dec_rot_check #(
    .ZMax     (ZMax),
    .ElemWidth(ResElem),
    .Latency  (ShiftLatency)
  ) u_res_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .zc_i       (zc_i),
    .split_i    (dual_i),
    .in_valid_i (res_shift_valid_i),
    .in_data_i  (res_new),
    .late_i     (2'b00),
    .late_data_i('0),
    .out_valid_i(res_wr_en_i),
    .out_data_i (res_rotated),
    .err_o      (res_shift_err)
  );

  for (genvar h = 0; h < 2; h++) begin : g_res_par
    mnc_dec_parity #(
      .Width     (ResHalfData),
      .GroupWidth(ResGroup)
    ) u_res_wpar (
      .data_i  (res_rotated[h*ResHalfData+:ResHalfData]),
      .parity_o(res_wpar[h])
    );

    mnc_dec_parity #(
      .Width     (ResHalfData),
      .GroupWidth(ResGroup)
    ) u_res_rpar (
      .data_i  (res_rdata[h*ResSeg+:ResHalfData]),
      .parity_o(res_rpar[h])
    );

    assign res_wdata[h*ResSeg+:ResSeg] = {res_wpar[h], res_rotated[h*ResHalfData+:ResHalfData]};
    assign res_par_err_o[h] = res_rpar[h] != res_rdata[h*ResSeg+ResHalfData+:ResHalfPar];
  end

  mnc_ram_1r1w #(
    .Width    (2 * ResSeg),
    .Depth    (Cfg.QFifoDepth),
    .MaskWidth(1)
  ) u_res_ram (
    .clk_i    (clk_i),
    .wr_en_i  (res_wr_en_i),
    .wr_addr_i(res_wr_addr_i),
    .wr_data_i(res_wdata),
    .wr_mask_i('1),
    .rd_en_i  (res_rd_en_i),
    .rd_addr_i(res_rd_addr_i),
    .rd_data_o(res_rdata)
  );

  // The row parity of the layer and the lanes whose extension bit got the largest message are
  // kept twice, because a parity bit cannot follow an or and would lengthen the path from the
  // new sign. Each copy is a kept module, so that synthesis cannot merge them.
  logic [1:0][ZMax-1:0] row_par;
  logic [1:0][ZMax-1:0] ext_sure;

  for (genvar c = 0; c < 2; c++) begin : g_row
    mnc_dec_row #(
      .ZMax(ZMax)
    ) u_row (
      .clk_i     (clk_i),
      .wr_i      (wr_valid_i),
      .first_i   (wr_first_i),
      .sign_i    (new_sign),
      .sure_i    (sure),
      .row_par_o (row_par[c]),
      .ext_sure_o(ext_sure[c])
    );
  end

  // The copies are compared in every cycle after a write, which includes the cycle in which the
  // layer's failed lanes are counted.
  logic written_q;
  logic row_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
    end else begin
      written_q <= wr_valid_i;
    end
  end

  assign row_err = written_q
                && (((row_par[0] ^ row_par[1]) | (ext_sure[0] ^ ext_sure[1])) & lane_used) != '0;

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      flip_o[h]       = |flip[h*Half+:Half];
      fail_count_o[h] = '0;
      for (int unsigned j = 0; j < Half; j++) begin
        fail_count_o[h] = fail_count_o[h]
                        + CountWidth'(row_par[0][h*Half+j] && lane_used[h*Half+j]);
      end
      ext_fail_o[h] = |(row_par[0][h*Half+:Half] & lane_used[h*Half+:Half]
                     & ~ext_sure[0][h*Half+:Half]);
    end
  end

  // register checks, reported one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_err_o <= 1'b0;
    end else begin
      check_err_o <= fwd_err != '0 || hold_err != '0 || n_err != '0 || cnu_err != '0
                  || q_err || res_wrote_err || res_shift_err || res_ctl_err || read_shift_err
                  || top_err != '0 || row_err;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (ValueWidth >= Cfg.ChWidth + Cfg.FracBits)
    else $fatal(1, "P values must hold the scaled channel values");
    assert (MsgMax > 0 && TopWidth > 0)
    else $fatal(1, "the offset leaves no message");
    assert (ZMax % 32 == 0)
    else $fatal(1, "parity groups need ZMax to be a multiple of 32");
    assert (CountWidth >= $clog2(Half + 1))
    else $fatal(1, "check count too narrow");
  end

  a_cnu_first_pos :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cnu_valid_i && cnu_first_i |-> cnu_pos_i == '0);
  a_wr_needs_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> $past(q_pop_i));
  a_residue_needs_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_residue_i |-> $past(res_rd_en_i));
  a_residue_rotated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_wr_en_i |-> res_rotated_valid);
  a_forward_now_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    src_fwd_i != 2'b00 && fwd_now_i |-> wr_valid_i);
  a_first_write_norm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i && wr_first_i |-> norm_i);
`endif

endmodule
