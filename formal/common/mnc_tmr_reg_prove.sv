module mnc_tmr_reg_prove (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       en_i,
  input logic [3:0] d_i,
  input logic [3:0] upset0_i,
  input logic [3:0] upset1_i,
  input logic [3:0] upset2_i,
  input logic [3:0] copy0_i,
  input logic [3:0] copy1_i,
  input logic [3:0] copy2_i
);

  typedef logic [3:0] word_t;
  localparam word_t ResetValue = 4'h5;

  word_t q;
  logic  mismatch;

  // start in reset
  logic  initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  always_comb begin
    if (initial_q) begin
      assume (!rst_ni);
    end
  end

  mnc_tmr_reg #(
    .T         (word_t),
    .ResetValue(ResetValue)
  ) u_dut (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (en_i),
    .d_i       (d_i),
    .q_o       (q),
    .mismatch_o(mismatch)
  );

  // at most one copy is upset at each edge, in any of its bits
  logic [2:0] upset;

  assign upset = {upset2_i != '0, upset1_i != '0, upset0_i != '0};

  always_comb begin
    assume ((upset & (upset - 1'b1)) == '0);
  end

  mnc_tmr_reg_check #(
    .Width     ($bits(word_t)),
    .ResetValue(ResetValue)
  ) u_check (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (en_i),
    .d_i       (d_i),
    .q_o       (q),
    .mismatch_o(mismatch),
    .copy0_i   (copy0_i),
    .copy1_i   (copy1_i),
    .copy2_i   (copy2_i),
    .upset_i   (upset)
  );

endmodule
