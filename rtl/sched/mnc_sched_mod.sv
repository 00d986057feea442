module mnc_sched_mod
  import mnc_pkg::*;
  import mnc_sched_pkg::*;
(
  input  logic                  clk_i,
  input  logic [ValueWidth-1:0] value_i,
  input  logic [ZcWidth-1:0]    zc_i,
  output logic [ShiftWidth-1:0] shift_o
);

  // radix-8 restoring remainder: each stage compares the remainder with all multiples
  // m * zc << k at once and keeps the largest that fits, so a stage is one subtraction deep.
  // the quotient of a value below 2^ValueWidth by zc >= 2 fits eight bits, three stages.
  localparam int unsigned Radix = 8;
  localparam int unsigned MultWidth = ZcWidth + $clog2(Radix);
  localparam int unsigned WideWidth = MultWidth + 5;

  typedef logic [ValueWidth-1:0] rem_t;
  typedef logic [MultWidth-1:0] mult_t;
  typedef logic [WideWidth-1:0] wide_t;

  // multiples of zc, registered from the held command
  // zc_i is held for the whole stream and the first value arrives many cycles after it
  // changes, so the table lagging zc_i by one cycle is never seen.
  mult_t [Radix-1:0] mult_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned m = 0; m < Radix; m++) begin
      mult_q[m] <= mult_t'(zc_i) * mult_t'(m);
    end
  end

  function automatic rem_t reduce(rem_t rem, mult_t [Radix-1:0] mult, int unsigned k,
                                  int unsigned count);
    rem_t result;
    result = rem;
    for (int unsigned m = 1; m < count; m++) begin
      if ((wide_t'(mult[m]) << k) <= wide_t'(rem)) begin
        result = rem - rem_t'(wide_t'(mult[m]) << k);
      end
    end
    return result;
  endfunction

  rem_t stage0_q;
  rem_t stage1_q;
  rem_t stage2_q;

  // quotient bits 7 to 5
  always_ff @(posedge clk_i) begin
    stage0_q <= reduce(value_i, mult_q, 5, Radix);
  end

  // quotient bits 4 to 2
  always_ff @(posedge clk_i) begin
    stage1_q <= reduce(stage0_q, mult_q, 2, Radix);
  end

  // quotient bits 1 and 0
  always_ff @(posedge clk_i) begin
    stage2_q <= reduce(stage1_q, mult_q, 0, 4);
  end

  assign shift_o = ShiftWidth'(stage2_q);

`ifndef SYNTHESIS
  initial begin
    assert (ValueWidth == 9 && ShiftWidth >= ValueWidth)
    else $fatal(1, "the stages are written for a nine-bit value");
  end
`endif

endmodule
