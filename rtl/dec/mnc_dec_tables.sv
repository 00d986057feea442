module mnc_dec_tables
  import mnc_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       clear_i,
  // column lookup
  input  logic [ColWidth-1:0]        look_col_i,
  output logic [1:0]                 written_o,
  output logic [1:0][ShiftWidth-1:0] offset_o,
  output logic                       par_err_o,
  output logic                       rec_err_o,
  // column update by a landed write
  input  logic                       update_i,
  input  logic [ColWidth-1:0]        update_col_i,
  input  logic [1:0]                 update_we_i,
  input  logic [ShiftWidth-1:0]      update_offset_i,
  // layer record validity
  input  logic                       rec_look_i,
  input  logic [LayerWidth-1:0]      rec_look_layer_i,
  output logic [1:0]                 rec_valid_o,
  input  logic                       rec_set_i,
  input  logic [LayerWidth-1:0]      rec_set_layer_i,
  input  logic [1:0]                 rec_set_we_i
);

  logic [1:0][NumColsMax-1:0]                  written_q;
  logic [1:0][NumColsMax-1:0][ShiftWidth-1:0] offset_q;
  logic [1:0][NumColsMax-1:0]                  parity_q;
  logic [1:0][NumLayersMax-1:0]                rec_valid_q;
  logic [NumLayersMax-1:0]                     rec_parity_q;

  // lookup, with the write of this cycle passed through
  // An index past the tables reads entry 0, so the result stays defined.
  logic [ColWidth-1:0]   look;
  logic [LayerWidth-1:0] rec_look;
  logic [1:0]            bypass;
  logic [1:0]            stored_err;

  assign look     = (look_col_i < ColWidth'(NumColsMax)) ? look_col_i : '0;
  assign rec_look = (rec_look_layer_i < LayerWidth'(NumLayersMax)) ? rec_look_layer_i : '0;

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      bypass[h]     = update_i && update_we_i[h] && update_col_i == look_col_i;
      stored_err[h] = ^{written_q[h][look], offset_q[h][look], parity_q[h][look]};
      if (bypass[h]) begin
        written_o[h] = 1'b1;
        offset_o[h]  = update_offset_i;
      end else begin
        written_o[h] = written_q[h][look];
        offset_o[h]  = offset_q[h][look];
      end
    end
    par_err_o = |(stored_err & ~bypass);
  end

  assign rec_valid_o = {rec_valid_q[1][rec_look], rec_valid_q[0][rec_look]};
  assign rec_err_o   = rec_look_i && ^{rec_valid_o, rec_parity_q[rec_look]}
                    || rec_set_i && ^{rec_valid_q[1][rec_set_layer_i], rec_valid_q[0][rec_set_layer_i],
                                      rec_parity_q[rec_set_layer_i]};

  // written bits and offsets
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      offset_q  <= '0;
      parity_q  <= '0;
    end else if (clear_i) begin
      written_q <= '0;
      offset_q  <= '0;
      parity_q  <= '0;
    end else if (update_i) begin
      for (int unsigned h = 0; h < 2; h++) begin
        if (update_we_i[h]) begin
          written_q[h][update_col_i] <= 1'b1;
          offset_q[h][update_col_i]  <= update_offset_i;
          parity_q[h][update_col_i]  <= ~^update_offset_i;
        end
      end
    end
  end

  // record valid bits, with a parity bit per layer over both halves
  logic [1:0] rec_set_next;

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      rec_set_next[h] = rec_valid_q[h][rec_set_layer_i] || rec_set_we_i[h];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q  <= '0;
      rec_parity_q <= '0;
    end else if (clear_i) begin
      rec_valid_q  <= '0;
      rec_parity_q <= '0;
    end else if (rec_set_i) begin
      for (int unsigned h = 0; h < 2; h++) begin
        rec_valid_q[h][rec_set_layer_i] <= rec_set_next[h];
      end
      rec_parity_q[rec_set_layer_i] <= ^rec_set_next;
    end
  end

`ifndef SYNTHESIS
  a_update_col :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_i |-> update_col_i < ColWidth'(NumColsMax));
  a_rec_layer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_set_i |-> rec_set_layer_i < LayerWidth'(NumLayersMax));
`endif

endmodule
