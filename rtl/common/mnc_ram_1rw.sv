module mnc_ram_1rw #(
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

  localparam int unsigned SegWidth = Width / MaskWidth;

`ifdef MNC_SRAM_MACROS
  mnc_ram_macro #(
    .Width    (Width),
    .Depth    (Depth),
    .MaskWidth(MaskWidth),
    .OnePort  (1'b1)
  ) u_macro (
    .clk_i    (clk_i),
    .wr_en_i  (en_i && we_i),
    .wr_addr_i(addr_i),
    .wr_data_i(wdata_i),
    .wr_mask_i(wmask_i),
    .rd_en_i  (en_i && !we_i),
    .rd_addr_i(addr_i),
    .rd_data_o(rdata_o)
  );
`else
  logic [Width-1:0] mem [Depth];

  // a plain always lets the upset injector write the same array
  always @(posedge clk_i) begin
    if (en_i && we_i) begin
      for (int unsigned s = 0; s < MaskWidth; s++) begin
        if (wmask_i[s]) begin
          mem[addr_i][s*SegWidth+:SegWidth] <= wdata_i[s*SegWidth+:SegWidth];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      rdata_o <= mem[addr_i];
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void flip_bit(int unsigned addr, int unsigned bit_index);
    mem[addr][bit_index] = ~mem[addr][bit_index];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
`endif
`endif

`ifndef SYNTHESIS
  initial begin
    assert (Width % MaskWidth == 0)
    else $fatal(1, "mask must divide width");
  end
  if (Depth != (1 << AddrWidth)) begin : g_addr_check
    a_addr: assert property (@(posedge clk_i) en_i |-> addr_i < AddrWidth'(Depth));
  end
`endif

endmodule
