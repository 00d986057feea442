module mnc_tmr_reg_check #(
  parameter int unsigned Width = 1,
  parameter logic [Width-1:0] ResetValue = '0
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             en_i,
  input logic [Width-1:0] d_i,
  input logic [Width-1:0] q_o,
  input logic             mismatch_o,
  input logic [Width-1:0] copy0_i,
  input logic [Width-1:0] copy1_i,
  input logic [Width-1:0] copy2_i,
  input logic [      2:0] upset_i
);

  // register without upsets
  logic [Width-1:0] reference_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reference_q <= ResetValue;
    end else if (en_i) begin
      reference_q <= d_i;
    end
  end

  logic [2:0] wrong;

  assign wrong = {copy2_i != reference_q, copy1_i != reference_q, copy0_i != reference_q};

  // verilog_format: off
`ifdef FORMAL
  // copies that were wrong, and were not upset again, at the last edge
  logic [2:0] stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else begin
      stale_q <= wrong & ~upset_i;
    end
  end

  a_output_holds: assert property (@(posedge clk_i) !rst_ni || q_o == reference_q);
  a_one_copy_wrong: assert property (@(posedge clk_i) !rst_ni || (wrong & (wrong - 1'b1)) == '0);
  a_flagged: assert property (@(posedge clk_i) !rst_ni || mismatch_o == (wrong != '0));
  a_repaired: assert property (@(posedge clk_i) !rst_ni || (wrong & stale_q) == '0);

  c_repaired: cover property (@(posedge clk_i) rst_ni && stale_q[1] && wrong == '0 && !en_i);
`else
  a_output_holds: assert property (@(posedge clk_i) disable iff (!rst_ni)
    q_o == reference_q);
  a_one_copy_wrong: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wrong & (wrong - 1'b1)) == '0);
  a_flagged: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mismatch_o == (wrong != '0));
  a_repaired_0: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wrong[0] && !upset_i[0] |=> !wrong[0]);
  a_repaired_1: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wrong[1] && !upset_i[1] |=> !wrong[1]);
  a_repaired_2: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wrong[2] && !upset_i[2] |=> !wrong[2]);

  c_repaired: cover property (@(posedge clk_i) disable iff (!rst_ni)
    wrong[1] ##1 wrong == '0);
`endif
  // verilog_format: on

endmodule
