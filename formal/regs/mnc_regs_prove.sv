module mnc_regs_prove
  import mnc_pkg::*;
(
  input logic                           clk_i,
  input logic                           rst_ni,
  input mnc_apb_req_t                   apb_req_i,
  input logic                           desc_req_i,
  input logic                           record_valid_i,
  input mnc_record_t                    record_i,
  input logic                           log_valid_i,
  input mnc_log_entry_t                 log_i,
  input logic                           halted_i,
  input logic                           busy_i,
  input logic                           sched_busy_i,
  input logic                           sched_ready_i,
  input logic                           sched_load_err_i,
  input logic                           push_i,
  input logic           [NumQueues-1:0] full_i,
  input logic                           first_i,
  input logic                           wait_i,
  input logic           [         48:0] request_i
);

  localparam logic [11:0] AddrDescPush = 12'h0B0;

  mnc_apb_resp_t   apb_resp;
  mnc_ctrl_t       ctrl;
  logic            desc_pending;
  logic            desc_valid;
  mnc_desc_entry_t desc;
  logic            record_ready;
  logic            halt_clear;
  logic            sched_load;
  logic            irq;

  // start in reset
  logic            initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  // job control requests again only after the answer
  logic req_busy_q;
  logic req_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_busy_q <= 1'b0;
      req_wait_q <= 1'b0;
    end else begin
      req_busy_q <= desc_req_i;
      req_wait_q <= req_busy_q;
    end
  end

  // the master keeps to APB, an access follows its setup cycle and holds the request until PREADY
  logic         held_q;
  mnc_apb_req_t request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= apb_req_i.psel && (!apb_req_i.penable || !apb_resp.pready);
    end
  end

  always_ff @(posedge clk_i) begin
    request_q <= apb_req_i;
  end

  always_comb begin
    if (initial_q) begin
      assume (!rst_ni);
    end
    if (rst_ni && apb_req_i.penable) begin
      assume (held_q && apb_req_i.psel);
    end
    if (rst_ni && held_q) begin
      assume (apb_req_i.psel && apb_req_i.penable);
      assume (apb_req_i.paddr == request_q.paddr && apb_req_i.pwrite == request_q.pwrite);
      assume (apb_req_i.pwdata == request_q.pwdata && apb_req_i.pstrb == request_q.pstrb);
      assume (apb_req_i.pprot == request_q.pprot);
    end
    if (rst_ni && desc_req_i) begin
      assume (!req_busy_q && !req_wait_q);
    end
  end

  mnc_regs #(
    .Cfg(MncCfgDefault)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .apb_req_i       (apb_req_i),
    .apb_resp_o      (apb_resp),
    .ctrl_o          (ctrl),
    .desc_pending_o  (desc_pending),
    .desc_req_i      (desc_req_i),
    .desc_valid_o    (desc_valid),
    .desc_o          (desc),
    .record_valid_i  (record_valid_i),
    .record_ready_o  (record_ready),
    .record_i        (record_i),
    .log_valid_i     (log_valid_i),
    .log_i           (log_i),
    .halted_i        (halted_i),
    .halt_clear_o    (halt_clear),
    .busy_i          (busy_i),
    .sched_load_o    (sched_load),
    .sched_busy_i    (sched_busy_i),
    .sched_ready_i   (sched_ready_i),
    .sched_load_err_i(sched_load_err_i),
    .irq_o           (irq)
  );

  // push_i and full_i are tied to the queue's push strobe and full flags by the proof script,
  // first_i and wait_i to the two access cycles of the unit's transfer phase and request_i to
  // its registered request
  logic push_to_full;
  logic full_write;

  assign push_to_full = full_i[apb_req_i.pwdata[QueueWidth-1:0]];
  assign full_write   = apb_req_i.psel && apb_req_i.penable && apb_req_i.pwrite
                     && apb_req_i.paddr == AddrDescPush && push_to_full;

  // a push refused in the first access cycle answers PSLVERR in the second
  logic refused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= 1'b0;
    end else begin
      refused_q <= full_write && !apb_resp.pready;
    end
  end

  // verilog_format: off
  a_phase_follows_bus: assert property (@(posedge clk_i)
    !rst_ni || held_q == (first_i || wait_i));
  a_phase_ready: assert property (@(posedge clk_i)
    !rst_ni || (!first_i || !wait_i) && (!first_i || !apb_resp.pready)
    && (!wait_i || apb_resp.pready));
  a_request_held: assert property (@(posedge clk_i)
    !rst_ni || !held_q
    || request_i == {request_q.paddr, request_q.pwrite, request_q.pwdata, request_q.pstrb});
  a_full_no_push: assert property (@(posedge clk_i) !rst_ni || !(push_i && push_to_full));
  a_full_slverr: assert property (@(posedge clk_i)
    !rst_ni || !refused_q || !(apb_req_i.psel && apb_req_i.penable) || apb_resp.pslverr);

  c_full_write: cover property (@(posedge clk_i) rst_ni && full_write);
  // verilog_format: on

endmodule
