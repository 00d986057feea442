module mnc_fifo_check #(
  parameter int unsigned Width = 1,
  parameter int unsigned Depth = 2,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  flush_i,
  input logic                  in_valid_i,
  input logic                  in_ready_o,
  input logic [     Width-1:0] in_data_i,
  input logic                  out_valid_o,
  input logic                  out_ready_i,
  input logic [     Width-1:0] out_data_o,
  input logic [CountWidth-1:0] count_o,
  input logic                  error_o
);

  logic push;
  logic pop;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // the tracked word is an arbitrary push, chosen freely in a proof and at random in simulation
  logic pick;

`ifdef FORMAL
  (* anyseq *) logic pick_free;
  assign pick = pick_free;
`else
  logic pick_q;

  always_ff @(posedge clk_i) begin
    pick_q <= ($urandom_range(3) == 0);
  end

  assign pick = pick_q;
`endif

  // reference fill level, emptied with the fifo when it reports a broken count
  logic [CountWidth-1:0] level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (flush_i || error_o) begin
      level_q <= '0;
    end else begin
      level_q <= level_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // tracked word and the number of words ahead of it
  logic                  tracking_q;
  logic [     Width-1:0] tracked_q;
  logic [CountWidth-1:0] ahead_q;
  logic                  track_start;
  logic                  track_out;
  logic                  delivered_q;

  assign track_start = pick && push && !tracking_q;
  assign track_out   = tracking_q && pop && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q  <= 1'b0;
      ahead_q     <= '0;
      delivered_q <= 1'b0;
    end else if (flush_i || error_o) begin
      tracking_q  <= 1'b0;
      ahead_q     <= '0;
      delivered_q <= 1'b0;
    end else begin
      delivered_q <= track_out;
      if (track_start) begin
        tracking_q <= 1'b1;
        ahead_q    <= level_q - CountWidth'(pop);
      end else if (track_out) begin
        tracking_q <= 1'b0;
      end else if (tracking_q && pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_start) begin
      tracked_q <= in_data_i;
    end
  end

  // verilog_format: off
`ifdef FORMAL
  logic checks_on;

  assign checks_on = rst_ni && !flush_i;

  a_count_matches: assert property (@(posedge clk_i) !rst_ni || count_o == level_q);
  a_intact: assert property (@(posedge clk_i) !rst_ni || !error_o);
  a_count_range: assert property (@(posedge clk_i) !rst_ni || count_o <= CountWidth'(Depth));
  a_ready_level: assert property (@(posedge clk_i) !rst_ni || in_ready_o == (level_q != CountWidth'(Depth)));
  a_valid_level: assert property (@(posedge clk_i) !rst_ni || out_valid_o == (level_q != '0));
  a_tracked_inside: assert property (@(posedge clk_i) !checks_on || !tracking_q || ahead_q < level_q);
  a_tracked_order: assert property (@(posedge clk_i) !checks_on || !track_out || out_data_o == tracked_q);
  a_tracked_once: assert property (@(posedge clk_i) !checks_on || !delivered_q || !tracking_q);

  c_tracked_full: cover property (@(posedge clk_i) checks_on && track_out && count_o == CountWidth'(Depth));
`else
  a_count_matches: assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_o == level_q);
  a_intact: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !error_o);
  a_count_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_o <= CountWidth'(Depth));
  a_ready_level: assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ready_o == (level_q != CountWidth'(Depth)));
  a_valid_level: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o == (level_q != '0));
  a_tracked_inside: assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    tracking_q |-> ahead_q < level_q);
  a_tracked_order: assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    track_out |-> out_data_o == tracked_q);
  a_tracked_once: assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    track_out |=> !tracking_q);

  c_tracked_full: cover property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    track_out && count_o == CountWidth'(Depth));
`endif
  // verilog_format: on

endmodule
