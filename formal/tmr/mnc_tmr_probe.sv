module mnc_tmr_probe (
  input  logic       clk_i,
  input  logic       rst_ni,
  input  logic       en_i,
  input  logic [7:0] d_i,
  output logic [7:0] q_o,
  output logic       mismatch_o
);

  mnc_tmr_reg #(
    .T(logic [7:0])
  ) u_state (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (en_i),
    .d_i       (d_i),
    .q_o       (q_o),
    .mismatch_o(mismatch_o)
  );

endmodule
