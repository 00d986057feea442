module mnc_regs_status
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  parameter int unsigned NumIrqs = 6,
  parameter int unsigned NumCounters = 7,
  parameter int unsigned CounterWidth = 16,
  parameter int unsigned CountLimitWidth = 5,
  parameter int unsigned AgeWidth = 16
) (
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  logic                                       posted_i,
  input  logic        [CountLimitWidth-1:0]          count_limit_i,
  input  logic        [       AgeWidth-1:0]          age_limit_i,
  input  logic                                       fault_i,
  input  logic                                       overflow_i,
  input  logic        [     QueueWidth-1:0]          overflow_queue_i,
  input  logic                                       lost_read_i,
  input  logic                                       sched_ready_i,
  input  logic                                       sched_err_i,
  input  logic        [        NumIrqs-1:0]          irq_clear_i,
  input  logic                                       record_lost_clear_i,
  input  logic        [      NumQueues-1:0]          overflow_clear_i,
  input  logic                                       sched_load_i,
  input  logic                                       halt_clear_i,
  input  logic        [    NumCounters-1:0]          count_i,
  input  logic        [    NumCounters-1:0]          count_clear_i,
  output logic        [        NumIrqs-1:0]          irq_status_o,
  output logic                                       record_lost_o,
  output logic        [      NumQueues-1:0]          overflow_o,
  output logic                                       sched_load_o,
  output logic                                       halt_clear_o,
  output logic        [    NumCounters-1:0][CounterWidth-1:0] counters_o,
  output logic                                       tmr_mismatch_o
);

  localparam int unsigned AgeUnitWidth = 6;

  // interrupt causes
  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqFault = 1;
  localparam int unsigned IrqQueueOverflow = 2;
  localparam int unsigned IrqRecordLost = 3;
  localparam int unsigned IrqSchedLoaded = 4;
  localparam int unsigned IrqSchedError = 5;

  typedef struct packed {
    logic [NumIrqs-1:0]   irq_status;
    logic                 record_lost;
    logic [NumQueues-1:0] overflow;
    logic                 sched_ready;
    logic                 sched_err;
    logic                 sched_load;
    logic                 halt_clear;
  } flags_t;

  typedef struct packed {
    logic [CountLimitWidth-1:0] unsignalled;
    logic [AgeUnitWidth-1:0]    age_unit;
    logic [AgeWidth-1:0]        age;
  } coalesce_t;

  typedef logic [NumCounters-1:0][CounterWidth-1:0] counters_t;

  flags_t    flags;
  flags_t    flags_next;
  coalesce_t coalesce;
  coalesce_t coalesce_next;
  counters_t counters;
  counters_t counters_next;
  logic      flags_mismatch;
  logic      coalesce_mismatch;
  logic      counters_mismatch;

  // completion interrupt coalescing
  logic [CountLimitWidth-1:0] unsignalled_next;
  logic                       coalesce_fire;

  assign unsignalled_next = coalesce.unsignalled + CountLimitWidth'(posted_i);
  assign coalesce_fire    = unsignalled_next != '0
                         && (unsignalled_next >= count_limit_i
                             || unsignalled_next >= CountLimitWidth'(Cfg.RingDepth)
                             || (age_limit_i != '0 && coalesce.age >= age_limit_i));

  always_comb begin
    coalesce_next = coalesce;
    if (coalesce_fire || unsignalled_next == '0) begin
      coalesce_next = '0;
    end else begin
      coalesce_next.unsignalled = unsignalled_next;
      coalesce_next.age_unit    = coalesce.age_unit + 1'b1;
      if (coalesce.age_unit == '1 && coalesce.age != '1) begin
        coalesce_next.age = coalesce.age + 1'b1;
      end
    end
  end

  // interrupt causes, status bits and pulses
  logic [NumIrqs-1:0] irq_set;

  always_comb begin
    irq_set                   = '0;
    irq_set[IrqDone]          = coalesce_fire;
    irq_set[IrqFault]         = fault_i;
    irq_set[IrqQueueOverflow] = overflow_i;
    irq_set[IrqRecordLost]    = lost_read_i;
    irq_set[IrqSchedLoaded]   = sched_ready_i && !flags.sched_ready;
    irq_set[IrqSchedError]    = sched_err_i && !flags.sched_err;
  end

  always_comb begin
    flags_next             = flags;
    flags_next.irq_status  = (flags.irq_status & ~irq_clear_i) | irq_set;
    flags_next.sched_ready = sched_ready_i;
    flags_next.sched_err   = sched_err_i;
    flags_next.sched_load  = sched_load_i;
    flags_next.halt_clear  = halt_clear_i;
    if (record_lost_clear_i) begin
      flags_next.record_lost = 1'b0;
    end
    if (lost_read_i) begin
      flags_next.record_lost = 1'b1;
    end
    flags_next.overflow = flags.overflow & ~overflow_clear_i;
    if (overflow_i) begin
      flags_next.overflow[overflow_queue_i] = 1'b1;
    end
  end

  // error counters saturate, and a clear selects last, so the write decode does not pass
  // through the increment
  always_comb begin
    for (int c = 0; c < NumCounters; c++) begin
      counters_next[c] = counters[c];
      if (count_i[c] && counters[c] != '1) begin
        counters_next[c] = counters[c] + 1'b1;
      end
      if (count_clear_i[c]) begin
        counters_next[c] = CounterWidth'(count_i[c]);
      end
    end
  end

  mnc_tmr_reg #(
    .T(flags_t)
  ) u_flags (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (flags_next),
    .q_o       (flags),
    .mismatch_o(flags_mismatch)
  );

  mnc_tmr_reg #(
    .T(coalesce_t)
  ) u_coalesce (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (coalesce_next),
    .q_o       (coalesce),
    .mismatch_o(coalesce_mismatch)
  );

  mnc_tmr_reg #(
    .T(counters_t)
  ) u_counters (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (counters_next),
    .q_o       (counters),
    .mismatch_o(counters_mismatch)
  );

  assign irq_status_o   = flags.irq_status;
  assign record_lost_o  = flags.record_lost;
  assign overflow_o     = flags.overflow;
  assign sched_load_o   = flags.sched_load;
  assign halt_clear_o   = flags.halt_clear;
  assign counters_o     = counters;
  assign tmr_mismatch_o = flags_mismatch || coalesce_mismatch || counters_mismatch;

  // verilog_format: off
`ifndef SYNTHESIS
  // checks start a cycle after reset, which keeps the reset pin purely asynchronous
  logic checks_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  a_halt_clear_pulse: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    halt_clear_o |=> !halt_clear_o);
  a_unsignalled_range: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    coalesce.unsignalled <= CountLimitWidth'(Cfg.RingDepth));
`endif
  // verilog_format: on

endmodule
