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

  // keep stops synthesis from merging the copies
  (* keep *) T copy0_q;
  (* keep *) T copy1_q;
  (* keep *) T copy2_q;
  T vote;

  assign vote = T'((copy0_q & copy1_q) | (copy1_q & copy2_q) | (copy0_q & copy2_q));

  // each copy reloads from the vote, so one upset lasts a single cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy0_q <= ResetValue;
      copy1_q <= ResetValue;
      copy2_q <= ResetValue;
    end else begin
      copy0_q <= en_i ? d_i : vote;
      copy1_q <= en_i ? d_i : vote;
      copy2_q <= en_i ? d_i : vote;
    end
  end

  assign q_o        = vote;
  assign mismatch_o = (copy0_q != copy1_q) || (copy1_q != copy2_q);

endmodule
