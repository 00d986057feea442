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

  // bit j of the state after k steps back is the parity of the state bits in map k, row j
  typedef logic [RewindStep:0][CrcWidth-1:0][CrcWidth-1:0] back_map_t;

  function automatic back_map_t back_maps();
    back_map_t           maps;
    logic [CrcWidth-1:0] unit;
    maps = '0;
    for (int unsigned i = 0; i < CrcWidth; i++) begin
      unit = CrcWidth'(1) << i;
      for (int unsigned k = 0; k <= RewindStep; k++) begin
        for (int unsigned j = 0; j < CrcWidth; j++) begin
          maps[k][j][i] = unit[j];
        end
        unit = step_back(unit);
      end
    end
    return maps;
  endfunction

  localparam back_map_t BackMaps = back_maps();

  // The carried TB state is stepped back by the zero bits that pad the front of the block's
  // first word, so the padded words advance it by exactly the payload length. Every count of
  // steps is formed from tb_q as one parity per bit, and the count only selects at the end,
  // because a chain of steps, each enabled by the count, is too deep for the clock.
  logic [RewindStep:0][CrcWidth-1:0] back;
  logic [RewindWidth-1:0]            back_steps;

  always_comb begin
    for (int unsigned k = 0; k <= RewindStep; k++) begin
      for (int unsigned j = 0; j < CrcWidth; j++) begin
        back[k][j] = ^(tb_q & BackMaps[k][j]);
      end
    end
  end

  assign back_steps  = (rewind_q > RewindWidth'(RewindStep)) ? RewindWidth'(RewindStep) : rewind_q;
  assign rewind_next = back[back_steps];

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

`ifndef SYNTHESIS
  function automatic logic [CrcWidth-1:0] step_back_by(logic [CrcWidth-1:0] state,
                                                       logic [RewindWidth-1:0] steps);
    logic [CrcWidth-1:0] result;
    result = state;
    for (int unsigned i = 0; i < RewindStep; i++) begin
      if (RewindWidth'(i) < steps) begin
        result = step_back(result);
      end
    end
    return result;
  endfunction

  a_rewind_step: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rewind_next == step_back_by(tb_q, rewind_q));
`endif

endmodule
