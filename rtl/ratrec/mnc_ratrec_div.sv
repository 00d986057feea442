module mnc_ratrec_div #(
  parameter  int unsigned NumWidth  = 24,
  parameter  int unsigned DenWidth  = 15,
  parameter  int unsigned QuoWidth  = 24,
  localparam int unsigned StepWidth = $clog2(QuoWidth + 1),
  localparam int unsigned WideWidth = DenWidth + QuoWidth
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                start_i,
  input  logic [NumWidth-1:0] num_i,
  input  logic [DenWidth-1:0] den_i,
  output logic                busy_o,
  output logic                done_o,
  output logic [QuoWidth-1:0] quo_o,
  output logic [NumWidth-1:0] rem_o
);

  logic                 busy_q;
  logic [StepWidth-1:0] step_q;
  logic [WideWidth-1:0] rem_q;
  logic [WideWidth-1:0] den_q;
  logic [ QuoWidth-1:0] quo_q;
  logic                 fits;

  // restoring division, one quotient bit a cycle from the top
  assign fits = rem_q >= den_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
      rem_q  <= '0;
      den_q  <= '0;
      quo_q  <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      step_q <= StepWidth'(QuoWidth);
      rem_q  <= WideWidth'(num_i);
      den_q  <= WideWidth'(den_i) << (QuoWidth - 1);
      quo_q  <= '0;
    end else if (busy_q) begin
      if (fits) begin
        rem_q <= rem_q - den_q;
      end
      quo_q  <= {quo_q[QuoWidth-2:0], fits};
      den_q  <= den_q >> 1;
      step_q <= step_q - 1'b1;
      busy_q <= step_q != StepWidth'(1);
    end
  end

  assign busy_o = busy_q;
  assign done_o = !busy_q;
  assign quo_o  = quo_q;
  assign rem_o  = rem_q[NumWidth-1:0];

  // verilog_format: off
`ifndef SYNTHESIS
  a_den_nonzero: assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> den_i != '0);
  a_no_restart: assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q);
`endif
// verilog_format: on

endmodule
