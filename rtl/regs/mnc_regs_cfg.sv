module mnc_regs_cfg #(
  parameter int unsigned NumRegs = 10,
  parameter int unsigned NumStage = 10,
  parameter logic [NumRegs-1:0][31:0] Mask = '1,
  parameter logic [NumRegs-1:0][31:0] ResetValue = '0
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic        [31:0]                 wdata_i,
  input  logic        [ NumRegs-1:0]         write_i,
  output logic        [ NumRegs-1:0][31:0]   cfg_o,
  input  logic        [NumStage-1:0]         stage_write_i,
  output logic        [NumStage-1:0][31:0]   stage_o,
  output logic        [NumStage-1:0]         stage_err_o,
  output logic                               tmr_mismatch_o
);

  // voted configuration registers
  logic [NumRegs-1:0][31:0] cfg_next;

  always_comb begin
    cfg_next = cfg_o;
    for (int i = 0; i < NumRegs; i++) begin
      if (write_i[i]) begin
        cfg_next[i] = wdata_i & Mask[i];
      end
    end
  end

  mnc_tmr_reg #(
    .T         (logic [NumRegs-1:0][31:0]),
    .ResetValue(ResetValue)
  ) u_value (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (|write_i),
    .d_i       (cfg_next),
    .q_o       (cfg_o),
    .mismatch_o(tmr_mismatch_o)
  );

  // Staging words keep parity only. A word with an error refuses the push, so software sees it
  // before any job is made from the word.
  logic [NumStage-1:0][31:0] stage_q;
  logic [NumStage-1:0]       stage_parity_q;

  for (genvar w = 0; w < NumStage; w++) begin : gen_stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_q[w]        <= '0;
        stage_parity_q[w] <= 1'b0;
      end else if (stage_write_i[w]) begin
        stage_q[w]        <= wdata_i;
        stage_parity_q[w] <= ^wdata_i;
      end
    end
    assign stage_err_o[w] = (^stage_q[w]) != stage_parity_q[w];
  end

  assign stage_o = stage_q;

endmodule
