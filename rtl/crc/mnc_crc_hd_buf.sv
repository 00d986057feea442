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
  output logic [1:0]          rd_uncorrectable_o
);

  localparam int unsigned WordWidth = 2 * (HalfWidth + HalfCheckWidth);

  typedef struct packed {
    logic [HalfCheckWidth-1:0] check;
    logic [HalfWidth-1:0]      data;
  } half_word_t;

  function automatic logic [RamAddrWidth-1:0] ram_addr(logic buf_sel, logic [ColWidth-1:0] col);
    return RamAddrWidth'(col + (buf_sel ? ColWidth'(InfoColsBg1) : '0));
  endfunction

  logic                    live_q;
  logic                    wr_valid_q;
  logic [RamAddrWidth-1:0] wr_addr_q;
  logic [Cfg.ZMax-1:0]     wr_bits_q;
  half_word_t [1:0]        wr_word;
  half_word_t [1:0]        rd_word;

  // input register
  assign hd_ready_o = live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= 1'b0;
      wr_valid_q <= 1'b0;
    end else begin
      live_q     <= 1'b1;
      wr_valid_q <= hd_valid_i && hd_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hd_valid_i && hd_ready_o) begin
      wr_addr_q <= ram_addr(hd_ctl_i.buf_sel, hd_ctl_i.col);
      wr_bits_q <= hd_bits_i;
    end
  end

  // check bits per half, so a dual pair never sees the other block's errors
  for (genvar h = 0; h < 2; h++) begin : g_half
    assign wr_word[h].data = wr_bits_q[h*HalfWidth+:HalfWidth];

    mnc_secded_enc #(
      .DataWidth(HalfWidth)
    ) u_enc (
      .data_i (wr_word[h].data),
      .check_o(wr_word[h].check)
    );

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
