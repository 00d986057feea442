// stands in for the copy in proofs, the script ties the upset mask to an input of the
// proof top after flattening
(* keep_hierarchy *)
module mnc_tmr_copy #(
  parameter type T = logic,
  parameter T ResetValue = T'(0)
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  T     d_i,
  output T     q_o
);

  T upset;
  (* keep *)T value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= ResetValue;
    end else begin
      value_q <= d_i ^ upset;
    end
  end

  assign q_o = value_q;

endmodule
