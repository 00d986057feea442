(* keep_hierarchy *)
module mnc_ratmatch_div #(
  parameter  int unsigned NumWidth  = 24,
  parameter  int unsigned DenWidth  = 15,
  localparam int unsigned CountWidth = $clog2(NumWidth + 1)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                start_i,
  input  logic [NumWidth-1:0] num_i,
  input  logic [DenWidth-1:0] den_i,
  output logic                busy_o,
  output logic [NumWidth-1:0] quo_o,
  output logic [DenWidth-1:0] rem_o
);

  logic                  busy_q;
  logic [CountWidth-1:0] count_q;
  logic [NumWidth-1:0]   num_q;
  logic [DenWidth-1:0]   den_q;
  logic [DenWidth-1:0]   rem_q;
  logic [DenWidth:0]     trial;
  logic [DenWidth:0]     shifted;

  // long division, one quotient bit a cycle, numerator bits shifted in from the top
  assign shifted = {rem_q, num_q[NumWidth-1]};
  assign trial   = shifted - {1'b0, den_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      count_q <= '0;
      num_q   <= '0;
      den_q   <= '0;
      rem_q   <= '0;
    end else if (start_i) begin
      busy_q  <= 1'b1;
      count_q <= CountWidth'(NumWidth);
      num_q   <= num_i;
      den_q   <= den_i;
      rem_q   <= '0;
    end else if (busy_q) begin
      if (!trial[DenWidth]) begin
        rem_q <= trial[DenWidth-1:0];
      end else begin
        rem_q <= shifted[DenWidth-1:0];
      end
      num_q   <= {num_q[NumWidth-2:0], !trial[DenWidth]};
      count_q <= count_q - CountWidth'(1);
      busy_q  <= count_q != CountWidth'(1);
    end
  end

  assign busy_o = busy_q;
  assign quo_o  = num_q;
  assign rem_o  = rem_q;

`ifndef SYNTHESIS
  a_den_nonzero: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> den_i != '0);
  a_no_restart: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> !busy_q);
`endif

endmodule
