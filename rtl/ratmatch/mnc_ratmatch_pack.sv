(* keep_hierarchy *)
module mnc_ratmatch_pack
  import mnc_pkg::*;
#(
  parameter type dma_wdata_t = mnc_dma_wdata_t,
  localparam int unsigned BeatBits = AxiDataWidth,
  localparam int unsigned InBits = 32,
  localparam int unsigned InCountWidth = $clog2(InBits + 1),
  localparam int unsigned ResidueWidth = $clog2(BeatBits)
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,

  // block start with the stream state before it, taken in any state
  input  logic                    start_i,
  input  logic                    last_cb_i,
  input  logic [LenWidth-1:0]     beats_i,
  input  logic [ResidueWidth-1:0] residue_count_i,
  input  logic [BeatBits-1:0]     residue_bits_i,
  output logic                    idle_o,
  output logic                    finish_o,
  output logic [ResidueWidth-1:0] residue_count_o,
  output logic [BeatBits-1:0]     residue_bits_o,

  // interleaved bits
  input  logic                    in_valid_i,
  output logic                    in_ready_o,
  input  logic [InBits-1:0]       in_bits_i,
  input  logic [InCountWidth-1:0] in_count_i,
  input  logic                    in_last_i,

  // write data to the dma
  output logic                    out_valid_o,
  input  logic                    out_ready_i,
  output dma_wdata_t              out_o
);

  localparam int unsigned AccWidth = BeatBits + InBits;
  localparam int unsigned CountWidth = $clog2(AccWidth + 1);

  typedef enum logic [1:0] {
    PackIdle,
    PackRun,
    PackFinish
  } pack_state_e;

  pack_state_e           state_q;
  logic                  last_cb_q;
  logic [LenWidth-1:0]   beats_q;
  logic [LenWidth-1:0]   sent_q;
  logic [AccWidth-1:0]   acc_q;
  logic [CountWidth-1:0] count_q;
  logic                  input_done_q;

  logic                  fifo_ready;
  logic                  flushing;
  logic                  emit;
  logic [CountWidth-1:0] count_kept;
  logic                  in_fire;
  logic [InBits-1:0]     in_mask;
  logic [AccWidth-1:0]   acc_next;
  dma_wdata_t            beat;

  assign flushing   = input_done_q && last_cb_q;
  assign emit       = state_q == PackRun && fifo_ready &&
      (count_q >= CountWidth'(BeatBits) || (flushing && count_q != '0));
  assign count_kept = !emit ? count_q : (count_q >= CountWidth'(BeatBits)) ?
      count_q - CountWidth'(BeatBits) : '0;
  assign in_ready_o = state_q == PackRun && !input_done_q &&
      count_kept <= CountWidth'(BeatBits);
  assign in_fire    = in_valid_i && in_ready_o;

  always_comb begin
    for (int unsigned j = 0; j < InBits; j++) begin
      in_mask[j] = InCountWidth'(j) < in_count_i;
    end
  end

  assign acc_next = (emit ? (acc_q >> BeatBits) : acc_q) |
      (in_fire ? (AccWidth'(in_bits_i & in_mask) << count_kept) : '0);

  always_comb begin
    beat      = '0;
    beat.data = acc_q[BeatBits-1:0];
    beat.last = sent_q == beats_q - LenWidth'(1);
  end

  // The fifo's error is left unused. An error drops out_valid_o of this copy while the fifo
  // holds a beat, and a beat held back in the error cycle leaves this copy a cycle behind, so
  // the copy compare sees every lost or late beat. An error of an empty fifo loses nothing.
  mnc_fifo #(
    .T    (dma_wdata_t),
    .Depth(2)
  ) u_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (start_i),
    .in_valid_i (emit),
    .in_ready_o (fifo_ready),
    .in_data_i  (beat),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_o),
    // verilator lint_off PINCONNECTEMPTY
    .count_o    (),
    .error_o    ()
    // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= PackIdle;
      last_cb_q    <= 1'b0;
      beats_q      <= '0;
      sent_q       <= '0;
      acc_q        <= '0;
      count_q      <= '0;
      input_done_q <= 1'b0;
    end else if (start_i) begin
      // a start clears the packer, so a copy that an upset left running is in step again
      state_q      <= PackRun;
      last_cb_q    <= last_cb_i;
      beats_q      <= beats_i;
      sent_q       <= '0;
      acc_q        <= AccWidth'(residue_bits_i);
      count_q      <= CountWidth'(residue_count_i);
      input_done_q <= 1'b0;
    end else begin
      case (state_q)
        PackRun: begin
          acc_q   <= acc_next;
          count_q <= count_kept + (in_fire ? CountWidth'(in_count_i) : '0);
          if (emit) begin
            sent_q <= sent_q + LenWidth'(1);
          end
          if (in_fire && in_last_i) begin
            input_done_q <= 1'b1;
          end
          if (input_done_q && count_kept < CountWidth'(BeatBits) &&
              (!last_cb_q || count_kept == '0)) begin
            state_q <= PackFinish;
          end
        end
        PackFinish: begin
          state_q <= PackIdle;
        end
        default: begin
          state_q <= PackIdle;
        end
      endcase
    end
  end

  assign idle_o          = state_q == PackIdle;
  assign finish_o        = state_q == PackFinish;
  assign residue_count_o = ResidueWidth'(count_q);
  assign residue_bits_o  = acc_q[BeatBits-1:0];

`ifndef SYNTHESIS
  a_beat_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit |-> sent_q < beats_q);
  a_all_beats: assert property (@(posedge clk_i) disable iff (!rst_ni)
    finish_o |-> sent_q == beats_q);
  a_count_fits: assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q <= CountWidth'(AccWidth));
  a_in_width: assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> in_count_i <= InCountWidth'(InBits));
`endif

endmodule
