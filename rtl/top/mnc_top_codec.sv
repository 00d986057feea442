module mnc_top_codec
  import mnc_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,
  input  mnc_apb_req_t  apb_req_i,
  output mnc_apb_resp_t apb_resp_o,
  output mnc_axi_req_t  axi_req_o,
  input  mnc_axi_resp_t axi_resp_i,
  output logic          irq_o
);

  mnc_top #(
    .Cfg(MncCfgCodec)
  ) u_top (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .apb_req_i (apb_req_i),
    .apb_resp_o(apb_resp_o),
    .axi_req_o (axi_req_o),
    .axi_resp_i(axi_resp_i),
    .irq_o     (irq_o)
  );

endmodule
