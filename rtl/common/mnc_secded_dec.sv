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

  logic [CheckWidth-1:0]   check_calc;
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
    data_o = data_i;
    for (int unsigned i = 0; i < DataWidth; i++) begin
      if (parity_error && syndrome == HammingWidth'(mnc_pkg::secded_position(i))) begin
        data_o[i] = ~data_i[i];
      end
    end
  end

  assign corrected_o     = parity_error;
  assign uncorrectable_o = !parity_error && (syndrome != '0);

endmodule
