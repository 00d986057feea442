(* keep_hierarchy *)
module mnc_sched_compare #(
  parameter type T = logic
) (
  input  T     a_i,
  input  T     b_i,
  output logic differ_o
);

  assign differ_o = a_i != b_i;

endmodule
