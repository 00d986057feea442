module mnc_err_reg
  import mnc_pkg::*;
(
  input  logic     clk_i,
  input  logic     rst_ni,
  input  mnc_err_t d_i,
  output mnc_err_t q_o
);

  mnc_err_t event_q;
  mnc_err_t copy_q;
  logic     differ;

  // The event is held twice, in kept instances so that synthesis cannot merge them. A
  // parity bit instead would put its tree on the event paths, several of which come
  // from a RAM.
  mnc_tmr_copy #(
    .T(mnc_err_t)
  ) u_event (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (d_i),
    .q_o   (event_q)
  );

  mnc_tmr_copy #(
    .T(mnc_err_t)
  ) u_copy (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (d_i),
    .q_o   (copy_q)
  );

  // A flipped event bit would add or drop a count unseen. The event is replaced
  // by one uncorrectable parity event instead, which job control logs.
  assign differ = event_q != copy_q;

  always_comb begin
    q_o = event_q;
    if (differ) begin
      q_o               = '0;
      q_o.valid         = 1'b1;
      q_o.job           = event_q.job;
      q_o.uncorrectable = 1'b1;
      q_o.kind          = FaultParity;
    end
  end

endmodule
