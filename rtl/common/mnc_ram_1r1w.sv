module mnc_ram_1r1w #(
  parameter int unsigned Width = 32,
  parameter int unsigned Depth = 64,
  parameter int unsigned MaskWidth = 1,
  // the flop model has no macros to read
  /* verilator lint_off UNUSEDPARAM */
  parameter bit MacroReadAll = 1'b0,
  /* verilator lint_on UNUSEDPARAM */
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

  localparam int unsigned SegWidth = Width / MaskWidth;

`ifdef MNC_SRAM_MACROS
  mnc_ram_macro #(
    .Width       (Width),
    .Depth       (Depth),
    .MaskWidth   (MaskWidth),
    .OnePort     (1'b0),
    .MacroReadAll(MacroReadAll)
  ) u_macro (
    .clk_i    (clk_i),
    .wr_en_i  (wr_en_i),
    .wr_addr_i(wr_addr_i),
    .wr_data_i(wr_data_i),
    .wr_mask_i(wr_mask_i),
    .rd_en_i  (rd_en_i),
    .rd_addr_i(rd_addr_i),
    .rd_data_o(rd_data_o)
  );
`else
  logic [Width-1:0] mem [Depth];

  // a plain always lets the upset injector write the same array
  always @(posedge clk_i) begin
    if (wr_en_i) begin
      for (int unsigned s = 0; s < MaskWidth; s++) begin
        if (wr_mask_i[s]) begin
          mem[wr_addr_i][s*SegWidth+:SegWidth] <= wr_data_i[s*SegWidth+:SegWidth];
        end
      end
    end
  end

  // read data holds until the next read, as the macros do
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_o <= mem[rd_addr_i];
    end
  end

`ifndef SYNTHESIS
  // upset injection for the testbench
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
    a_wr_addr: assert property (@(posedge clk_i) wr_en_i |-> wr_addr_i < AddrWidth'(Depth));
    a_rd_addr: assert property (@(posedge clk_i) rd_en_i |-> rd_addr_i < AddrWidth'(Depth));
  end
  a_no_collision: assert property (@(posedge clk_i)
    !(wr_en_i && rd_en_i && wr_addr_i == rd_addr_i));
`endif

endmodule
