module mnc_fault_log
  import mnc_pkg::*;
  import mnc_fault_pkg::*;
#(
  parameter int unsigned NumSrcs = NumLogSrcs
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  log_pend_t      [NumSrcs-1:0] log_req_i,
  output logic                            log_valid_o,
  output mnc_log_entry_t                  log_o,
  output logic                            tmr_mismatch_o
);

  typedef log_pend_t [NumSrcs-1:0] log_state_t;

  log_state_t q;
  log_state_t d;

  mnc_tmr_reg #(
    .T(log_state_t)
  ) u_state (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (d),
    .q_o       (q),
    .mismatch_o(tmr_mismatch_o)
  );

  // drain, lowest source first, selected one-hot
  logic [NumSrcs-1:0] drain;

  always_comb begin
    logic found;
    found       = 1'b0;
    log_valid_o = 1'b0;
    log_o       = '0;
    for (int i = 0; i < NumSrcs; i++) begin
      drain[i]    = q[i].valid && !found;
      found       = found || q[i].valid;
      log_valid_o = log_valid_o || drain[i];
      if (drain[i]) begin
        log_o = q[i].entry;
      end
    end
  end

  // an event that finds its entry still waiting is not logged
  always_comb begin
    for (int i = 0; i < NumSrcs; i++) begin
      d[i]       = q[i];
      d[i].valid = q[i].valid && !drain[i];
      if (log_req_i[i].valid && !d[i].valid) begin
        d[i] = log_req_i[i];
      end
    end
  end

endmodule
