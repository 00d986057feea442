module mnc_crc_step #(
  parameter int unsigned Width = 24,
  parameter logic [Width-1:0] Poly = Width'(1),
  parameter int unsigned DataWidth = 128
) (
  input  logic [Width-1:0]     state_i,
  input  logic [DataWidth-1:0] data_i,
  output logic [Width-1:0]     state_o
);

  localparam int unsigned TermWidth = Width + DataWidth;

  typedef logic [Width-1:0][TermWidth-1:0] matrix_t;

  // Each next-state bit is the parity of a constant subset of {data, state}.
  // The subsets are found by running the serial register on masks, data bit 0
  // entering first, so the hardware is one flat xor tree per bit.
  function automatic matrix_t step_matrix();
    matrix_t state;
    logic [TermWidth-1:0] feedback;
    for (int unsigned i = 0; i < Width; i++) begin
      state[i] = TermWidth'(1) << i;
    end
    for (int unsigned t = 0; t < DataWidth; t++) begin
      feedback = state[Width-1] ^ (TermWidth'(1) << (Width + t));
      for (int unsigned i = Width - 1; i > 0; i--) begin
        state[i] = Poly[i] ? state[i-1] ^ feedback : state[i-1];
      end
      state[0] = feedback;
    end
    return state;
  endfunction

  localparam matrix_t StepMatrix = step_matrix();

  logic [TermWidth-1:0] terms;

  assign terms = {data_i, state_i};

  always_comb begin
    for (int unsigned i = 0; i < Width; i++) begin
      state_o[i] = ^(terms & StepMatrix[i]);
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (Poly[0])
    else $fatal(1, "generator must have a constant term");
  end
`endif

endmodule
