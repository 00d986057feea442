module mnc_ratrec_split
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  parameter int unsigned NumStreams = 8,
  localparam int unsigned ChW = Cfg.ChWidth,
  localparam int unsigned LlrW = Cfg.LlrWidth,
  localparam int unsigned BeatBytes = AxiDataWidth / 8,
  localparam int unsigned ByteCntWidth = $clog2(BeatBytes + 1),
  localparam int unsigned LlrMax = (1 << (LlrW - 1)) - 1
) (
  input  logic                                               preload_i,
  input  logic [             3:0]                            qm_i,
  input  logic [             2:0]                            phase_i,
  input  logic [ByteCntWidth-1:0]                            llr_bytes_i,
  input  logic [ByteCntWidth-1:0]                            harq_bytes_i,
  input  logic [ByteCntWidth-1:0]                            cut_lo_i,
  input  logic [ByteCntWidth-1:0]                            cut_hi_i,
  input  logic [AxiDataWidth-1:0]                            llr_data_i,
  input  logic [AxiDataWidth-1:0]                            harq_data_i,
  output logic [  NumStreams-1:0][   BeatBytes-1:0][  ChW:0] vals_o,
  output logic [  NumStreams-1:0][ByteCntWidth-1:0]          cnt_o,
  output logic [             2:0]                            phase_next_o
);

  // the source select sits inside, so that the checking copy of the split has its own
  logic [AxiDataWidth-1:0] data;

  assign data = preload_i ? harq_data_i : llr_data_i;

  // LLRs saturate at ingress, stored soft values pass as they are
  logic [BeatBytes-1:0][ChW-1:0] beat;

  always_comb begin
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      logic signed [7:0] x;
      x = $signed(data[i*8+:8]);
      if (preload_i) begin
        beat[i] = ChW'(x);
      end else if (x > $signed(8'(LlrMax))) begin
        beat[i] = ChW'(LlrMax);
      end else if (x < -$signed(8'(LlrMax))) begin
        beat[i] = ChW'(-LlrMax);
      end else begin
        beat[i] = ChW'(x);
      end
    end
  end

  // every value carries its parity from here to the bank write
  logic [BeatBytes-1:0][ChW:0] coded;

  always_comb begin
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      coded[i] = {^beat[i], beat[i]};
    end
  end

  // Stream s of an LLR beat takes lanes (s - phase) mod Qm + t Qm, and exists only for Qm > s.
  // The phase is 0 except at Qm = 6, so the lane of every slot is a constant of one of seven
  // modes, and the slot selects its lane by the decoded mode instead of by index arithmetic.
  localparam int unsigned NumModes = 7;

  function automatic int unsigned mode_qm(int unsigned mode);
    case (mode)
      0: return 1;
      1: return 2;
      2: return 4;
      3, 4, 5: return 6;
      default: return 8;
    endcase
  endfunction

  function automatic int unsigned mode_phase(int unsigned mode);
    case (mode)
      4: return 2;
      5: return 4;
      default: return 0;
    endcase
  endfunction

  // lane of slot t of stream s in a mode, past the beat when the mode has no such slot
  function automatic int unsigned lane_of(int unsigned mode, int unsigned s, int unsigned t);
    int unsigned qm;
    qm = mode_qm(mode);
    if (s >= qm) return BeatBytes;
    return (s + qm - mode_phase(mode)) % qm + t * qm;
  endfunction

  logic [NumModes-1:0] mode;

  always_comb begin
    for (int unsigned m = 0; m < NumModes; m++) begin
      mode[m] = qm_i == 4'(mode_qm(m)) && phase_i == 3'(mode_phase(m));
    end
  end

  // The preload feeds stream 0 alone and drops the filler bytes of the region, lanes cut_lo to
  // cut_hi - 1, so slot t takes lane t below cut_lo and lane t + cut_hi - cut_lo from there on.
  localparam int unsigned GapWidth = ByteCntWidth + 2;

  logic signed [GapWidth-1:0]           gap;
  logic        [BeatBytes-1:0][BeatBytes-1:0] pre_take;
  logic        [BeatBytes-1:0]           llr_lane_ok;
  logic        [BeatBytes-1:0]           harq_lane_ok;

  assign gap = $signed(GapWidth'(cut_hi_i)) - $signed(GapWidth'(cut_lo_i));

  always_comb begin
    for (int unsigned t = 0; t < BeatBytes; t++) begin
      for (int unsigned i = 0; i < BeatBytes; i++) begin
        if (ByteCntWidth'(t) < cut_lo_i) begin
          pre_take[t][i] = i == t;
        end else begin
          pre_take[t][i] = gap == GapWidth'(int'(i) - int'(t));
        end
      end
    end
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      llr_lane_ok[i]  = ByteCntWidth'(i) < llr_bytes_i;
      harq_lane_ok[i] = ByteCntWidth'(i) < harq_bytes_i;
    end
  end

  logic [NumStreams-1:0][BeatBytes-1:0] present;

  always_comb begin
    vals_o  = '0;
    present = '0;
    for (int unsigned s = 0; s < NumStreams; s++) begin
      for (int unsigned t = 0; t * (s + 1) < BeatBytes; t++) begin
        logic [BeatBytes-1:0] take;
        take = '0;
        for (int unsigned i = 0; i < BeatBytes; i++) begin
          if (preload_i) begin
            take[i] = s == 0 && harq_lane_ok[i] && pre_take[t][i];
          end else if (llr_lane_ok[i]) begin
            for (int unsigned m = 0; m < NumModes; m++) begin
              if (i == lane_of(m, s, t) && mode[m]) begin
                take[i] = 1'b1;
              end
            end
          end
        end
        for (int unsigned i = 0; i < BeatBytes; i++) begin
          if (take[i]) begin
            vals_o[s][t] = vals_o[s][t] | coded[i];
          end
        end
        present[s][t] = |take;
      end
    end
  end

  // the values present are a prefix of each stream's slots, so the count is the encoded place
  // where the prefix ends
  always_comb begin
    for (int unsigned s = 0; s < NumStreams; s++) begin
      cnt_o[s] = '0;
      for (int unsigned t = 0; t < BeatBytes; t++) begin
        if (present[s][t] && (t + 1 == BeatBytes || !present[s][t+1])) begin
          cnt_o[s] = cnt_o[s] | ByteCntWidth'(t + 1);
        end
      end
    end
  end

  // stream of lane 0 in the next beat
  always_comb begin
    if (!preload_i && qm_i == 4'd6) begin
      phase_next_o = (phase_i >= 3'd2) ? phase_i - 3'd2 : phase_i + 3'd4;
    end else begin
      phase_next_o = '0;
    end
  end

endmodule
