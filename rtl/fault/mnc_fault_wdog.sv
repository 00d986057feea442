module mnc_fault_wdog
  import mnc_pkg::*;
  import mnc_fault_pkg::*;
#(
  parameter int unsigned NumTimers = NumStages
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic [  NumJobs-1:0][WdogWidth-1:0] limit_i,
  input  logic [  NumJobs-1:0][WdogWidth-1:0] next_limit_i,
  input  logic                                job_i,
  input  logic [NumTimers-1:0]                counting_i,
  input  logic [NumTimers-1:0]                progress_i,
  output logic [NumTimers-1:0]                trip_o,
  output logic                                tmr_mismatch_o
);

  typedef struct packed {
    logic [NumTimers-1:0][WdogWidth-1:0] count;
    logic [NumTimers-1:0][NumJobs-1:0]   armed;
  } wdog_state_t;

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
  // reaches the limit minus one. The compare is made a cycle ahead for the count after an
  // increment and for the limit of each job in the next cycle, so the trip waits for no
  // compare. A count of zero follows a restart, and its test needs only the low limit bits.
  logic [WdogWidth-1:0] limit;

  assign limit = limit_i[job_i];

  always_comb begin
    for (int st = 0; st < NumTimers; st++) begin
      trip_o[st] = counting_i[st] && !progress_i[st] && limit != '0
                && ((q.count[st] == '0) ? limit[WdogWidth-1:1] == '0 : q.armed[st][job_i]);
      if (!counting_i[st] || progress_i[st] || trip_o[st]) begin
        d.count[st] = '0;
      end else begin
        d.count[st] = q.count[st] + 1'b1;
      end
      for (int j = 0; j < NumJobs; j++) begin
        d.armed[st][j] = {1'b0, q.count[st]} + (WdogWidth + 1)'(2) >= {1'b0, next_limit_i[j]};
      end
    end
  end

endmodule
