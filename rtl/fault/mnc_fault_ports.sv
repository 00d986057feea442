module mnc_fault_ports
  import mnc_pkg::*;
  import mnc_fault_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             load_pres_i,
  output logic             load_cmd_valid_o,
  input  logic             load_cmd_ready_i,
  output logic             load_taken_o,
  input  logic             wb_pres_i,
  output logic             wb_cmd_valid_o,
  input  logic             wb_cmd_ready_i,
  output logic             wb_taken_o,
  input  logic             dec_pres_i,
  output logic             dec_cmd_valid_o,
  input  logic             dec_cmd_ready_i,
  output logic             dec_taken_o,
  input  logic             unload_pres_i,
  output logic             unload_cmd_valid_o,
  input  logic             unload_cmd_ready_i,
  output logic             unload_taken_o,
  input  logic             commit_pres_i,
  output logic             commit_valid_o,
  input  logic             commit_ready_i,
  output logic             commit_taken_o,
  input  logic             record_pres_i,
  output logic             record_valid_o,
  input  logic             record_ready_i,
  output logic             record_taken_o,
  input  logic             load_done_valid_i,
  input  mnc_load_done_t   load_done_i,
  output logic             load_done_valid_o,
  output mnc_load_done_t   load_done_o,
  input  logic             wb_done_valid_i,
  input  mnc_load_done_t   wb_done_i,
  output logic             wb_done_valid_o,
  output mnc_load_done_t   wb_done_o,
  input  logic             dec_done_valid_i,
  input  mnc_dec_done_t    dec_done_i,
  output logic             dec_done_valid_o,
  output mnc_dec_done_t    dec_done_o,
  input  logic             unload_done_valid_i,
  input  mnc_unload_done_t unload_done_i,
  output logic             unload_done_valid_o,
  output mnc_unload_done_t unload_done_o,
  input  logic             verdict_valid_i,
  output logic             verdict_ready_o,
  input  mnc_verdict_t     verdict_i,
  input  logic             verdict_take_i,
  output logic             verdict_valid_o,
  output mnc_verdict_t     verdict_o,
  output logic             tmr_mismatch_o
);

  typedef struct packed {
    logic             load_taken;
    logic             wb_taken;
    logic             dec_taken;
    logic             unload_taken;
    logic             commit_taken;
    logic             record_taken;
    logic             load_done_valid;
    mnc_load_done_t   load_done;
    logic             wb_done_valid;
    mnc_load_done_t   wb_done;
    logic             dec_done_valid;
    mnc_dec_done_t    dec_done;
    logic             unload_done_valid;
    mnc_unload_done_t unload_done;
    logic             verdict_valid;
    mnc_verdict_t     verdict;
  } port_state_t;

  port_state_t q;
  port_state_t d;

  mnc_tmr_reg #(
    .T(port_state_t)
  ) u_state (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (d),
    .q_o       (q),
    .mismatch_o(tmr_mismatch_o)
  );

  // A command leaves the port in the cycle after its handshake, while the sequencing state still
  // presents it, so the port hides it for that cycle to avoid a second transfer.
  assign load_cmd_valid_o   = load_pres_i && !q.load_taken;
  assign wb_cmd_valid_o     = wb_pres_i && !q.wb_taken;
  assign dec_cmd_valid_o    = dec_pres_i && !q.dec_taken;
  assign unload_cmd_valid_o = unload_pres_i && !q.unload_taken;
  assign commit_valid_o     = commit_pres_i && !q.commit_taken;
  assign record_valid_o     = record_pres_i && !q.record_taken;

  assign load_taken_o   = q.load_taken;
  assign wb_taken_o     = q.wb_taken;
  assign dec_taken_o    = q.dec_taken;
  assign unload_taken_o = q.unload_taken;
  assign commit_taken_o = q.commit_taken;
  assign record_taken_o = q.record_taken;

  // stage reports
  assign load_done_valid_o   = q.load_done_valid;
  assign load_done_o         = q.load_done;
  assign wb_done_valid_o     = q.wb_done_valid;
  assign wb_done_o           = q.wb_done;
  assign dec_done_valid_o    = q.dec_done_valid;
  assign dec_done_o          = q.dec_done;
  assign unload_done_valid_o = q.unload_done_valid;
  assign unload_done_o       = q.unload_done;

  // the verdict waits in its register until a commit slot is free
  assign verdict_ready_o = !q.verdict_valid;
  assign verdict_valid_o = q.verdict_valid;
  assign verdict_o       = q.verdict;

  always_comb begin
    d                   = q;
    d.load_taken        = load_cmd_valid_o && load_cmd_ready_i;
    d.wb_taken          = wb_cmd_valid_o && wb_cmd_ready_i;
    d.dec_taken         = dec_cmd_valid_o && dec_cmd_ready_i;
    d.unload_taken      = unload_cmd_valid_o && unload_cmd_ready_i;
    d.commit_taken      = commit_valid_o && commit_ready_i;
    d.record_taken      = record_valid_o && record_ready_i;
    d.load_done_valid   = load_done_valid_i;
    d.load_done         = load_done_i;
    d.wb_done_valid     = wb_done_valid_i;
    d.wb_done           = wb_done_i;
    d.dec_done_valid    = dec_done_valid_i;
    d.dec_done          = dec_done_i;
    d.unload_done_valid = unload_done_valid_i;
    d.unload_done       = unload_done_i;

    if (verdict_take_i) begin
      d.verdict_valid = 1'b0;
    end
    if (verdict_valid_i && verdict_ready_o) begin
      d.verdict_valid = 1'b1;
      d.verdict       = verdict_i;
    end
  end

endmodule
