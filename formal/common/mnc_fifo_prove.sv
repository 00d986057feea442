module mnc_fifo_prove #(
  parameter int unsigned Depth = 2
) (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       flush_i,
  input logic       in_valid_i,
  input logic [3:0] in_data_i,
  input logic       out_ready_i
);

  typedef logic [3:0] word_t;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic                   in_ready;
  logic                   out_valid;
  word_t                  out_data;
  logic  [CountWidth-1:0] count;
  logic                   error;

  // start in reset
  logic                   initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  always_comb begin
    if (initial_q) begin
      assume (!rst_ni);
    end
  end

  mnc_fifo #(
    .T    (word_t),
    .Depth(Depth)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data),
    .count_o    (count),
    .error_o    (error)
  );

  mnc_fifo_check #(
    .Width($bits(word_t)),
    .Depth(Depth)
  ) u_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data),
    .count_o    (count),
    .error_o    (error)
  );

endmodule
