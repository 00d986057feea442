module mnc_ram_1rw_macro #(
  parameter int unsigned Width = 32,
  parameter int unsigned Depth = 64,
  parameter int unsigned MaskWidth = 1,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 en_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wdata_i,
  input  logic [MaskWidth-1:0] wmask_i,
  output logic [Width-1:0]     rdata_o
);

  localparam int unsigned SegWidth   = Width / MaskWidth;
  localparam int unsigned CellWidth  = 64;
  localparam int unsigned MacroDepth = (Depth <= 79) ? 64 : (Depth <= 256) ? 256 : (Depth <= 512) ? 512 : 1024;
  localparam int unsigned MacroAddr  = $clog2(MacroDepth);
  localparam int unsigned Columns    = (Width + CellWidth - 1) / CellWidth;
  localparam int unsigned BankWords  = (Depth > MacroDepth) ? Depth - MacroDepth : 0;
  localparam bit          UseMacros  = (Width * Depth > 4096) && (Depth <= 1024);

  logic [Width-1:0] bit_mask;

  always_comb begin
    for (int unsigned b = 0; b < Width; b++) begin
      bit_mask[b] = wmask_i[b/SegWidth];
    end
  end

  if (UseMacros) begin : g_macro
    logic [Columns*CellWidth-1:0] macro_rdata;
    logic [Columns*CellWidth-1:0] macro_wdata;
    logic [Columns*CellWidth-1:0] macro_wmask;
    logic                         macro_en;
    logic                         bank_hit_q;

    assign macro_wdata = (Columns * CellWidth)'(wdata_i);
    assign macro_wmask = (Columns * CellWidth)'(bit_mask);
    assign macro_en    = en_i && (addr_i < AddrWidth'(MacroDepth));

    for (genvar c = 0; c < Columns; c++) begin : g_column
      mnc_sram_1p_cell #(
        .Depth(MacroDepth)
      ) u_cell (
        .clk_i  (clk_i),
        .en_i   (macro_en),
        .we_i   (we_i),
        .addr_i (MacroAddr'(addr_i)),
        .wdata_i(macro_wdata[c*CellWidth+:CellWidth]),
        .wmask_i(macro_wmask[c*CellWidth+:CellWidth]),
        .rdata_o(macro_rdata[c*CellWidth+:CellWidth])
      );
    end

    // words past the macro depth sit in flops and keep the caller's own code bits
    if (BankWords > 0) begin : g_bank
      logic [Width-1:0] bank [BankWords];
      logic [Width-1:0] bank_rdata_q;

      always_ff @(posedge clk_i) begin
        if (en_i && !macro_en && we_i) begin
          for (int unsigned b = 0; b < Width; b++) begin
            if (bit_mask[b]) begin
              bank[addr_i-AddrWidth'(MacroDepth)][b] <= wdata_i[b];
            end
          end
        end
        if (en_i && !macro_en && !we_i) begin
          bank_rdata_q <= bank[addr_i-AddrWidth'(MacroDepth)];
        end
        if (en_i && !we_i) begin
          bank_hit_q <= !macro_en;
        end
      end

      assign rdata_o = bank_hit_q ? bank_rdata_q : macro_rdata[Width-1:0];
    end else begin : g_no_bank
      assign bank_hit_q = 1'b0;
      assign rdata_o    = macro_rdata[Width-1:0];
    end
  end else begin : g_flops
    logic [Width-1:0] mem [Depth];

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        for (int unsigned b = 0; b < Width; b++) begin
          if (bit_mask[b]) begin
            mem[addr_i][b] <= wdata_i[b];
          end
        end
      end
      if (en_i && !we_i) begin
        rdata_o <= mem[addr_i];
      end
    end
  end

endmodule
