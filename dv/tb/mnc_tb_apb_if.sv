interface mnc_tb_apb_if (
    input logic clk_i
);

  mnc_pkg::mnc_apb_req_t  req;
  mnc_pkg::mnc_apb_resp_t resp;
  logic                   rst_n;
  logic                   irq;
  longint unsigned        cycle;

  // responses as the subordinate presents them at the rising edge
  clocking cb @(posedge clk_i);
    input resp;
  endclocking

endinterface
