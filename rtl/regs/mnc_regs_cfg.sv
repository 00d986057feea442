module mnc_regs_cfg #(
  parameter int unsigned NumRegs = 10,
  parameter int unsigned NumStage = 10,
  parameter logic [NumRegs-1:0][31:0] Mask = '1,
  parameter logic [NumRegs-1:0][31:0] ResetValue = '0,
  parameter int unsigned IndexWidth = 8
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic        [31:0]                 wdata_i,
  input  logic        [ NumRegs-1:0]         write_i,
  output logic        [ NumRegs-1:0][31:0]   cfg_o,
  output logic        [ NumRegs-1:0]         err_o,
  input  logic        [NumStage-1:0]         stage_write_i,
  output logic        [NumStage-1:0][31:0]   stage_o,
  output logic        [NumStage-1:0]         stage_err_o,
  input  logic                               log_busy_i,
  output logic                               report_o,
  output logic        [IndexWidth-1:0]       report_index_o,
  output logic                               tmr_mismatch_o
);

  // configuration registers with parity
  logic [NumRegs-1:0][31:0] cfg_q;
  logic [NumRegs-1:0]       cfg_parity_q;

  for (genvar i = 0; i < NumRegs; i++) begin : gen_cfg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q[i]        <= ResetValue[i];
        cfg_parity_q[i] <= ^ResetValue[i];
      end else if (write_i[i]) begin
        cfg_q[i]        <= wdata_i & Mask[i];
        cfg_parity_q[i] <= ^(wdata_i & Mask[i]);
      end
    end
    assign err_o[i] = (^cfg_q[i]) != cfg_parity_q[i];
  end

  assign cfg_o = cfg_q;

  // descriptor staging with parity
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

  // one log entry per error, lowest register first
  logic [NumRegs-1:0] reported;
  logic [NumRegs-1:0] reported_next;
  logic [NumRegs-1:0] unreported;
  logic [NumRegs-1:0] lowest;

  assign unreported = err_o & ~reported;
  assign lowest     = unreported & (~unreported + 1'b1);
  assign report_o   = |unreported;

  always_comb begin
    report_index_o = '0;
    for (int i = NumRegs - 1; i >= 0; i--) begin
      if (unreported[i]) begin
        report_index_o = IndexWidth'(i);
      end
    end
  end

  always_comb begin
    reported_next = reported & err_o;
    if (!log_busy_i) begin
      reported_next |= lowest;
    end
  end

  mnc_tmr_reg #(
    .T(logic [NumRegs-1:0])
  ) u_reported (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (reported_next),
    .q_o       (reported),
    .mismatch_o(tmr_mismatch_o)
  );

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (NumRegs <= (1 << IndexWidth))
    else $fatal(1, "the report index is too narrow for the register count");
  end
`endif
  // verilog_format: on

endmodule
