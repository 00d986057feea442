module mnc_secded_enc #(
  parameter int unsigned DataWidth = 64,
  localparam int unsigned HammingWidth = mnc_pkg::secded_hamming_bits(DataWidth),
  localparam int unsigned CheckWidth = HammingWidth + 1
) (
  input  logic [DataWidth-1:0]  data_i,
  output logic [CheckWidth-1:0] check_o
);

  typedef logic [HammingWidth-1:0][DataWidth-1:0] mask_t;

  // data bits covered by each hamming bit, from the codeword positions
  function automatic mask_t coverage();
    mask_t       masks;
    int unsigned index;
    masks = '0;
    index = 0;
    for (int unsigned pos = 3; index < DataWidth; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        for (int unsigned j = 0; j < HammingWidth; j++) begin
          masks[j][index] = ((pos >> j) & 1) != 0;
        end
        index++;
      end
    end
    return masks;
  endfunction

  localparam mask_t Coverage = coverage();

  logic [HammingWidth-1:0] hamming;

  always_comb begin
    for (int unsigned j = 0; j < HammingWidth; j++) begin
      hamming[j] = ^(data_i & Coverage[j]);
    end
  end

  // overall parity covers data and hamming bits
  assign check_o = {(^data_i) ^ (^hamming), hamming};

endmodule
