module mnc_regs_push_check
  import mnc_pkg::*;
(
  input logic                          clk_i,
  input logic                          rst_ni,
  input mnc_apb_req_t                  apb_req_i,
  input mnc_apb_resp_t                 apb_resp_o,
  input logic                          push_i,
  input logic          [NumQueues-1:0] full_i
);

  localparam logic [11:0] AddrDescPush = 12'h0B0;

  logic push_to_full;
  logic full_write;

  assign push_to_full = full_i[apb_req_i.pwdata[QueueWidth-1:0]];
  assign full_write   = apb_req_i.psel && apb_req_i.penable && apb_req_i.pwrite
                     && apb_req_i.paddr == AddrDescPush && push_to_full;

  // verilog_format: off
  a_full_no_push: assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> !push_to_full);
  a_full_slverr: assert property (@(posedge clk_i) disable iff (!rst_ni)
    full_write && !apb_resp_o.pready |=> apb_resp_o.pslverr);

  c_full_write: cover property (@(posedge clk_i) disable iff (!rst_ni)
    full_write);
  // verilog_format: on

endmodule
