module mnc_rst_sync #(
  parameter int unsigned Stages = 2
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  localparam int unsigned Chains = 3;

  typedef logic [Stages-1:0] chain_t;

  chain_t chain_q[Chains];
  logic   [Chains-1:0] released;

  // three kept chains with a voted release, so an upset in one chain cannot reset the
  // block; each chain shifts in ones again, so the upset is gone after Stages cycles
  for (genvar c = 0; c < Chains; c++) begin : g_chain
    mnc_tmr_copy #(
      .T         (chain_t),
      .ResetValue('0)
    ) u_chain (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (chain_t'({chain_q[c], 1'b1})),
      .q_o   (chain_q[c])
    );

    assign released[c] = chain_q[c][Stages-1];
  end

  assign rst_no = (released[0] & released[1]) | (released[1] & released[2]) | (released[0] & released[2]);

endmodule
