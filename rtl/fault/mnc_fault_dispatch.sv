module mnc_fault_dispatch
  import mnc_pkg::*;
  import mnc_fault_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  mnc_ctrl_t       ctrl_i,
  input  logic            sched_ready_i,
  input  logic            job_free_i,
  input  logic            desc_pending_i,
  output logic            desc_req_o,
  input  logic            desc_valid_i,
  input  mnc_desc_entry_t desc_i,
  output logic            dispatch_o,
  output job_t            job_o,
  output logic            lost_o,
  output logic            desc_ok_o,
  output logic            ordered_o,
  output logic            busy_o,
  output logic            tmr_mismatch_o
);

  typedef enum logic [3:0] {
    DispIdle,
    DispAsk,
    DispRead,
    DispTake,
    DispCheck,
    DispHold,
    DispSize,
    DispEndLow,
    DispEndHigh,
    DispReady
  } disp_phase_e;

  typedef struct packed {
    disp_phase_e        phase;
    mnc_desc_entry_t    entry;
    logic               lost;
    logic               desc_ok;
    logic               ordered;
    logic [OffsetLow:0] end_low;
    job_t               job;
  } disp_state_t;

  disp_state_t q;
  disp_state_t d;

  mnc_tmr_reg #(
    .T(disp_state_t)
  ) u_state (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (d),
    .q_o       (q),
    .mismatch_o(tmr_mismatch_o)
  );

  // The answer is registered here before it is checked, because the checks and the job setup
  // take most of a cycle and the answer leaves the queue RAM late.
  logic desc_ok;

  mnc_fault_check #(
    .Cfg(Cfg)
  ) u_check (
    .desc_i (q.entry.desc),
    .valid_o(desc_ok)
  );

  // request, read, answer, then dispatch
  always_comb begin
    d = q;
    case (q.phase)
      DispIdle: begin
        if (job_free_i && desc_pending_i && ctrl_i.enable && ctrl_i.cfg_ok && sched_ready_i) begin
          d.phase = DispAsk;
        end
      end
      DispAsk:  d.phase = DispRead;
      DispRead: d.phase = DispTake;
      DispTake: begin
        // the queue answers exactly two cycles after the request, or not at all
        d.phase = DispIdle;
        if (desc_valid_i) begin
          d.phase = DispCheck;
          d.entry = desc_i;
        end
      end
      DispCheck: begin
        d.phase   = ctrl_i.cfg_ok ? DispSize : DispHold;
        d.lost    = q.entry.lost;
        d.desc_ok = desc_ok;
        d.ordered = q.entry.desc.harq_combine || q.entry.desc.fence;
        d.job     = job_from_desc(q.entry, ctrl_i);
      end
      // a parity error in the sampling cycle may have reached the limits, so they are taken
      // again once the register has been rewritten
      DispHold: begin
        if (ctrl_i.cfg_ok) begin
          d.phase           = DispSize;
          d.job.overlap     = ctrl_i.overlap;
          d.job.dual_en     = ctrl_i.dual_en;
          d.job.retry_limit = ctrl_i.retry_limit;
          d.job.wdog_limit  = ctrl_i.wdog_limit;
        end
      end
      // The end of the HARQ store range takes three cycles from the registered job: the length
      // is multiplied out, and the address is added to it in two halves. The divisor of the k0
      // division is formed beside them.
      DispSize: begin
        d.phase        = DispEndLow;
        d.job.harq_end = store_length(q.job.num_cb, q.job.region_beats);
      end
      DispEndLow: begin
        d.phase         = DispEndHigh;
        d.end_low       = add_low(q.job.next_harq, OffsetWidth'(q.job.harq_end));
        d.job.div_value = k0_divisor(q.job.bg, q.job.zc);
      end
      DispEndHigh: begin
        d.phase        = DispReady;
        d.job.harq_end = add_high(q.job.next_harq, OffsetWidth'(q.job.harq_end), q.end_low);
      end
      DispReady: d.phase = DispIdle;
      default:   d.phase = DispIdle;
    endcase
  end

  assign desc_req_o = q.phase == DispAsk;
  assign dispatch_o = q.phase == DispReady;
  assign job_o      = q.job;
  assign lost_o     = q.lost;
  assign desc_ok_o  = q.desc_ok;
  assign ordered_o  = q.ordered;
  assign busy_o     = q.phase != DispIdle;

  // verilog_format: off
`ifndef SYNTHESIS
  logic checks_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  a_answer_expected: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    desc_valid_i |-> q.phase == DispTake);
  a_request_answered: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    q.phase == DispTake |-> desc_valid_i);
  a_dispatch_pulse: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    dispatch_o |=> !dispatch_o);
`endif
  // verilog_format: on

endmodule
