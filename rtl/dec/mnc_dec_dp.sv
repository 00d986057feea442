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
  input  logic [1:0]                     src_p_i,
  input  logic [1:0]                     src_ch_i,
  input  logic [ChBits-1:0]              ch_data_i,
  output logic [1:0]                     p_par_err_o,
  output logic [DataWidth-1:0]           shift_data_o,
  // old record
  input  logic                           rec_rd_en_i,
  input  logic [LayerWidth-1:0]          rec_rd_layer_i,
  input  logic [EdgeWidth-1:0]           sign_rd_edge_i,
  input  logic [1:0]                     old_valid_i,
  input  logic [PosWidth-1:0]            old_pos_i,
  output logic [1:0]                     rec_par_err_o,
  // check-node update
  input  logic                           cnu_valid_i,
  input  logic                           cnu_first_i,
  input  logic [PosWidth-1:0]            cnu_pos_i,
  input  logic [DataWidth-1:0]           shift_data_i,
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
  input  logic [EdgeWidth-1:0]           wr_edge_i,
  input  logic [1:0]                     wr_we_i,
  output logic                           q_par_err_o,
  output logic [1:0]                     flip_o,
  output logic [1:0][CountWidth-1:0]     fail_count_o
);

  localparam int unsigned Half = ZMax / 2;
  localparam int unsigned MagWidth = Cfg.MsgMagWidth;
  localparam int unsigned RecWidth = 2 * MagWidth + PosWidth;
  localparam int unsigned QWidth = ValueWidth + 2;
  localparam logic [MagWidth-1:0] MagMax = '1;
  localparam int signed ValueMax = 2 ** (ValueWidth - 1) - 1;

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

  typedef logic signed [ValueWidth-1:0] value_t;
  typedef logic signed [ValueWidth+1:0] wide_t;
  typedef logic [MagWidth-1:0] mag_t;
  typedef logic [PosWidth-1:0] pos_t;

  function automatic value_t saturate(wide_t x);
    if (x > wide_t'(ValueMax)) begin
      return value_t'(ValueMax);
    end else if (x < -wide_t'(ValueMax)) begin
      return value_t'(-ValueMax);
    end
    return value_t'(x);
  endfunction

  function automatic wide_t message(logic sign, mag_t mag);
    return sign ? -wide_t'({1'b0, mag}) : wide_t'({1'b0, mag});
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
  logic [1:0][PHalfPar-1:0] p_wpar;
  logic [1:0][PHalfPar-1:0] p_rpar;

  for (genvar h = 0; h < 2; h++) begin : g_p_par
    mnc_dec_parity #(
      .Width     (PHalfData),
      .GroupWidth(PGroup)
    ) u_wpar (
      .data_i  (p_new[h*PHalfData+:PHalfData]),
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
  always_comb begin
    for (int unsigned j = 0; j < ZMax; j++) begin
      if (src_p_i[j/Half]) begin
        shift_data_o[j*ValueWidth+:ValueWidth] =
          p_rdata[(j/Half)*PSeg+(j%Half)*ValueWidth+:ValueWidth];
      end else if (src_ch_i[j/Half]) begin
        shift_data_o[j*ValueWidth+:ValueWidth] = ch_data_i[j*Cfg.ChWidth+:ValueWidth];
      end else begin
        shift_data_o[j*ValueWidth+:ValueWidth] = '0;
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

  // old message, zero while the layer has no record
  logic [ZMax-1:0] old_sign_q;
  mag_t [ZMax-1:0] old_mag_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < ZMax; j++) begin
      logic [RecWidth-1:0] rec;
      rec = rec_rdata[(j/Half)*RecSeg+(j%Half)*RecWidth+:RecWidth];
      if (!old_valid_i[j/Half]) begin
        old_sign_q[j] <= 1'b0;
        old_mag_q[j]  <= '0;
      end else begin
        old_sign_q[j] <= sign_rdata[(j/Half)*SignSeg+(j%Half)];
        old_mag_q[j]  <= (rec[2*MagWidth+:PosWidth] == old_pos_i) ? rec[MagWidth+:MagWidth]
                                                                   : rec[MagWidth-1:0];
      end
    end
  end

  // variable-to-check values and the serial check-node update
  value_t [ZMax-1:0]            q_value;
  logic   [ZMax-1:0]            read_sign;
  mag_t   [ZMax-1:0]            q_mag;
  logic   [QData-1:0]           q_wdata;
  logic   [QPar-1:0]            q_wpar;

  always_comb begin
    for (int unsigned j = 0; j < ZMax; j++) begin
      value_t read_value;
      wide_t  diff;
      read_value   = value_t'(shift_data_i[j*ValueWidth+:ValueWidth]);
      diff         = wide_t'(read_value) - message(old_sign_q[j], old_mag_q[j]);
      q_value[j]   = saturate(diff);
      read_sign[j] = read_value[ValueWidth-1];
      if (q_value[j][ValueWidth-1]) begin
        q_mag[j] = (-wide_t'(q_value[j]) > wide_t'(MagMax)) ? MagMax : mag_t'(-q_value[j]);
      end else begin
        q_mag[j] = (wide_t'(q_value[j]) > wide_t'(MagMax)) ? MagMax : mag_t'(q_value[j]);
      end
      q_wdata[j*QWidth+:QWidth] = {read_sign[j], old_sign_q[j], q_value[j]};
      hd_bits_o[j] = read_sign[j];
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
      below1[j] = q_mag[j] < min1_q[j];
      below2[j] = q_mag[j] < min2_q[j];
      if (cnu_first_i) begin
        min1_next[j] = q_mag[j];
        min2_next[j] = MagMax;
        idx_next[j]  = cnu_pos_i;
        prod_next[j] = q_value[j][ValueWidth-1];
      end else begin
        min1_next[j] = min1_q[j];
        min2_next[j] = min2_q[j];
        idx_next[j]  = idx_q[j];
        if (below1[j]) begin
          min1_next[j] = q_mag[j];
          min2_next[j] = min1_q[j];
          idx_next[j]  = cnu_pos_i;
        end else if (below2[j]) begin
          min2_next[j] = q_mag[j];
        end
        prod_next[j] = prod_q[j] ^ q_value[j][ValueWidth-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cnu_valid_i) begin
      min1_q <= min1_next;
      min2_q <= min2_next;
      idx_q  <= idx_next;
      prod_q <= prod_next;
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

  // normalization by alpha of the lane's half, rounded, in the cycle of the layer's last edge
  mag_t [ZMax-1:0] norm1;
  mag_t [ZMax-1:0] norm2;
  mag_t [ZMax-1:0] n1_q;
  mag_t [ZMax-1:0] n2_q;
  pos_t [ZMax-1:0] nidx_q;
  logic [ZMax-1:0] nprod_q;

  typedef logic [MagWidth+AlphaWidth:0] scaled_t;

  function automatic mag_t normalize(mag_t mag, logic [AlphaWidth-1:0] alpha);
    return mag_t'((scaled_t'(mag) * scaled_t'(alpha) + scaled_t'(8)) >> 4);
  endfunction

  // Every candidate minimum is scaled beside the compare, which then only
  // selects, to keep the multiplier off the path into the first write.
  always_comb begin
    for (int unsigned j = 0; j < ZMax; j++) begin
      mag_t norm_q;
      mag_t norm_min1;
      mag_t norm_min2;
      norm_q    = normalize(q_mag[j], alpha_i[j/Half]);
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

  always_ff @(posedge clk_i) begin
    if (norm_i) begin
      n1_q    <= norm1;
      n2_q    <= norm2;
      nidx_q  <= idx_next;
      nprod_q <= prod_next;
    end
  end

  // new messages and P values
  // The first write of a layer coincides with the normalization, so it takes
  // the record before the record is registered.
  logic [ZMax-1:0] new_sign;
  logic [ZMax-1:0] flip;

  always_comb begin
    for (int unsigned j = 0; j < ZMax; j++) begin
      mag_t   n1;
      mag_t   n2;
      pos_t   idx;
      logic   prod;
      value_t q;
      mag_t   mag;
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
      p_new[j*ValueWidth+:ValueWidth] = saturate(wide_t'(q) + message(sign_new[j], mag));
      new_sign[j] = p_new[j*ValueWidth+ValueWidth-1];
      flip[j]     = lane_used[j] && (new_sign[j] != q_rdata[j*QWidth+ValueWidth+1]);
    end
  end

  // row parity of the layer
  logic [ZMax-1:0] row_par_q;

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      row_par_q <= wr_first_i ? new_sign : row_par_q ^ new_sign;
    end
  end

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      flip_o[h]       = |flip[h*Half+:Half];
      fail_count_o[h] = '0;
      for (int unsigned j = 0; j < Half; j++) begin
        fail_count_o[h] = fail_count_o[h] + CountWidth'(row_par_q[h*Half+j] && lane_used[h*Half+j]);
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.ChWidth == ValueWidth)
    else $fatal(1, "channel and P values must have one width");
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
`endif

endmodule
