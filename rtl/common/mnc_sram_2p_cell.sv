module mnc_sram_2p_cell #(
  parameter int unsigned Depth = 64,
  localparam int unsigned Width = 32,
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
  if (Depth == 64) begin : g_64
    logic write;

    assign write = wr_en_i && (wr_mask_i != '0);

    RM_IHPSG13_2P_64x32_c2 u_sram (
      .A_CLK (clk_i),
      .A_MEN (write),
      .A_WEN (write),
      .A_REN (1'b0),
      .A_ADDR(wr_addr_i),
      .A_DIN (wr_data_i),
      .A_DLY (1'b1),
      .A_DOUT(),
      .B_CLK (clk_i),
      .B_MEN (rd_en_i),
      .B_WEN (1'b0),
      .B_REN (rd_en_i),
      .B_ADDR(rd_addr_i),
      .B_DIN ('0),
      .B_DLY (1'b1),
      .B_DOUT(rd_data_o)
    );
  end else if (Depth == 256) begin : g_256
    RM_IHPSG13_2P_256x32_c2_bm_bist u_sram (
      .A_CLK      (clk_i),
      .A_MEN      (wr_en_i),
      .A_WEN      (wr_en_i),
      .A_REN      (1'b0),
      .A_ADDR     (wr_addr_i),
      .A_DIN      (wr_data_i),
      .A_DLY      (1'b1),
      .A_DOUT     (),
      .A_BM       (wr_mask_i),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0),
      .B_CLK      (clk_i),
      .B_MEN      (rd_en_i),
      .B_WEN      (1'b0),
      .B_REN      (rd_en_i),
      .B_ADDR     (rd_addr_i),
      .B_DIN      ('0),
      .B_DLY      (1'b1),
      .B_DOUT     (rd_data_o),
      .B_BM       ('0),
      .B_BIST_CLK (1'b0),
      .B_BIST_EN  (1'b0),
      .B_BIST_MEN (1'b0),
      .B_BIST_WEN (1'b0),
      .B_BIST_REN (1'b0),
      .B_BIST_ADDR('0),
      .B_BIST_DIN ('0),
      .B_BIST_BM  ('0)
    );
  end else if (Depth == 512) begin : g_512
    RM_IHPSG13_2P_512x32_c2_bm_bist u_sram (
      .A_CLK      (clk_i),
      .A_MEN      (wr_en_i),
      .A_WEN      (wr_en_i),
      .A_REN      (1'b0),
      .A_ADDR     (wr_addr_i),
      .A_DIN      (wr_data_i),
      .A_DLY      (1'b1),
      .A_DOUT     (),
      .A_BM       (wr_mask_i),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0),
      .B_CLK      (clk_i),
      .B_MEN      (rd_en_i),
      .B_WEN      (1'b0),
      .B_REN      (rd_en_i),
      .B_ADDR     (rd_addr_i),
      .B_DIN      ('0),
      .B_DLY      (1'b1),
      .B_DOUT     (rd_data_o),
      .B_BM       ('0),
      .B_BIST_CLK (1'b0),
      .B_BIST_EN  (1'b0),
      .B_BIST_MEN (1'b0),
      .B_BIST_WEN (1'b0),
      .B_BIST_REN (1'b0),
      .B_BIST_ADDR('0),
      .B_BIST_DIN ('0),
      .B_BIST_BM  ('0)
    );
  end else begin : g_1024
    RM_IHPSG13_2P_1024x32_c2_bm_bist u_sram (
      .A_CLK      (clk_i),
      .A_MEN      (wr_en_i),
      .A_WEN      (wr_en_i),
      .A_REN      (1'b0),
      .A_ADDR     (wr_addr_i),
      .A_DIN      (wr_data_i),
      .A_DLY      (1'b1),
      .A_DOUT     (),
      .A_BM       (wr_mask_i),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0),
      .B_CLK      (clk_i),
      .B_MEN      (rd_en_i),
      .B_WEN      (1'b0),
      .B_REN      (rd_en_i),
      .B_ADDR     (rd_addr_i),
      .B_DIN      ('0),
      .B_DLY      (1'b1),
      .B_DOUT     (rd_data_o),
      .B_BM       ('0),
      .B_BIST_CLK (1'b0),
      .B_BIST_EN  (1'b0),
      .B_BIST_MEN (1'b0),
      .B_BIST_WEN (1'b0),
      .B_BIST_REN (1'b0),
      .B_BIST_ADDR('0),
      .B_BIST_DIN ('0),
      .B_BIST_BM  ('0)
    );
  end

`ifndef SYNTHESIS
  initial begin
    assert (Depth == 64 || Depth == 256 || Depth == 512 || Depth == 1024)
    else $fatal(1, "no two-port macro of depth %0d", Depth);
  end
  // the 64-word macro writes whole words only
  a_whole_word: assert property (@(posedge clk_i)
    Depth == 64 && wr_en_i |-> wr_mask_i == '0 || wr_mask_i == '1);
`endif

endmodule
