module mnc_fault_wdog
  import mnc_pkg::*;
  import mnc_fault_pkg::*;
#(
  parameter int unsigned NumTimers = NumStages
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic [WdogWidth-1:0] limit_i,
  input  logic [NumTimers-1:0] counting_i,
  input  logic [NumTimers-1:0] progress_i,
  output logic [NumTimers-1:0] trip_o,
  output logic                 tmr_mismatch_o
);

  typedef logic [NumTimers-1:0][WdogWidth-1:0] wdog_state_t;

  wdog_state_t q;
  wdog_state_t d;

  mnc_tmr_reg #(
    .T(wdog_state_t)
  ) u_state (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (d),
    .q_o       (q),
    .mismatch_o(tmr_mismatch_o)
  );

  // One timer per stage, restarted on every handshake of the stage. A timer trips once its count
  // reaches the limit minus one. The test is split into a compare with the limit and a carry-free
  // check that the count plus one equals the limit, so neither side waits for an adder.
  function automatic logic next_equals(logic [WdogWidth-1:0] count, logic [WdogWidth-1:0] limit);
    logic [WdogWidth-1:0] carry_in;
    logic [WdogWidth-2:0] carry_out;
    carry_in  = count ^ WdogWidth'(1) ^ limit;
    carry_out = (WdogWidth - 1)'((count & WdogWidth'(1)) | ((count ^ WdogWidth'(1)) & ~limit));
    return carry_in == {carry_out, 1'b0};
  endfunction

  always_comb begin
    for (int st = 0; st < NumTimers; st++) begin
      trip_o[st] = counting_i[st] && !progress_i[st] && limit_i != '0
                && (q[st] >= limit_i || next_equals(q[st], limit_i));
      if (!counting_i[st] || progress_i[st] || trip_o[st]) begin
        d[st] = '0;
      end else begin
        d[st] = q[st] + 1'b1;
      end
    end
  end

endmodule
