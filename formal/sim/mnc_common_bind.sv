bind mnc_fifo mnc_fifo_check #(
  .Width($bits(T)),
  .Depth(Depth)
) u_fifo_check (.*);

// the testbench upsets a copy between edges, never at one
bind mnc_tmr_reg mnc_tmr_reg_check #(
  .Width     ($bits(T)),
  .ResetValue(ResetValue)
) u_tmr_reg_check (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .en_i      (en_i),
  .d_i       (d_i),
  .q_o       (q_o),
  .mismatch_o(mismatch_o),
  .copy0_i   (copy0_q),
  .copy1_i   (copy1_q),
  .copy2_i   (copy2_q),
  .upset_i   (3'b000)
);
