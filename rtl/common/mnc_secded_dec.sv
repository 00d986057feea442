module mnc_secded_dec #(
  parameter int unsigned DataWidth = 64,
  localparam int unsigned HammingWidth = mnc_pkg::secded_hamming_bits(DataWidth),
  localparam int unsigned CheckWidth = HammingWidth + 1
) (
  input  logic [DataWidth-1:0]  data_i,
  input  logic [CheckWidth-1:0] check_i,
  output logic [DataWidth-1:0]  data_o,
  output logic                  corrected_o,
  output logic                  uncorrectable_o
);

  typedef logic [DataWidth-1:0][HammingWidth-1:0] position_t;

  function automatic position_t positions();
    position_t   table_out;
    int unsigned index;
    table_out = '0;
    index = 0;
    for (int unsigned pos = 3; index < DataWidth; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        table_out[index] = HammingWidth'(pos);
        index++;
      end
    end
    return table_out;
  endfunction

  localparam position_t Position = positions();

  // the received word's overall parity is checked whole, so the recomputed one goes unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CheckWidth-1:0]   check_calc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HammingWidth-1:0] syndrome;
  logic                    parity_error;

  mnc_secded_enc #(
    .DataWidth(DataWidth)
  ) u_enc (
    .data_i (data_i),
    .check_o(check_calc)
  );

  assign syndrome     = check_calc[HammingWidth-1:0] ^ check_i[HammingWidth-1:0];
  assign parity_error = (^data_i) ^ (^check_i);

  // flip the data bit whose position equals the syndrome
  always_comb begin
    for (int unsigned i = 0; i < DataWidth; i++) begin
      data_o[i] = data_i[i] ^ (parity_error && syndrome == Position[i]);
    end
  end

  assign corrected_o     = parity_error;
  assign uncorrectable_o = !parity_error && (syndrome != '0);

endmodule
