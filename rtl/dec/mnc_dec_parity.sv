module mnc_dec_parity #(
  parameter int unsigned Width = 64,
  parameter int unsigned GroupWidth = 64,
  localparam int unsigned NumGroups = Width / GroupWidth
) (
  input  logic [Width-1:0]     data_i,
  output logic [NumGroups-1:0] parity_o
);

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    assign parity_o[g] = ^data_i[g*GroupWidth+:GroupWidth];
  end

`ifndef SYNTHESIS
  initial begin
    assert (Width % GroupWidth == 0)
    else $fatal(1, "parity group must divide the width");
  end
`endif

endmodule
