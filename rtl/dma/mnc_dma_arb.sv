module mnc_dma_arb #(
  parameter int unsigned Width = 4,
  localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic [     Width-1:0] request_i,
  input  logic                  advance_i,
  output logic                  valid_o,
  output logic [IndexWidth-1:0] index_o,
  output logic                  tmr_mismatch_o
);

  logic [IndexWidth-1:0] last_q;
  logic                  upper_found;
  logic [IndexWidth-1:0] upper_index;
  logic [IndexWidth-1:0] lower_index;

  // first request above the last grant, else the lowest one
  always_comb begin
    upper_found = 1'b0;
    upper_index = '0;
    lower_index = '0;
    for (int i = Width - 1; i >= 0; i--) begin
      if (request_i[i]) begin
        lower_index = IndexWidth'(i);
        if (IndexWidth'(i) > last_q) begin
          upper_found = 1'b1;
          upper_index = IndexWidth'(i);
        end
      end
    end
  end

  assign valid_o = |request_i;
  assign index_o = upper_found ? upper_index : lower_index;

  // an upset here would only reorder service, but it is voted like the rest of the control
  mnc_tmr_reg #(
    .T         (logic [IndexWidth-1:0]),
    .ResetValue(IndexWidth'(Width - 1))
  ) u_last (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (advance_i && valid_o),
    .d_i       (index_o),
    .q_o       (last_q),
    .mismatch_o(tmr_mismatch_o)
  );

  // verilog_format: off
`ifndef SYNTHESIS
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> request_i[index_o]);
`endif
  // verilog_format: on

endmodule
