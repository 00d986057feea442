module mnc_ram_macro #(
  parameter int unsigned Width = 32,
  parameter int unsigned Depth = 64,
  parameter int unsigned MaskWidth = 1,
  parameter bit OnePort = 1'b0,
  parameter bit MacroReadAll = 1'b0,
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
  localparam int unsigned BankWords  = (Depth > MacroDepth) ? Depth - MacroDepth : 0;
  localparam bit          UseMacros  = (Width * Depth > 4096) && (Depth <= 1024);
  localparam bit          WholeWords = !OnePort && MacroDepth == 64;

  // The 64-word two-port macro has no bit mask, so each mask segment gets columns of its own
  // there and is padded to a whole column. Elsewhere the segments are packed back to back.
  localparam int unsigned SegColumns = (SegWidth + CellWidth - 1) / CellWidth;
  localparam int unsigned SegStride  = (WholeWords && MaskWidth > 1) ? SegColumns * CellWidth : SegWidth;
  localparam int unsigned Columns    = (MaskWidth * SegStride + CellWidth - 1) / CellWidth;
  localparam int unsigned MacroWidth = Columns * CellWidth;

  // macro bit of a word bit
  function automatic int unsigned macro_bit(int unsigned word_bit);
    return (word_bit / SegWidth) * SegStride + word_bit % SegWidth;
  endfunction

  // padding bits take the mask of the segment they follow
  function automatic int unsigned mask_segment(int unsigned position);
    return (position / SegStride < MaskWidth) ? position / SegStride : MaskWidth - 1;
  endfunction

  // the segments are in order, so a column is whole if its end bits share a segment
  function automatic bit columns_whole();
    for (int unsigned c = 0; c < Columns; c++) begin
      if (mask_segment(c * CellWidth) != mask_segment(c * CellWidth + CellWidth - 1)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic [Width-1:0] bit_mask;

  always_comb begin
    for (int unsigned b = 0; b < Width; b++) begin
      bit_mask[b] = wr_mask_i[b/SegWidth];
    end
  end

  if (UseMacros) begin : g_macro
    logic [MacroWidth-1:0] macro_rdata;
    logic [MacroWidth-1:0] macro_wdata;
    logic [MacroWidth-1:0] macro_wmask;
    logic [Width-1:0]      macro_word;
    logic                  macro_wr;
    logic                  macro_rd;
    logic                  bank_hit_q;

    // word to macro columns and back
    always_comb begin
      macro_wdata = '0;
      for (int unsigned b = 0; b < Width; b++) begin
        macro_wdata[macro_bit(b)] = wr_data_i[b];
      end
      for (int unsigned p = 0; p < MacroWidth; p++) begin
        macro_wmask[p] = wr_mask_i[mask_segment(p)];
      end
    end

    always_comb begin
      for (int unsigned b = 0; b < Width; b++) begin
        macro_word[b] = macro_rdata[macro_bit(b)];
      end
    end

    // Without a bank the address fits the macro, and AddrWidth'(MacroDepth) would be 0. With
    // MacroReadAll a read of a bank word also reads the macros at the wrapped address, which
    // keeps the address off a late read enable. That macro word is not used, but the macros
    // have no collision handling, so the caller must not write the wrapped address meanwhile.
    assign macro_wr = wr_en_i && (BankWords == 0 || wr_addr_i < AddrWidth'(MacroDepth));
    assign macro_rd = rd_en_i && (MacroReadAll || BankWords == 0 ||
                                  rd_addr_i < AddrWidth'(MacroDepth));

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
      logic             bank_rd;

      assign bank_rd = rd_en_i && rd_addr_i >= AddrWidth'(MacroDepth);

      always_ff @(posedge clk_i) begin
        if (wr_en_i && !macro_wr) begin
          for (int unsigned b = 0; b < Width; b++) begin
            if (bit_mask[b]) begin
              bank[wr_addr_i-AddrWidth'(MacroDepth)][b] <= wr_data_i[b];
            end
          end
        end
        if (bank_rd) begin
          bank_rdata_q <= bank[rd_addr_i-AddrWidth'(MacroDepth)];
        end
        if (rd_en_i) begin
          bank_hit_q <= bank_rd;
        end
      end

      assign rd_data_o = bank_hit_q ? bank_rdata_q : macro_word;
    end else begin : g_no_bank
      assign bank_hit_q = 1'b0;
      assign rd_data_o  = macro_word;
    end

`ifndef SYNTHESIS
    a_macro_no_collision: assert property (@(posedge clk_i)
      !(macro_wr && macro_rd && MacroAddr'(wr_addr_i) == MacroAddr'(rd_addr_i)));
`endif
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

  // elaboration checks
  if (Width % MaskWidth != 0) begin : g_mask_check
    $error("the mask must divide the width");
  end
  if (UseMacros && WholeWords && !columns_whole()) begin : g_column_check
    $error("%0d-bit words of mask width %0d leave a 64-word two-port macro column partly written",
           Width, MaskWidth);
  end

endmodule
