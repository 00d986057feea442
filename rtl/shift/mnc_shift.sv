module mnc_shift
  import mnc_pkg::*;
#(
  parameter int unsigned ZMax = 384,
  parameter int unsigned ElemWidth = 8,
  // cleared, the output is the merge of the second cycle, which the caller registers
  parameter bit RegisterOutput = 1'b1,
  // set, valid_o is cleared in a cycle whose control rank fails its check bit
  parameter bit CheckControl = 1'b0,
  localparam int unsigned DataWidth = ZMax * ElemWidth
) (
  input  logic                       clk_i,
  // the assertions' disable iff samples the reset, which is simulation only
  /* verilator lint_off SYNCASYNCNET */
  input  logic                       rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                       valid_i,
  input  logic [DataWidth-1:0]       data_i,
  input  logic [ZcWidth-1:0]         zc_i,
  input  logic                       split_i,
  input  logic [1:0][ShiftWidth-1:0] shift_i,
  output logic                       valid_o,
  output logic [DataWidth-1:0]       data_o
);

  // the rotation by s modulo zc merges two zero-filled shifts of the whole vector, down by s
  // for j < zc - s and up by zc - s for the rest. each stage takes its control from the half
  // of the output element, which is exact in split mode because no element used for an
  // output below zc crosses the middle of the vector.
  localparam int unsigned Half = ZMax / 2;
  localparam int unsigned NumStages = $clog2(ZMax);

  typedef logic [ElemWidth-1:0] elem_t;
  typedef elem_t vec_t[ZMax];
  typedef logic [1:0][ShiftWidth-1:0] ctl_t;

  // controls
  ctl_t               down_amount;
  ctl_t               up_amount;
  logic [ZMax-1:0]    take_down;
  logic [ZMax-1:0]    in_range;

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      down_amount[h] = (split_i && h == 1) ? shift_i[1] : shift_i[0];
      up_amount[h]   = ShiftWidth'(zc_i) - down_amount[h];
    end
  end

  // output element masks, local index against Zc - s and Zc
  always_comb begin
    for (int unsigned j = 0; j < ZMax; j++) begin
      if (split_i && j >= Half) begin
        take_down[j] = ZcWidth'(j - Half) < ZcWidth'(up_amount[1]);
        in_range[j]  = ZcWidth'(j - Half) < zc_i;
      end else begin
        take_down[j] = ZcWidth'(j) < ZcWidth'(up_amount[0]);
        in_range[j]  = ZcWidth'(j) < zc_i;
      end
    end
  end

  // input rank
  vec_t            data_q;
  ctl_t            down_amount_q;
  ctl_t            up_amount_q;
  logic [ZMax-1:0] take_down_q;
  logic [ZMax-1:0] in_range_q;
  logic            valid_mid_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int unsigned j = 0; j < ZMax; j++) begin
        data_q[j] <= data_i[j*ElemWidth+:ElemWidth];
      end
      down_amount_q <= down_amount;
      up_amount_q   <= up_amount;
      take_down_q   <= take_down;
      in_range_q    <= in_range;
    end
  end

  // check bit of the control rank
  logic ctl_err;

  if (CheckControl) begin : g_ctl_check
    logic ctl_par;
    logic ctl_par_q;

    // The mask's share of the bit is predicted, to keep a tree of 2 * ZMax inputs off the
    // control path. A half's take-down mask has up_amount ones and its in-range mask zc ones,
    // within the ranges of a_zc_range and a_shift_range.
    always_comb begin
      ctl_par = ^down_amount ^ ^up_amount ^ up_amount[0][0];
      if (split_i) begin
        ctl_par ^= up_amount[1][0];
      end else begin
        ctl_par ^= zc_i[0];
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        ctl_par_q <= ctl_par;
      end
    end

    assign ctl_err = ^{ctl_par_q, down_amount_q, up_amount_q, take_down_q, in_range_q};
  end else begin : g_no_ctl_check
    assign ctl_err = 1'b0;
  end

  // shift stages
  vec_t down_last;
  vec_t up_last;

  for (genvar k = 0; k < NumStages; k++) begin : g_stage
    localparam int unsigned Step = 1 << k;
    vec_t down_in;
    vec_t up_in;
    vec_t down_out;
    vec_t up_out;

    if (k == 0) begin : g_input
      assign down_in = data_q;
      assign up_in   = data_q;
    end else begin : g_chain
      assign down_in = g_stage[k-1].down_out;
      assign up_in   = g_stage[k-1].up_out;
    end

    for (genvar j = 0; j < ZMax; j++) begin : g_elem
      localparam int unsigned H = (j >= Half) ? 1 : 0;

      if (j + Step < ZMax) begin : g_down
        assign down_out[j] = down_amount_q[H][k] ? down_in[j+Step] : down_in[j];
      end else begin : g_down_edge
        assign down_out[j] = down_amount_q[H][k] ? '0 : down_in[j];
      end

      if (j >= Step) begin : g_up
        assign up_out[j] = up_amount_q[H][k] ? up_in[j-Step] : up_in[j];
      end else begin : g_up_edge
        assign up_out[j] = up_amount_q[H][k] ? '0 : up_in[j];
      end
    end
  end

  assign down_last = g_stage[NumStages-1].down_out;
  assign up_last   = g_stage[NumStages-1].up_out;

  // merge and clear above zc
  logic [DataWidth-1:0] merged;

  for (genvar j = 0; j < ZMax; j++) begin : g_merge
    assign merged[j*ElemWidth+:ElemWidth] = !in_range_q[j] ? '0 :
        take_down_q[j] ? down_last[j] : up_last[j];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_mid_q <= 1'b0;
    end else begin
      valid_mid_q <= valid_i;
    end
  end

  if (RegisterOutput) begin : g_output_rank
    always_ff @(posedge clk_i) begin
      if (valid_mid_q) begin
        data_o <= merged;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_o <= 1'b0;
      end else begin
        valid_o <= valid_mid_q && !ctl_err;
      end
    end
  end else begin : g_no_output_rank
    assign data_o  = merged;
    assign valid_o = valid_mid_q && !ctl_err;
  end

`ifndef SYNTHESIS
  initial begin
    assert (ZMax % 2 == 0 && ZMax >= 4)
    else $fatal(1, "ZMax must be even");
    assert (ShiftLatency == 2)
    else $fatal(1, "the shifter has two register ranks");
  end

  a_zc_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> zc_i >= ZcWidth'(2) && zc_i <= ZcWidth'(split_i ? Half : ZMax));
  a_shift_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> ZcWidth'(shift_i[0]) < zc_i && (!split_i || ZcWidth'(shift_i[1]) < zc_i));
`endif

endmodule
