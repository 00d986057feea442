module mnc_dma_arb #(
  parameter int unsigned Width = 4,
  localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic [     Width-1:0] request_i,
  input  logic                  advance_i,
  output logic                  valid_o,
  output logic [IndexWidth-1:0] index_o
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= IndexWidth'(Width - 1);
    end else if (advance_i && valid_o) begin
      last_q <= index_o;
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> request_i[index_o]);
`endif
  // verilog_format: on

endmodule
