module mnc_dec_rot_check
  import mnc_pkg::*;
#(
  parameter int unsigned ZMax = 384,
  parameter int unsigned ElemWidth = 8,
  parameter int unsigned Latency = 2,
  parameter int unsigned GroupLanes = 4,
  // set, the output sum is taken over groups and registered, and out_valid_i is the cycle after
  // the output word
  parameter bit OutputRank = 1'b0,
  localparam int unsigned DataWidth = ZMax * ElemWidth
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic [ZcWidth-1:0]   zc_i,
  input  logic                 split_i,
  input  logic                 in_valid_i,
  input  logic [DataWidth-1:0] in_data_i,
  // halves whose input word is left out of in_data_i and given in the next cycle
  input  logic [1:0]           late_i,
  input  logic [DataWidth-1:0] late_data_i,
  input  logic                 out_valid_i,
  input  logic [DataWidth-1:0] out_data_i,
  output logic                 err_o
);

  // A rotation within the first Zc lanes of each half keeps the sum (xor)
  // of those lanes, so the sum taken before the shifter must reappear after
  // it, whatever the shift.
  localparam int unsigned Half = ZMax / 2;
  localparam int unsigned NumGroups = ZMax / GroupLanes;

  typedef logic [ElemWidth-1:0] elem_t;
  typedef logic [1:0][ElemWidth-1:0] sums_t;

  logic [ZMax-1:0]           lane_used;
  elem_t [NumGroups-1:0]     in_part;
  elem_t [NumGroups-1:0]     part_q;
  elem_t [NumGroups-1:0]     out_part;
  logic [1:0]                late_q;
  sums_t                     late_sum;
  sums_t                     in_sum;
  sums_t                     out_sum;
  sums_t [Latency-2:0]       delay_q;

  always_comb begin
    for (int unsigned j = 0; j < ZMax; j++) begin
      lane_used[j] = split_i ? ZcWidth'(j % Half) < zc_i : ZcWidth'(j) < zc_i;
    end
    in_part  = '0;
    out_part = '0;
    late_sum = '0;
    for (int unsigned j = 0; j < ZMax; j++) begin
      if (lane_used[j]) begin
        in_part[j/GroupLanes]  ^= in_data_i[j*ElemWidth+:ElemWidth];
        out_part[j/GroupLanes] ^= out_data_i[j*ElemWidth+:ElemWidth];
        if (late_q[j/Half]) begin
          late_sum[j/Half] ^= late_data_i[j*ElemWidth+:ElemWidth];
        end
      end
    end
    in_sum = late_sum;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      in_sum[g*GroupLanes/Half] ^= part_q[g];
    end
  end

  // The input sum is taken over groups of lanes first and registered, to
  // keep the tree off the path into the shifter, whose input is late.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q  <= '0;
      late_q  <= '0;
      delay_q <= '0;
    end else begin
      part_q     <= in_valid_i ? in_part : '0;
      late_q     <= in_valid_i ? late_i : '0;
      delay_q[0] <= in_sum;
      for (int unsigned k = 1; k < Latency - 1; k++) begin
        delay_q[k] <= delay_q[k-1];
      end
    end
  end

  // output sum
  if (OutputRank) begin : g_out_rank
    elem_t [NumGroups-1:0] out_part_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_part_q <= '0;
      end else begin
        out_part_q <= out_part;
      end
    end

    always_comb begin
      out_sum = '0;
      for (int unsigned g = 0; g < NumGroups; g++) begin
        out_sum[g*GroupLanes/Half] ^= out_part_q[g];
      end
    end
  end else begin : g_out_direct
    always_comb begin
      out_sum = '0;
      for (int unsigned g = 0; g < NumGroups; g++) begin
        out_sum[g*GroupLanes/Half] ^= out_part[g];
      end
    end
  end

  always_comb begin
    if (split_i) begin
      err_o = out_valid_i && out_sum != delay_q[Latency-2];
    end else begin
      err_o = out_valid_i
           && (out_sum[0] ^ out_sum[1]) != (delay_q[Latency-2][0] ^ delay_q[Latency-2][1]);
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (Latency >= 2 && Half % GroupLanes == 0)
    else $fatal(1, "the check needs two cycles and whole groups in each half");
  end
`endif

endmodule
