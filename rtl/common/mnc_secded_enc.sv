module mnc_secded_enc #(
  parameter int unsigned DataWidth = 64,
  localparam int unsigned HammingWidth = mnc_pkg::secded_hamming_bits(DataWidth),
  localparam int unsigned CheckWidth = HammingWidth + 1
) (
  input  logic [DataWidth-1:0]  data_i,
  output logic [CheckWidth-1:0] check_o
);

  logic [HammingWidth-1:0] hamming;

  always_comb begin
    hamming = '0;
    for (int unsigned i = 0; i < DataWidth; i++) begin
      for (int unsigned j = 0; j < HammingWidth; j++) begin
        if (((mnc_pkg::secded_position(i) >> j) & 1) != 0) begin
          hamming[j] = hamming[j] ^ data_i[i];
        end
      end
    end
  end

  // overall parity covers data and hamming bits
  assign check_o = {(^data_i) ^ (^hamming), hamming};

endmodule
