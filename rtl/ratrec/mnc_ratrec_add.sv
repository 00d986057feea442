(* keep_hierarchy *)
module mnc_ratrec_add #(
  parameter int unsigned ChW = 8,
  parameter int unsigned ChunkLanes = 32
) (
  input  logic [ChunkLanes-1:0][ChW-1:0] base_i,
  input  logic [ChunkLanes-1:0][  ChW:0] vals_i,
  input  logic [ChunkLanes-1:0]          mask_i,
  output logic [ChunkLanes-1:0][ChW-1:0] sum_o
);

  localparam logic signed [ChW:0] Limit = (ChW + 1)'((1 << (ChW - 1)) - 1);

  // saturating add of the masked lanes
  always_comb begin
    for (int unsigned a = 0; a < ChunkLanes; a++) begin
      logic signed [ChW:0] sum;
      sum = $signed({base_i[a][ChW-1], base_i[a]}) + (ChW + 1)'($signed(vals_i[a][ChW-1:0]));
      if (!mask_i[a]) begin
        sum_o[a] = base_i[a];
      end else if (sum > Limit) begin
        sum_o[a] = ChW'(Limit);
      end else if (sum < -Limit) begin
        sum_o[a] = ChW'(-Limit);
      end else begin
        sum_o[a] = sum[ChW-1:0];
      end
    end
  end

  logic unused_parity;
  assign unused_parity = ^vals_i;

endmodule
