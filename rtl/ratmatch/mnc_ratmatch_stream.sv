module mnc_ratmatch_stream
  import mnc_pkg::*;
#(
  parameter type dma_wdata_t = mnc_dma_wdata_t,
  parameter int unsigned BankAddrWidth = 7,
  localparam int unsigned WordWidth = 128,
  localparam int unsigned WordCheck = secded_check_width(WordWidth),
  localparam int unsigned RamWidth = WordWidth + WordCheck,
  localparam int unsigned ResidueWidth = $clog2(WordWidth),
  localparam int unsigned GroupBits = 32,
  localparam int unsigned GroupCountWidth = $clog2(GroupBits + 1)
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // block start with its geometry and the stream state before it
  input  logic                          start_i,
  input  logic [3:0]                    qm_i,
  input  logic [NcbWidth-1:0]           length_i,
  input  logic [NcbWidth-1:0]           first_pos_i,
  input  logic [NcbWidth-1:0]           step_i,
  input  logic [EWidth-1:0]             per_stream_i,
  input  logic                          last_cb_i,
  input  logic [LenWidth-1:0]           beats_i,
  input  logic [ResidueWidth-1:0]       residue_count_i,
  input  logic [WordWidth-1:0]          residue_bits_i,
  output logic                          idle_o,
  output logic                          finish_o,
  output logic [ResidueWidth-1:0]       residue_count_o,
  output logic [WordWidth-1:0]          residue_bits_o,

  // packed buffer
  output logic                          rd_en_o,
  output logic [1:0][BankAddrWidth-1:0] rd_addr_o,
  input  logic [1:0][RamWidth-1:0]      rd_data_i,
  output logic                          corrected_o,
  output logic                          uncorrectable_o,
  output logic                          lost_o,

  // write data beats
  output logic                          out_valid_o,
  input  logic                          out_ready_i,
  output dma_wdata_t                    out_o,

  // the two copies disagree
  output logic                          differ_o
);

  logic [1:0]                          read_idle;
  logic [1:0]                          rd_en;
  logic [1:0][1:0][BankAddrWidth-1:0]  rd_addr;
  logic [1:0]                          rd_corrected;
  logic [1:0]                          rd_uncorrectable;
  logic [1:0]                          group_valid;
  logic [1:0]                          group_ready;
  logic [1:0][GroupBits-1:0]           group_bits;
  logic [1:0][GroupCountWidth-1:0]     group_count;
  logic [1:0]                          group_last;
  logic [1:0]                          pack_idle;
  logic [1:0]                          pack_finish;
  logic [1:0][ResidueWidth-1:0]        end_count;
  logic [1:0][WordWidth-1:0]           end_bits;
  logic [1:0]                          beat_valid;
  dma_wdata_t [1:0]                    beat;

  // reader and packer, run twice in step, the first copy drives
  for (genvar c = 0; c < 2; c++) begin : g_copy
    mnc_ratmatch_read #(
      .BankAddrWidth(BankAddrWidth)
    ) u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .qm_i           (qm_i),
      .length_i       (length_i),
      .first_pos_i    (first_pos_i),
      .step_i         (step_i),
      .per_stream_i   (per_stream_i),
      .idle_o         (read_idle[c]),
      .rd_en_o        (rd_en[c]),
      .rd_addr_o      (rd_addr[c]),
      .rd_data_i      (rd_data_i),
      .corrected_o    (rd_corrected[c]),
      .uncorrectable_o(rd_uncorrectable[c]),
      .out_valid_o    (group_valid[c]),
      .out_ready_i    (group_ready[c]),
      .out_bits_o     (group_bits[c]),
      .out_count_o    (group_count[c]),
      .out_last_o     (group_last[c])
    );

    mnc_ratmatch_pack #(
      .dma_wdata_t(dma_wdata_t)
    ) u_pack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .last_cb_i      (last_cb_i),
      .beats_i        (beats_i),
      .residue_count_i(residue_count_i),
      .residue_bits_i (residue_bits_i),
      .idle_o         (pack_idle[c]),
      .finish_o       (pack_finish[c]),
      .residue_count_o(end_count[c]),
      .residue_bits_o (end_bits[c]),
      .in_valid_i     (group_valid[c]),
      .in_ready_o     (group_ready[c]),
      .in_bits_i      (group_bits[c]),
      .in_count_i     (group_count[c]),
      .in_last_i      (group_last[c]),
      .out_valid_o    (beat_valid[c]),
      .out_ready_i    (out_ready_i),
      .out_o          (beat[c])
    );
  end

  assign idle_o          = read_idle[0] && pack_idle[0];
  assign finish_o        = pack_finish[0];
  assign residue_count_o = end_count[0];
  assign residue_bits_o  = end_bits[0];
  assign rd_en_o         = rd_en[0];
  assign rd_addr_o       = rd_addr[0];
  assign corrected_o     = rd_corrected[0];
  assign uncorrectable_o = rd_uncorrectable[0];
  assign out_valid_o     = beat_valid[0];
  assign out_o           = beat[0];

  // a read that both copies find uncorrectable is a buffer error, not a disagreement
  assign lost_o = rd_uncorrectable[0] && rd_uncorrectable[1];

  // beat storage is not reset, so a beat is compared only while it is valid
  assign differ_o = read_idle[0] != read_idle[1] || rd_en[0] != rd_en[1] ||
      rd_addr[0] != rd_addr[1] || rd_corrected[0] != rd_corrected[1] ||
      rd_uncorrectable[0] != rd_uncorrectable[1] || group_valid[0] != group_valid[1] ||
      group_bits[0] != group_bits[1] || group_count[0] != group_count[1] ||
      group_last[0] != group_last[1] || pack_idle[0] != pack_idle[1] ||
      pack_finish[0] != pack_finish[1] || end_count[0] != end_count[1] ||
      end_bits[0] != end_bits[1] || group_ready[0] != group_ready[1] ||
      beat_valid[0] != beat_valid[1] || (beat_valid[0] && beat[0] != beat[1]);

endmodule
