bind mnc_fifo mnc_fifo_check #(
  .Width($bits(T)),
  .Depth(Depth)
) u_fifo_check (.*);

bind mnc_regs_queue mnc_regs_queue_check #(
  .Cfg(Cfg)
) u_queue_check (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .push_i         (push_i),
  .push_queue_i   (push_queue_i),
  .push_desc_i    (push_desc_i),
  .full_o         (full_o),
  .level_o        (level_o),
  .next_seq_o     (next_seq_o),
  .pending_o      (pending_o),
  .desc_req_i     (desc_req_i),
  .desc_valid_o   (desc_valid_o),
  .desc_o         (desc_o),
  .corrected_o    (corrected_o),
  .uncorrectable_o(uncorrectable_o)
);

bind mnc_regs mnc_regs_push_check u_push_check (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .apb_req_i (apb_req_i),
  .apb_resp_o(apb_resp_o),
  .push_i    (push),
  .full_i    (queue_full)
);
