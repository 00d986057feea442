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
  // The preload feeds stream 0 alone and drops the filler bytes of the region, lanes cut_lo to
  // cut_hi - 1. Both indices are formed side by side, to keep the cut off the LLR path.
  logic [NumStreams-1:0][BeatBytes-1:0] present;

  always_comb begin
    vals_o  = '0;
    present = '0;
    for (int unsigned s = 0; s < NumStreams; s++) begin
      logic [3:0] first;
      first = (3'(s) >= phase_i) ? 4'(s) - 4'(phase_i) : 4'(s) + qm_i - 4'(phase_i);
      for (int unsigned t = 0; t * (s + 1) < BeatBytes; t++) begin
        logic [7:0] index;
        logic [7:0] pre_index;
        unique case (qm_i)
          4'd2:    index = 8'(first) + 8'(t << 1);
          4'd4:    index = 8'(first) + 8'(t << 2);
          4'd6:    index = 8'(first) + 8'(t << 2) + 8'(t << 1);
          4'd8:    index = 8'(first) + 8'(t << 3);
          default: index = 8'(first) + 8'(t);
        endcase
        pre_index = 8'(t);
        if (8'(t) >= 8'(cut_lo_i)) begin
          pre_index = 8'(t) + 8'(cut_hi_i) - 8'(cut_lo_i);
        end
        if (preload_i) begin
          if (s == 0 && pre_index < 8'(harq_bytes_i)) begin
            vals_o[s][t]  = coded[pre_index[3:0]];
            present[s][t] = 1'b1;
          end
        end else if (4'(s) < qm_i && index < 8'(llr_bytes_i)) begin
          vals_o[s][t]  = coded[index[3:0]];
          present[s][t] = 1'b1;
        end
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
