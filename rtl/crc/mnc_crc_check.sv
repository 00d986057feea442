(* keep_hierarchy *)
module mnc_crc_check #(
  parameter int unsigned Width = 24,
  parameter int unsigned DataWidth = 128
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 clear_i,
  input  logic                 load_i,
  input  logic [Width-1:0]     load_state_i,
  input  logic                 advance_i,
  input  logic                 check_i,
  input  logic                 multi_i,
  input  logic                 crc16_i,
  input  logic [DataWidth-1:0] word_i,
  input  logic [DataWidth-1:0] out_word_i,
  output logic [Width-1:0]     state_o
);

  localparam logic [Width-1:0] PolyCrc24A = 24'h864cfb;
  localparam logic [Width-1:0] PolyCrc24B = 24'h800063;
  localparam logic [15:0] PolyCrc16 = 16'h1021;

  logic [Width-1:0] state_q;
  logic [Width-1:0] next_24a;
  logic [Width-1:0] next_24b;
  logic [15:0]      next_16;
  logic [Width-1:0] next;
  logic [DataWidth-1:0] data;

  // the word select is built here again, so that the unit's own select is checked as well
  assign data = check_i ? word_i : out_word_i;

  mnc_crc_step #(
    .Width    (Width),
    .Poly     (PolyCrc24A),
    .DataWidth(DataWidth)
  ) u_crc24a (
    .state_i(state_q),
    .data_i (data),
    .state_o(next_24a)
  );

  mnc_crc_step #(
    .Width    (Width),
    .Poly     (PolyCrc24B),
    .DataWidth(DataWidth)
  ) u_crc24b (
    .state_i(state_q),
    .data_i (data),
    .state_o(next_24b)
  );

  mnc_crc_step #(
    .Width    (16),
    .Poly     (PolyCrc16),
    .DataWidth(DataWidth)
  ) u_crc16 (
    .state_i(state_q[15:0]),
    .data_i (data),
    .state_o(next_16)
  );

  always_comb begin
    if (check_i && multi_i) begin
      next = next_24b;
    end else if (crc16_i && !multi_i) begin
      next = Width'(next_16);
    end else begin
      next = next_24a;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else if (clear_i) begin
      state_q <= '0;
    end else if (load_i) begin
      state_q <= load_state_i;
    end else if (advance_i) begin
      state_q <= next;
    end
  end

  assign state_o = state_q;

endmodule
