module mnc_sched_mod
  import mnc_pkg::*;
  import mnc_sched_pkg::*;
(
  input  logic                  clk_i,
  input  logic [ValueWidth-1:0] value_i,
  input  logic [ZcWidth-1:0]    zc_i,
  output logic [ShiftWidth-1:0] shift_o
);

  // restoring remainder, one conditional subtraction of zc << k per step. a shift value is
  // below 2^ValueWidth and zc is at least 2, so the quotient fits ValueWidth - 1 bits.
  localparam int unsigned NumSteps = ValueWidth - 1;
  localparam int unsigned WideWidth = ZcWidth + NumSteps;

  typedef logic [WideWidth-1:0] wide_t;

  wide_t rem_in;
  wide_t step0;
  wide_t step1;
  wide_t step2;
  wide_t step3;
  wide_t step4;
  wide_t step5;
  wide_t step6;
  wide_t step7;
  wide_t stage0_q;
  wide_t stage1_q;
  wide_t stage2_q;

  function automatic wide_t reduce(wide_t rem, logic [ZcWidth-1:0] zc, int unsigned k);
    wide_t divisor;
    divisor = wide_t'(zc) << k;
    return (rem >= divisor) ? rem - divisor : rem;
  endfunction

  assign rem_in = wide_t'(value_i);

  // steps 7 to 5
  assign step0 = reduce(rem_in, zc_i, 7);
  assign step1 = reduce(step0, zc_i, 6);
  assign step2 = reduce(step1, zc_i, 5);

  always_ff @(posedge clk_i) begin
    stage0_q <= step2;
  end

  // steps 4 to 2
  assign step3 = reduce(stage0_q, zc_i, 4);
  assign step4 = reduce(step3, zc_i, 3);
  assign step5 = reduce(step4, zc_i, 2);

  always_ff @(posedge clk_i) begin
    stage1_q <= step5;
  end

  // steps 1 and 0
  assign step6 = reduce(stage1_q, zc_i, 1);
  assign step7 = reduce(step6, zc_i, 0);

  always_ff @(posedge clk_i) begin
    stage2_q <= step7;
  end

  assign shift_o = ShiftWidth'(stage2_q);

  logic unused_high;
  assign unused_high = ^stage2_q[WideWidth-1:ShiftWidth];

`ifndef SYNTHESIS
  initial begin
    assert (NumSteps == 8)
    else $fatal(1, "the pipeline is written for eight steps");
  end
`endif

endmodule
