module mnc_sched_skid
  import mnc_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_ni,
  input  logic           in_valid_i,
  output logic           in_ready_o,
  input  mnc_dma_rdata_t in_data_i,
  output logic           out_valid_o,
  input  logic           out_ready_i,
  output mnc_dma_rdata_t out_data_o,
  output logic           out_perr_o,
  output logic           tmr_mismatch_o
);

  localparam int unsigned Lanes = AxiDataWidth / 8;

  typedef struct packed {
    logic live;
    logic main;
    logic spare;
  } state_t;

  typedef struct packed {
    logic last;
    logic err;
  } flags_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [Lanes-1:0]        par;
    flags_t [2:0]            flags;
  } word_t;

  function automatic word_t word_of(mnc_dma_rdata_t beat);
    word_t word;
    word.data = beat.data;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      word.par[lane] = ^beat.data[lane*8+:8];
    end
    word.flags = {3{flags_t'({beat.last, beat.err})}};
    return word;
  endfunction

  state_t state;
  state_t state_next;
  word_t  main_q;
  word_t  spare_q;
  logic   take;
  logic   give;
  flags_t flags;

  // ready is low in reset and in the first cycle after it
  assign in_ready_o  = state.live && !state.spare;
  assign take        = in_valid_i && in_ready_o;
  assign out_valid_o = state.main;
  assign give        = state.main && out_ready_i;

  always_comb begin
    state_next      = state;
    state_next.live = 1'b1;
    if (give || !state.main) begin
      state_next.main  = state.spare || take;
      state_next.spare = 1'b0;
    end else if (take) begin
      state_next.spare = 1'b1;
    end
  end

  // a lost or doubled beat would shift the image, so the flags are triplicated
  mnc_tmr_reg #(
    .T(state_t)
  ) u_state (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (state_next),
    .q_o       (state),
    .mismatch_o(tmr_mismatch_o)
  );

  always_ff @(posedge clk_i) begin
    if (give || !state.main) begin
      main_q <= state.spare ? spare_q : word_of(in_data_i);
    end
    if (take && state.main && !give) begin
      spare_q <= word_of(in_data_i);
    end
  end

  // stream flags voted, data checked by lane parity
  assign flags = (main_q.flags[0] & main_q.flags[1]) | (main_q.flags[0] & main_q.flags[2]) |
                 (main_q.flags[1] & main_q.flags[2]);

  always_comb begin
    out_data_o.data = main_q.data;
    out_data_o.last = flags.last;
    out_data_o.err  = flags.err;
  end

  assign out_perr_o = state.main && word_of(out_data_o).par != main_q.par;

  // verilog_format: off
`ifndef SYNTHESIS
  a_spare_behind_main :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state.spare |-> state.main);
  a_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o);
`endif
  // verilog_format: on

endmodule
