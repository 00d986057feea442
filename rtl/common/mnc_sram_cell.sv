module mnc_sram_cell #(
  parameter int unsigned Depth = 64,
  parameter bit OnePort = 1'b0,
  localparam int unsigned Width = OnePort ? 64 : 32,
  localparam int unsigned AddrWidth = $clog2(Depth)
) (
  input  logic                 clk_i,
  input  logic                 wr_en_i,
  input  logic [AddrWidth-1:0] wr_addr_i,
  input  logic [Width-1:0]     wr_data_i,
  input  logic [Width-1:0]     wr_mask_i,
  input  logic                 rd_en_i,
  input  logic [AddrWidth-1:0] rd_addr_i,
  output logic [Width-1:0]     rd_data_o
);

  // bist ports are tied off, the block has no memory bist
`define MNC_SRAM_BIST_A \
      .A_BIST_CLK (1'b0), \
      .A_BIST_EN  (1'b0), \
      .A_BIST_MEN (1'b0), \
      .A_BIST_WEN (1'b0), \
      .A_BIST_REN (1'b0), \
      .A_BIST_ADDR('0), \
      .A_BIST_DIN ('0), \
      .A_BIST_BM  ('0)

`define MNC_SRAM_BIST_B \
      .B_BIST_CLK (1'b0), \
      .B_BIST_EN  (1'b0), \
      .B_BIST_MEN (1'b0), \
      .B_BIST_WEN (1'b0), \
      .B_BIST_REN (1'b0), \
      .B_BIST_ADDR('0), \
      .B_BIST_DIN ('0), \
      .B_BIST_BM  ('0)

  // a one-port caller gives the same address for reads and writes, and never both at once
`define MNC_SRAM_1P(macro) \
    macro u_sram ( \
      .A_CLK (clk_i), \
      .A_MEN (wr_en_i || rd_en_i), \
      .A_WEN (wr_en_i), \
      .A_REN (rd_en_i), \
      .A_ADDR(wr_en_i ? wr_addr_i : rd_addr_i), \
      .A_DIN (wr_data_i), \
      .A_DLY (1'b1), \
      .A_DOUT(rd_data_o), \
      .A_BM  (wr_mask_i), \
      `MNC_SRAM_BIST_A \
    );

  // port A writes and port B reads
`define MNC_SRAM_2P_PORTS(write) \
      .A_CLK (clk_i), \
      .A_MEN (write), \
      .A_WEN (write), \
      .A_REN (1'b0), \
      .A_ADDR(wr_addr_i), \
      .A_DIN (wr_data_i), \
      .A_DLY (1'b1), \
      .A_DOUT(), \
      .B_CLK (clk_i), \
      .B_MEN (rd_en_i), \
      .B_WEN (1'b0), \
      .B_REN (rd_en_i), \
      .B_ADDR(rd_addr_i), \
      .B_DIN ('0), \
      .B_DLY (1'b1), \
      .B_DOUT(rd_data_o)

`define MNC_SRAM_2P(macro) \
    macro u_sram ( \
      `MNC_SRAM_2P_PORTS(wr_en_i), \
      .A_BM  (wr_mask_i), \
      .B_BM  ('0), \
      `MNC_SRAM_BIST_A, \
      `MNC_SRAM_BIST_B \
    );

  if (OnePort && Depth == 64) begin : g_64
    `MNC_SRAM_1P(RM_IHPSG13_1P_64x64_c2_bm_bist)
  end else if (OnePort && Depth == 256) begin : g_256
    `MNC_SRAM_1P(RM_IHPSG13_1P_256x64_c2_bm_bist)
  end else if (OnePort && Depth == 512) begin : g_512
    `MNC_SRAM_1P(RM_IHPSG13_1P_512x64_c2_bm_bist)
  end else if (OnePort) begin : g_1024
    `MNC_SRAM_1P(RM_IHPSG13_1P_1024x64_c2_bm_bist)
  end else if (Depth == 64) begin : g_64
    logic write;

    // the 64-word macro has no bit mask, so a write of no bits is not made
    assign write = wr_en_i && (wr_mask_i != '0);

    RM_IHPSG13_2P_64x32_c2 u_sram (`MNC_SRAM_2P_PORTS(write));
  end else if (Depth == 256) begin : g_256
    `MNC_SRAM_2P(RM_IHPSG13_2P_256x32_c2_bm_bist)
  end else if (Depth == 512) begin : g_512
    `MNC_SRAM_2P(RM_IHPSG13_2P_512x32_c2_bm_bist)
  end else begin : g_1024
    `MNC_SRAM_2P(RM_IHPSG13_2P_1024x32_c2_bm_bist)
  end

`undef MNC_SRAM_2P
`undef MNC_SRAM_2P_PORTS
`undef MNC_SRAM_1P
`undef MNC_SRAM_BIST_B
`undef MNC_SRAM_BIST_A

`ifndef SYNTHESIS
  initial begin
    assert (Depth == 64 || Depth == 256 || Depth == 512 || Depth == 1024)
    else $fatal(1, "no macro of depth %0d", Depth);
  end
  if (OnePort) begin : g_one_port_check
    a_one_port: assert property (@(posedge clk_i) !(wr_en_i && rd_en_i));
  end else if (Depth == 64) begin : g_whole_word_check
    // the 64-word two-port macro writes whole words only
    a_whole_word: assert property (@(posedge clk_i)
      wr_en_i |-> wr_mask_i == '0 || wr_mask_i == '1);
  end
`endif

endmodule
