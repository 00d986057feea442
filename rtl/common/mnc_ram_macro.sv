module mnc_ram_macro #(
  parameter int unsigned Width = 32,
  parameter int unsigned Depth = 64,
  parameter int unsigned MaskWidth = 1,
  parameter bit OnePort = 1'b0,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 wr_en_i,
  input  logic [AddrWidth-1:0] wr_addr_i,
  input  logic [Width-1:0]     wr_data_i,
  input  logic [MaskWidth-1:0] wr_mask_i,
  input  logic                 rd_en_i,
  input  logic [AddrWidth-1:0] rd_addr_i,
  output logic [Width-1:0]     rd_data_o
);

  localparam int unsigned SegWidth   = Width / MaskWidth;
  localparam int unsigned CellWidth  = OnePort ? 64 : 32;
  localparam int unsigned MacroDepth = (Depth <= 79) ? 64 : (Depth <= 256) ? 256 : (Depth <= 512) ? 512 : 1024;
  localparam int unsigned MacroAddr  = $clog2(MacroDepth);
  localparam int unsigned Columns    = (Width + CellWidth - 1) / CellWidth;
  localparam int unsigned BankWords  = (Depth > MacroDepth) ? Depth - MacroDepth : 0;
  localparam bit          UseMacros  = (Width * Depth > 4096) && (Depth <= 1024);

  logic [Width-1:0] bit_mask;

  always_comb begin
    for (int unsigned b = 0; b < Width; b++) begin
      bit_mask[b] = wr_mask_i[b/SegWidth];
    end
  end

  if (UseMacros) begin : g_macro
    logic [Columns*CellWidth-1:0] macro_rdata;
    logic [Columns*CellWidth-1:0] macro_wdata;
    logic [Columns*CellWidth-1:0] macro_wmask;
    logic                         macro_wr;
    logic                         macro_rd;
    logic                         bank_hit_q;

    assign macro_wdata = (Columns * CellWidth)'(wr_data_i);
    assign macro_wmask = (Columns * CellWidth)'(bit_mask);
    // without a bank the address fits the macro, and AddrWidth'(MacroDepth) would be 0
    assign macro_wr    = wr_en_i && (BankWords == 0 || wr_addr_i < AddrWidth'(MacroDepth));
    assign macro_rd    = rd_en_i && (BankWords == 0 || rd_addr_i < AddrWidth'(MacroDepth));

    for (genvar c = 0; c < Columns; c++) begin : g_column
      mnc_sram_cell #(
        .Depth  (MacroDepth),
        .OnePort(OnePort)
      ) u_cell (
        .clk_i    (clk_i),
        .wr_en_i  (macro_wr),
        .wr_addr_i(MacroAddr'(wr_addr_i)),
        .wr_data_i(macro_wdata[c*CellWidth+:CellWidth]),
        .wr_mask_i(macro_wmask[c*CellWidth+:CellWidth]),
        .rd_en_i  (macro_rd),
        .rd_addr_i(MacroAddr'(rd_addr_i)),
        .rd_data_o(macro_rdata[c*CellWidth+:CellWidth])
      );
    end

    // words past the macro depth sit in flops and keep the caller's own code bits
    if (BankWords > 0) begin : g_bank
      logic [Width-1:0] bank [BankWords];
      logic [Width-1:0] bank_rdata_q;

      always_ff @(posedge clk_i) begin
        if (wr_en_i && !macro_wr) begin
          for (int unsigned b = 0; b < Width; b++) begin
            if (bit_mask[b]) begin
              bank[wr_addr_i-AddrWidth'(MacroDepth)][b] <= wr_data_i[b];
            end
          end
        end
        if (rd_en_i && !macro_rd) begin
          bank_rdata_q <= bank[rd_addr_i-AddrWidth'(MacroDepth)];
        end
        if (rd_en_i) begin
          bank_hit_q <= !macro_rd;
        end
      end

      assign rd_data_o = bank_hit_q ? bank_rdata_q : macro_rdata[Width-1:0];
    end else begin : g_no_bank
      assign bank_hit_q = 1'b0;
      assign rd_data_o  = macro_rdata[Width-1:0];
    end
  end else begin : g_flops
    logic [Width-1:0] mem [Depth];

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        for (int unsigned b = 0; b < Width; b++) begin
          if (bit_mask[b]) begin
            mem[wr_addr_i][b] <= wr_data_i[b];
          end
        end
      end
      if (rd_en_i) begin
        rd_data_o <= mem[rd_addr_i];
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (OnePort || !UseMacros || MacroDepth != 64 || MaskWidth == 1 || SegWidth % CellWidth == 0)
    else $fatal(1, "write mask segments must cover whole 64-word macro columns");
  end
`endif

endmodule
