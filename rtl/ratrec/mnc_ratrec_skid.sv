module mnc_ratrec_skid #(
  parameter type T = logic,
  parameter int unsigned VoteBits = 0,
  localparam int unsigned Width = $bits(T),
  localparam int unsigned DataWidth = Width - VoteBits,
  localparam int unsigned Groups = (DataWidth + 7) / 8,
  localparam int unsigned FlagWidth = (VoteBits > 0) ? VoteBits : 1
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic in_valid_i,
  output logic in_ready_o,
  input  T     in_data_i,
  output logic out_valid_o,
  input  logic out_ready_i,
  output T     out_data_o,
  output logic out_perr_o
);

  typedef struct packed {
    logic main;
    logic spare;
  } valid_t;

  typedef struct packed {
    logic [FlagWidth-1:0] copy_a;
    logic [FlagWidth-1:0] copy_b;
  } copies_t;

  function automatic logic [Groups-1:0] parity_of(logic [DataWidth-1:0] data);
    logic [Groups*8-1:0] padded;
    logic [Groups-1:0]   parity;
    padded = (Groups * 8)'(data);
    for (int unsigned g = 0; g < Groups; g++) begin
      parity[g] = ^padded[g*8+:8];
    end
    return parity;
  endfunction

  function automatic copies_t copies_of(logic [FlagWidth-1:0] flags);
    copies_t copies;
    copies.copy_a = flags;
    copies.copy_b = flags;
    return copies;
  endfunction

  logic [Width-1:0] in_word;
  logic [Width-1:0] main_word;

  assign in_word = in_data_i;

  logic              live_q;
  valid_t            valid_q;
  valid_t            valid_next;
  logic              valid_mismatch;
  T                  main_q;
  logic [Groups-1:0] main_par_q;
  copies_t           main_copy_q;
  T                  spare_q;
  logic [Groups-1:0] spare_par_q;
  copies_t           spare_copy_q;
  logic              take;
  logic              give;

  // the spare register takes the word that arrives while the output stalls
  assign in_ready_o  = live_q && !valid_q.spare;
  assign take        = in_valid_i && in_ready_o;
  assign out_valid_o = valid_q.main;
  assign give        = valid_q.main && out_ready_i;

  always_comb begin
    valid_next = valid_q;
    if (give || !valid_q.main) begin
      valid_next.main  = valid_q.spare || take;
      valid_next.spare = 1'b0;
    end else if (take) begin
      valid_next.spare = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // a lost or doubled word would shift the stream, so the valid flags are triplicated
  mnc_tmr_reg #(
    .T(valid_t)
  ) u_valid (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (valid_next),
    .q_o       (valid_q),
    .mismatch_o(valid_mismatch)
  );

  always_ff @(posedge clk_i) begin
    if (give || !valid_q.main) begin
      if (valid_q.spare) begin
        main_q      <= spare_q;
        main_par_q  <= spare_par_q;
        main_copy_q <= spare_copy_q;
      end else begin
        main_q      <= in_data_i;
        main_par_q  <= parity_of(in_word[Width-1:VoteBits]);
        main_copy_q <= copies_of(in_word[FlagWidth-1:0]);
      end
    end else if (take) begin
      spare_q      <= in_data_i;
      spare_par_q  <= parity_of(in_word[Width-1:VoteBits]);
      spare_copy_q <= copies_of(in_word[FlagWidth-1:0]);
    end
  end

  // the low VoteBits (stream flags) are held three times and voted
  assign main_word = main_q;

  if (VoteBits > 0) begin : g_vote
    logic [VoteBits-1:0] own;

    assign own        = main_word[VoteBits-1:0];
    assign out_data_o = T'({main_word[Width-1:VoteBits],
                            (own & main_copy_q.copy_a) | (own & main_copy_q.copy_b) |
                            (main_copy_q.copy_a & main_copy_q.copy_b)});
  end else begin : g_plain
    logic unused_copies;
    assign out_data_o    = main_q;
    assign unused_copies = ^main_copy_q;
  end

  assign out_perr_o = valid_q.main && parity_of(main_word[Width-1:VoteBits]) != main_par_q;

  logic unused_mismatch;
  assign unused_mismatch = valid_mismatch;

  // verilog_format: off
`ifndef SYNTHESIS
  a_no_overflow: assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q.spare |-> valid_q.main);
  a_out_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o);
`endif
  // verilog_format: on

endmodule
