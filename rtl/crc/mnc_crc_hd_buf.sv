module mnc_crc_hd_buf
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  localparam int unsigned HalfWidth = Cfg.ZMax / 2,
  localparam int unsigned HalfCheckWidth = secded_check_width(HalfWidth),
  localparam int unsigned Depth = 2 * InfoColsBg1,
  localparam int unsigned RamAddrWidth = $clog2(Depth)
) (
  input  logic                clk_i,
  input  logic                rst_ni,

  // decoder read-out
  input  logic                hd_valid_i,
  output logic                hd_ready_o,
  // verilator lint_off UNUSEDSIGNAL
  // the end of a read-out needs no action here, so last is not read
  input  mnc_hd_ctl_t         hd_ctl_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [Cfg.ZMax-1:0] hd_bits_i,

  // column read, data one cycle after the request
  input  logic                rd_en_i,
  input  logic                rd_buf_i,
  input  logic [ColWidth-1:0] rd_col_i,
  output logic [Cfg.ZMax-1:0] rd_data_o,
  output logic [1:0]          rd_corrected_o,
  output logic [1:0]          rd_uncorrectable_o,
  output logic                tmr_mismatch_o
);

  localparam int unsigned WordWidth = 2 * (HalfWidth + HalfCheckWidth);

  typedef struct packed {
    logic [HalfCheckWidth-1:0] check;
    logic [HalfWidth-1:0]      data;
  } half_word_t;

  function automatic logic [RamAddrWidth-1:0] ram_addr(logic buf_sel, logic [ColWidth-1:0] col);
    return RamAddrWidth'(col + (buf_sel ? ColWidth'(InfoColsBg1) : '0));
  endfunction

  typedef struct packed {
    logic                    valid;
    logic [RamAddrWidth-1:0] addr;
  } write_t;

  logic                    live_q;
  write_t                  wr_q;
  write_t                  wr_d;
  logic                    wr_valid_q;
  logic [RamAddrWidth-1:0] wr_addr_q;
  logic [Cfg.ZMax-1:0]     wr_bits_q;
  logic [1:0]              wr_parity_q;
  logic [1:0]              wr_poison;
  half_word_t [1:0]        wr_word;
  half_word_t [1:0]        wr_check;
  half_word_t [1:0]        rd_word;

  // input register
  assign hd_ready_o = live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // A wrong write address would overwrite a held block with data that carries
  // good check bits, so the write control is triplicated.
  always_comb begin
    wr_d.valid = hd_valid_i && hd_ready_o;
    wr_d.addr  = wr_q.addr;
    if (hd_valid_i && hd_ready_o) begin
      wr_d.addr = ram_addr(hd_ctl_i.buf_sel, hd_ctl_i.col);
    end
  end

  mnc_tmr_reg #(
    .T(write_t)
  ) u_write_tmr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (wr_d),
    .q_o       (wr_q),
    .mismatch_o(tmr_mismatch_o)
  );

  assign wr_valid_q = wr_q.valid;
  assign wr_addr_q  = wr_q.addr;

  // The parity of each half is taken ahead of the data register. A half whose
  // register disagrees with it is written with two check bits inverted, so every
  // read finds it uncorrectable and the block is decoded again.
  always_ff @(posedge clk_i) begin
    if (hd_valid_i && hd_ready_o) begin
      wr_bits_q <= hd_bits_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_parity_q <= '0;
    end else if (hd_valid_i && hd_ready_o) begin
      for (int unsigned h = 0; h < 2; h++) begin
        wr_parity_q[h] <= ^hd_bits_i[h*HalfWidth+:HalfWidth];
      end
    end
  end

  // check bits per half, so a dual pair never sees the other block's errors
  for (genvar h = 0; h < 2; h++) begin : g_half
    assign wr_check[h].data = wr_bits_q[h*HalfWidth+:HalfWidth];
    assign wr_poison[h]     = wr_parity_q[h] ^ (^wr_check[h].data);

    mnc_secded_enc #(
      .DataWidth(HalfWidth)
    ) u_enc (
      .data_i (wr_check[h].data),
      .check_o(wr_check[h].check)
    );

    // two hamming bits, not the overall parity, so the decoder sees a double error
    always_comb begin
      wr_word[h]          = wr_check[h];
      wr_word[h].check[0] = wr_check[h].check[0] ^ wr_poison[h];
      wr_word[h].check[1] = wr_check[h].check[1] ^ wr_poison[h];
    end

    mnc_secded_dec #(
      .DataWidth(HalfWidth)
    ) u_dec (
      .data_i         (rd_word[h].data),
      .check_i        (rd_word[h].check),
      .data_o         (rd_data_o[h*HalfWidth+:HalfWidth]),
      .corrected_o    (rd_corrected_o[h]),
      .uncorrectable_o(rd_uncorrectable_o[h])
    );
  end

  mnc_ram_1r1w #(
    .Width(WordWidth),
    .Depth(Depth)
  ) u_ram (
    .clk_i    (clk_i),
    .wr_en_i  (wr_valid_q),
    .wr_addr_i(wr_addr_q),
    .wr_data_i(wr_word),
    .wr_mask_i(1'b1),
    .rd_en_i  (rd_en_i),
    .rd_addr_i(ram_addr(rd_buf_i, rd_col_i)),
    .rd_data_o(rd_word)
  );

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.ZMax % 2 == 0)
    else $fatal(1, "lane count must be even");
    assert (HalfCheckWidth >= 3)
    else $fatal(1, "the poison needs two hamming bits");
  end
  a_hd_col: assert property (@(posedge clk_i) disable iff (!rst_ni)
    hd_valid_i |-> hd_ctl_i.col < ColWidth'(InfoColsBg1));
  a_rd_col: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_en_i |-> rd_col_i < ColWidth'(InfoColsBg1));
  a_hd_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    hd_valid_i && !hd_ready_o |=> hd_valid_i && $stable(hd_ctl_i) && $stable(hd_bits_i));
`endif
// verilog_format: on

endmodule
