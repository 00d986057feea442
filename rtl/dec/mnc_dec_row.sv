(* keep_hierarchy *)
module mnc_dec_row #(
  parameter int unsigned ZMax = 384
) (
  input  logic            clk_i,
  input  logic            wr_i,
  input  logic            first_i,
  input  logic [ZMax-1:0] sign_i,
  input  logic [ZMax-1:0] sure_i,
  output logic [ZMax-1:0] row_par_o,
  output logic [ZMax-1:0] ext_sure_o
);

  logic [ZMax-1:0] row_par_q;
  logic [ZMax-1:0] ext_sure_q;

  always_ff @(posedge clk_i) begin
    if (wr_i) begin
      row_par_q  <= first_i ? sign_i : row_par_q ^ sign_i;
      ext_sure_q <= first_i ? sure_i : ext_sure_q | sure_i;
    end
  end

  assign row_par_o  = row_par_q;
  assign ext_sure_o = ext_sure_q;

endmodule
