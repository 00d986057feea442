// Stands in for the triplicated register in proofs that inject no upsets. The triplicated
// register's own proof shows that its output equals this plain register, and one copy
// instead of three keeps the larger proofs small.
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

  T value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= ResetValue;
    end else if (en_i) begin
      value_q <= d_i;
    end
  end

  assign q_o        = value_q;
  assign mismatch_o = 1'b0;

endmodule
