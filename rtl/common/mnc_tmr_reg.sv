module mnc_tmr_reg #(
  parameter type T = logic,
  parameter T ResetValue = T'(0)
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic en_i,
  input  T     d_i,
  output T     q_o,
  output logic mismatch_o
);

  T copy0_q;
  T copy1_q;
  T copy2_q;
  T vote;
  T next;

  assign vote = T'((copy0_q & copy1_q) | (copy1_q & copy2_q) | (copy0_q & copy2_q));
  assign next = en_i ? d_i : vote;

  // each copy is its own kept instance, so synthesis cannot merge them, and each
  // reloads from the vote, so one upset lasts a single cycle
  mnc_tmr_copy #(
    .T         (T),
    .ResetValue(ResetValue)
  ) u_copy0 (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (next),
    .q_o   (copy0_q)
  );

  mnc_tmr_copy #(
    .T         (T),
    .ResetValue(ResetValue)
  ) u_copy1 (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (next),
    .q_o   (copy1_q)
  );

  mnc_tmr_copy #(
    .T         (T),
    .ResetValue(ResetValue)
  ) u_copy2 (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (next),
    .q_o   (copy2_q)
  );

  assign q_o        = vote;
  assign mismatch_o = (copy0_q != copy1_q) || (copy1_q != copy2_q);

endmodule
