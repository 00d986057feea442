(* keep_hierarchy *)
module mnc_dec_iter
  import mnc_pkg::*;
#(
  parameter int unsigned CountWidth = 9,
  localparam int unsigned LayerCountWidth = $clog2(NumLayersMax + 1),
  localparam int unsigned ChecksWidth = LayerCountWidth + ZcWidth,
  localparam int unsigned ScaledWidth = ChecksWidth + ThreshWidth,
  localparam int unsigned ZcThreshWidth = ZcWidth + ThreshWidth
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  // block start
  input  logic                                start_i,
  input  logic                                dual_i,
  input  logic [ZcWidth-1:0]                  zc_i,
  input  logic [IterWidth-1:0]                max_iter_i,
  input  logic                                early_term_i,
  input  logic [2:0][ThreshWidth-1:0]         thresh_i,
  // active layers, counted in the first iteration
  input  logic                                layer_i,
  input  logic [1:0]                          layer_active_i,
  input  logic                                layers_done_i,
  // results of each written layer
  input  logic [1:0]                          flip_i,
  input  logic [1:0]                          flip_en_i,
  input  logic                                flip_core_i,
  input  logic                                fail_i,
  input  logic [1:0][CountWidth-1:0]          fail_count_i,
  input  logic [1:0]                          ext_fail_i,
  input  logic                                fail_core_i,
  // after the last core layer, and at the end of an iteration
  input  logic                                decide_core_i,
  input  logic                                decide_i,
  output logic [1:0]                          running_o,
  output logic                                finish_o,
  output logic [1:0][1:0]                     bin_next_o,
  output logic [1:0][IterWidth-1:0]           iters_o,
  output logic [1:0]                          converged_o
);

  localparam int unsigned FailWidth = ChecksWidth;

  logic [1:0][LayerCountWidth-1:0]  layers_q;
  logic                             layers_done_q;
  logic [1:0][2:0][ScaledWidth-1:0] scaled_q;
  logic [1:0][FailWidth-1:0]        fails_q;
  logic [1:0]                       core_failed_q;
  logic [1:0]                       core_flip_q;
  logic [1:0]                       ext_failed_q;
  logic [1:0]                       ext_flip_q;
  logic [1:0]                       ext_clean_q;
  logic [1:0]                       running_q;
  logic [1:0][1:0]                  bin_q;
  logic [1:0][IterWidth-1:0]        iter_q;
  logic [1:0]                       converged_q;

  // bin thresholds scaled by the number of checks, fixed after the first iteration
  // The product with Zc is registered apart from the one with the layer count,
  // because Zc comes from the voted block state and two multipliers in a row
  // do not fit the cycle. Both are loaded in every cycle and settle long
  // before the first decision.
  logic [2:0][ZcThreshWidth-1:0] thresh_zc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thresh_zc_q <= '0;
    end else begin
      for (int unsigned i = 0; i < 3; i++) begin
        thresh_zc_q[i] <= ZcThreshWidth'(thresh_i[i]) * ZcThreshWidth'(zc_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layers_q      <= '0;
      layers_done_q <= 1'b0;
      scaled_q      <= '0;
    end else if (start_i) begin
      layers_q      <= '0;
      layers_done_q <= 1'b0;
    end else begin
      if (layer_i && !layers_done_q) begin
        for (int unsigned h = 0; h < 2; h++) begin
          layers_q[h] <= layers_q[h] + LayerCountWidth'(layer_active_i[h]);
        end
      end
      if (layers_done_i) begin
        layers_done_q <= 1'b1;
      end
      for (int unsigned h = 0; h < 2; h++) begin
        for (int unsigned i = 0; i < 3; i++) begin
          scaled_q[h][i] <= ScaledWidth'(thresh_zc_q[i]) * ScaledWidth'(layers_q[h]);
        end
      end
    end
  end

  // failed checks of all layers for the bin, and the failed checks and sign
  // flips of the core and extension layers for convergence
  // The failed-lane counts and the flips come late in the cycle, so they are
  // registered as they arrive and added a cycle later. The decision follows
  // the count of the layer that it ends with one cycle between them, so the
  // bin takes the sum with the held count, and the flips of that layer's last
  // write are in the flags by then.
  logic [1:0][CountWidth-1:0] fail_count_q;
  logic [1:0]                 flip_q;
  logic [1:0]                 flip_en_q;
  logic                       flip_core_q;
  logic [1:0]                 fail_any;
  logic [1:0][FailWidth-1:0]  fail_add;
  logic [1:0][FailWidth-1:0]  fails_bin;
  logic [1:0]                 flip_seen;
  logic [1:0]                 flip_core;
  logic [1:0]                 flip_ext;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_count_q <= '0;
      flip_q       <= '0;
      flip_en_q    <= '0;
      flip_core_q  <= 1'b0;
    end else if (start_i) begin
      fail_count_q <= '0;
      flip_en_q    <= '0;
    end else begin
      fail_count_q <= fail_i ? fail_count_i : '0;
      flip_q       <= flip_i;
      flip_en_q    <= flip_en_i;
      flip_core_q  <= flip_core_i;
    end
  end

  always_comb begin
    fail_any[0] = fail_count_i[0] != '0 || (!dual_i && fail_count_i[1] != '0);
    fail_any[1] = dual_i && fail_count_i[1] != '0;
    fail_add    = '0;
    if (dual_i) begin
      for (int unsigned h = 0; h < 2; h++) begin
        fail_add[h] = FailWidth'(fail_count_q[h]);
      end
      flip_seen = flip_q & flip_en_q;
    end else begin
      fail_add[0] = FailWidth'(fail_count_q[0]) + FailWidth'(fail_count_q[1]);
      flip_seen   = {1'b0, flip_en_q[0] && flip_q != 2'b00};
    end
    for (int unsigned h = 0; h < 2; h++) begin
      fails_bin[h] = fails_q[h] + fail_add[h];
    end
    flip_core = flip_core_q ? flip_seen : 2'b00;
    flip_ext  = flip_core_q ? 2'b00 : flip_seen;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fails_q       <= '0;
      core_failed_q <= '0;
      core_flip_q   <= '0;
      ext_failed_q  <= '0;
      ext_flip_q    <= '0;
      ext_clean_q   <= '0;
    end else if (start_i) begin
      fails_q       <= '0;
      core_failed_q <= '0;
      core_flip_q   <= '0;
      ext_failed_q  <= '0;
      ext_flip_q    <= '0;
      ext_clean_q   <= '0;
    end else if (decide_i) begin
      fails_q       <= '0;
      core_failed_q <= '0;
      core_flip_q   <= '0;
      ext_failed_q  <= '0;
      ext_flip_q    <= '0;
      ext_clean_q   <= ~ext_failed_q & ~ext_flip_q;
    end else begin
      for (int unsigned h = 0; h < 2; h++) begin
        fails_q[h] <= fails_bin[h];
        if (fail_i && fail_core_i && fail_any[h]) begin
          core_failed_q[h] <= 1'b1;
        end
        if (fail_i && !fail_core_i && ext_fail_i[h]) begin
          ext_failed_q[h] <= 1'b1;
        end
      end
      core_flip_q <= core_flip_q | flip_core;
      ext_flip_q  <= ext_flip_q | flip_ext;
    end
  end

  // Convergence needs one pass over every active layer with no failed check
  // and no flip of a core column, either the extension layers of the last
  // iteration and the core layers of this one, or this whole iteration.
  logic [1:0]      core_clean;
  logic [1:0]      converged_core;
  logic [1:0]      converged_end;
  logic [1:0]      stop_core;
  logic [1:0]      stop_end;
  logic [1:0]      next_iter;
  logic [1:0]      running_next;
  logic [1:0][1:0] next_bin;

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      core_clean[h]     = !core_failed_q[h] && !core_flip_q[h];
      converged_core[h] = core_clean[h] && ext_clean_q[h];
      converged_end[h]  = core_clean[h] && !ext_failed_q[h] && !ext_flip_q[h];
      stop_core[h]      = decide_core_i && running_q[h] && converged_core[h]
                       && (early_term_i || iter_q[h] == max_iter_i);
      stop_end[h]       = decide_i && running_q[h] && !stop_core[h]
                       && (iter_q[h] == max_iter_i || (early_term_i && converged_end[h]));
      next_iter[h]      = decide_i && running_q[h] && !stop_core[h] && !stop_end[h];
      running_next[h]   = running_q[h] && !stop_core[h] && !stop_end[h];
      next_bin[h]       = '0;
      for (int unsigned i = 0; i < 3; i++) begin
        if ({fails_bin[h], 8'd0} >= (FailWidth + 8)'(scaled_q[h][i])) begin
          next_bin[h] = next_bin[h] + 2'd1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q   <= '0;
      bin_q       <= '0;
      iter_q      <= '0;
      converged_q <= '0;
    end else if (start_i) begin
      running_q   <= {dual_i, 1'b1};
      bin_q       <= {2'd3, 2'd3};
      iter_q      <= {IterWidth'(1), IterWidth'(1)};
      converged_q <= '0;
    end else begin
      running_q <= running_next;
      for (int unsigned h = 0; h < 2; h++) begin
        if (decide_i && running_q[h] && !stop_core[h]) begin
          converged_q[h] <= converged_end[h];
        end else if (decide_core_i && running_q[h]) begin
          converged_q[h] <= converged_core[h];
        end
        if (next_iter[h]) begin
          iter_q[h] <= iter_q[h] + IterWidth'(1);
          bin_q[h]  <= next_bin[h];
        end
      end
    end
  end

  // bin of the next cycle, so that the caller can register its alpha
  always_comb begin
    bin_next_o = bin_q;
    if (start_i) begin
      bin_next_o = {2'd3, 2'd3};
    end else begin
      for (int unsigned h = 0; h < 2; h++) begin
        if (next_iter[h]) begin
          bin_next_o[h] = next_bin[h];
        end
      end
    end
  end

  assign running_o   = running_q;
  assign finish_o    = (decide_core_i || decide_i) && running_q != 2'b00 && running_next == 2'b00;
  assign converged_o = converged_q;

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      iters_o[h] = (h == 0 || dual_i) ? iter_q[h] : '0;
    end
  end

`ifndef SYNTHESIS
  a_fail_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fails_bin[0] >= fails_q[0] && fails_bin[1] >= fails_q[1]);
  a_layers_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decide_i |-> layers_done_q);
  a_max_iter :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> max_iter_i != '0);
  a_decide_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decide_i |-> !fail_i && flip_en_i == 2'b00 && flip_en_q == 2'b00);
`endif

endmodule
