(* keep_hierarchy *)
module mnc_crc_attach_crc #(
  parameter int unsigned DataWidth = 128,
  localparam int unsigned CrcWidth = 24,
  localparam int unsigned RewindWidth = $clog2(DataWidth),
  localparam int unsigned SerialWidth = $clog2(CrcWidth + 1)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   start_i,
  input  logic [CrcWidth-1:0]    tb_start_i,
  input  logic [RewindWidth-1:0] rewind_i,
  input  logic                   crc16_i,
  input  logic                   word_i,
  input  logic [DataWidth-1:0]   data_i,
  input  logic                   serial_i,
  input  logic [SerialWidth-1:0] serial_pos_i,
  output logic                   rewound_o,
  output logic [CrcWidth-1:0]    tb_o,
  output logic [CrcWidth-1:0]    cb_o
);

  localparam logic [CrcWidth-1:0] PolyCrc24A = 24'h864cfb;
  localparam logic [CrcWidth-1:0] PolyCrc24B = 24'h800063;
  localparam logic [15:0] PolyCrc16 = 16'h1021;
  localparam int unsigned RewindStep = 8;

  logic [CrcWidth-1:0]    tb_q;
  logic [CrcWidth-1:0]    cb_q;
  logic [RewindWidth-1:0] rewind_q;
  logic [CrcWidth-1:0]    next_24a;
  logic [CrcWidth-1:0]    next_24b;
  logic [15:0]            next_16;
  logic [CrcWidth-1:0]    rewind_next;
  logic [2**SerialWidth-1:0] serial_source;
  logic                   serial_bit;
  logic                   serial_feedback;

  mnc_crc_step #(
    .Width    (CrcWidth),
    .Poly     (PolyCrc24A),
    .DataWidth(DataWidth)
  ) u_crc24a (
    .state_i(tb_q),
    .data_i (data_i),
    .state_o(next_24a)
  );

  mnc_crc_step #(
    .Width    (16),
    .Poly     (PolyCrc16),
    .DataWidth(DataWidth)
  ) u_crc16 (
    .state_i(tb_q[15:0]),
    .data_i (data_i),
    .state_o(next_16)
  );

  mnc_crc_step #(
    .Width    (CrcWidth),
    .Poly     (PolyCrc24B),
    .DataWidth(DataWidth)
  ) u_crc24b (
    .state_i(cb_q),
    .data_i (data_i),
    .state_o(next_24b)
  );

  // inverse of one zero-bit step of the crc24a register
  function automatic logic [CrcWidth-1:0] step_back(logic [CrcWidth-1:0] state);
    logic feedback;
    logic [CrcWidth-1:0] folded;
    feedback = state[0];
    folded   = (state ^ (feedback ? PolyCrc24A : '0)) >> 1;
    folded[CrcWidth-1] = feedback;
    return folded;
  endfunction

  // the carried TB state is stepped back by the zero bits that pad the front of the
  // block's first word, so the padded words advance it by exactly the payload length.
  always_comb begin
    rewind_next = tb_q;
    for (int unsigned i = 0; i < RewindStep; i++) begin
      if (RewindWidth'(i) < rewind_q) begin
        rewind_next = step_back(rewind_next);
      end
    end
  end

  // tb crc bits in stream order feed the cb crc one a cycle, which happens only with crc24a
  always_comb begin
    serial_source = '0;
    for (int unsigned i = 0; i < CrcWidth; i++) begin
      serial_source[i] = tb_q[CrcWidth-1-i];
    end
  end

  assign serial_bit      = serial_source[serial_pos_i];
  assign serial_feedback = cb_q[CrcWidth-1] ^ serial_bit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_q     <= '0;
      cb_q     <= '0;
      rewind_q <= '0;
    end else if (start_i) begin
      tb_q     <= tb_start_i;
      cb_q     <= '0;
      rewind_q <= rewind_i;
    end else if (rewind_q != '0) begin
      tb_q     <= rewind_next;
      rewind_q <= rewind_q > RewindWidth'(RewindStep) ? rewind_q - RewindWidth'(RewindStep) : '0;
    end else if (word_i) begin
      tb_q <= crc16_i ? CrcWidth'(next_16) : next_24a;
      cb_q <= next_24b;
    end else if (serial_i) begin
      cb_q <= {cb_q[CrcWidth-2:0], 1'b0} ^ (serial_feedback ? PolyCrc24B : '0);
    end
  end

  assign rewound_o = rewind_q == '0;
  assign tb_o      = tb_q;
  assign cb_o      = cb_q;

endmodule
