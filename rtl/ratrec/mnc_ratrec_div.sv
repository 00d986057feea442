module mnc_ratrec_div #(
  parameter  int unsigned NumWidth  = 24,
  parameter  int unsigned DenWidth  = 15,
  parameter  int unsigned QuoWidth  = 24,
  localparam int unsigned StepWidth = $clog2(NumWidth + 1)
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

  typedef struct packed {
    logic                 busy;
    logic [StepWidth-1:0] step;
    logic [NumWidth-1:0]  num;
    logic [DenWidth-1:0]  den;
    logic [DenWidth-1:0]  rem;
    logic [QuoWidth-1:0]  quo;
  } div_t;

  localparam int unsigned DivBits = $bits(div_t);

  div_t                 state_q;
  div_t                 state_d;
  logic [ DenWidth:0]   trial;
  logic                 fits;
  logic [DivBits-1:0]   state_bits;
  logic                 unused_mismatch;

  // long division, one numerator bit shifted in a cycle from the top
  assign trial = {state_q.rem, state_q.num[NumWidth-1]};
  assign fits  = trial >= (DenWidth + 1)'(state_q.den);

  always_comb begin
    state_d = state_q;
    if (start_i) begin
      state_d.busy = 1'b1;
      state_d.step = StepWidth'(NumWidth);
      state_d.num  = num_i;
      state_d.den  = den_i;
      state_d.rem  = '0;
      state_d.quo  = '0;
    end else if (state_q.busy) begin
      state_d.rem  = DenWidth'(fits ? trial - (DenWidth + 1)'(state_q.den) : trial);
      state_d.quo  = {state_q.quo[QuoWidth-2:0], fits};
      state_d.num  = state_q.num << 1;
      state_d.step = state_q.step - 1'b1;
      state_d.busy = state_q.step != StepWidth'(1);
    end
  end

  // the divider state is triplicated, so an upset is outvoted
  mnc_tmr_reg #(
    .T(logic [DivBits-1:0])
  ) u_state (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (state_d),
    .q_o       (state_bits),
    .mismatch_o(unused_mismatch)
  );

  assign state_q = state_bits;
  assign busy_o  = state_q.busy;
  assign done_o  = !state_q.busy;
  assign quo_o   = state_q.quo;
  assign rem_o   = NumWidth'(state_q.rem);

  // verilog_format: off
`ifndef SYNTHESIS
  a_den_nonzero: assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> den_i != '0);
  a_no_restart: assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);
`endif
// verilog_format: on

endmodule
