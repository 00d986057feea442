module mnc_sram_1p_cell #(
  parameter int unsigned Depth = 64,
  localparam int unsigned Width = 64,
  localparam int unsigned AddrWidth = $clog2(Depth)
) (
  input  logic                 clk_i,
  input  logic                 en_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wdata_i,
  input  logic [Width-1:0]     wmask_i,
  output logic [Width-1:0]     rdata_o
);

  // bist ports are tied off, the block has no memory bist
  if (Depth == 64) begin : g_64
    RM_IHPSG13_1P_64x64_c2_bm_bist u_sram (
      .A_CLK      (clk_i),
      .A_MEN      (en_i),
      .A_WEN      (en_i && we_i),
      .A_REN      (en_i && !we_i),
      .A_ADDR     (addr_i),
      .A_DIN      (wdata_i),
      .A_DLY      (1'b1),
      .A_DOUT     (rdata_o),
      .A_BM       (wmask_i),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0)
    );
  end else if (Depth == 256) begin : g_256
    RM_IHPSG13_1P_256x64_c2_bm_bist u_sram (
      .A_CLK      (clk_i),
      .A_MEN      (en_i),
      .A_WEN      (en_i && we_i),
      .A_REN      (en_i && !we_i),
      .A_ADDR     (addr_i),
      .A_DIN      (wdata_i),
      .A_DLY      (1'b1),
      .A_DOUT     (rdata_o),
      .A_BM       (wmask_i),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0)
    );
  end else if (Depth == 512) begin : g_512
    RM_IHPSG13_1P_512x64_c2_bm_bist u_sram (
      .A_CLK      (clk_i),
      .A_MEN      (en_i),
      .A_WEN      (en_i && we_i),
      .A_REN      (en_i && !we_i),
      .A_ADDR     (addr_i),
      .A_DIN      (wdata_i),
      .A_DLY      (1'b1),
      .A_DOUT     (rdata_o),
      .A_BM       (wmask_i),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0)
    );
  end else begin : g_1024
    RM_IHPSG13_1P_1024x64_c2_bm_bist u_sram (
      .A_CLK      (clk_i),
      .A_MEN      (en_i),
      .A_WEN      (en_i && we_i),
      .A_REN      (en_i && !we_i),
      .A_ADDR     (addr_i),
      .A_DIN      (wdata_i),
      .A_DLY      (1'b1),
      .A_DOUT     (rdata_o),
      .A_BM       (wmask_i),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0)
    );
  end

`ifndef SYNTHESIS
  initial begin
    assert (Depth == 64 || Depth == 256 || Depth == 512 || Depth == 1024)
    else $fatal(1, "no one-port macro of depth %0d", Depth);
  end
`endif

endmodule
