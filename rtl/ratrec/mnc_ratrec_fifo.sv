module mnc_ratrec_fifo #(
  parameter type T = logic,
  parameter int unsigned Depth = 2,
  parameter bit CheckData = 1'b1,
  localparam int unsigned CountWidth = $clog2(Depth + 1),
  localparam int unsigned Width = $bits(T),
  localparam int unsigned Groups = (Width + 7) / 8
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  flush_i,
  input  logic                  in_valid_i,
  output logic                  in_ready_o,
  input  T                      in_data_i,
  output logic                  out_valid_o,
  input  logic                  out_ready_i,
  output T                      out_data_o,
  output logic                  out_perr_o,
  output logic [CountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  typedef struct packed {
    logic [PtrWidth-1:0]   wr_ptr;
    logic [PtrWidth-1:0]   rd_ptr;
    logic [CountWidth-1:0] count;
  } ptr_t;

  function automatic logic [Groups-1:0] parity_of(logic [Width-1:0] data);
    logic [Groups*8-1:0] padded;
    logic [Groups-1:0]   parity;
    padded = (Groups * 8)'(data);
    for (int unsigned g = 0; g < Groups; g++) begin
      parity[g] = ^padded[g*8+:8];
    end
    return parity;
  endfunction

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  T                  storage_q [Depth];
  ptr_t              ptr_q;
  ptr_t              ptr_d;
  logic              ptr_mismatch;
  logic              push;
  logic              pop;

  assign in_ready_o  = ptr_q.count != CountWidth'(Depth);
  assign out_valid_o = ptr_q.count != '0;
  assign out_data_o  = storage_q[ptr_q.rd_ptr];
  assign count_o     = ptr_q.count;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  always_comb begin
    ptr_d = ptr_q;
    if (flush_i) begin
      ptr_d = '0;
    end else begin
      if (push) begin
        ptr_d.wr_ptr = next_ptr(ptr_q.wr_ptr);
      end
      if (pop) begin
        ptr_d.rd_ptr = next_ptr(ptr_q.rd_ptr);
      end
      ptr_d.count = ptr_q.count + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // a pointer that slipped would shift every later word, so the pointers are triplicated
  mnc_tmr_reg #(
    .T(logic [$bits(ptr_t)-1:0])
  ) u_ptr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (ptr_d),
    .q_o       (ptr_q),
    .mismatch_o(ptr_mismatch)
  );

  // data storage needs no reset
  always_ff @(posedge clk_i) begin
    if (push && !flush_i) begin
      storage_q[ptr_q.wr_ptr] <= in_data_i;
    end
  end

  if (CheckData) begin : g_parity
    logic [Groups-1:0] parity_q[Depth];

    always_ff @(posedge clk_i) begin
      if (push && !flush_i) begin
        parity_q[ptr_q.wr_ptr] <= parity_of(in_data_i);
      end
    end

    assign out_perr_o = out_valid_o &&
                        parity_of(storage_q[ptr_q.rd_ptr]) != parity_q[ptr_q.rd_ptr];
  end else begin : g_no_parity
    assign out_perr_o = 1'b0;
  end

  logic unused_mismatch;
  assign unused_mismatch = ptr_mismatch;

  // verilog_format: off
`ifndef SYNTHESIS
  a_count_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ptr_q.count <= CountWidth'(Depth));
`endif
  // verilog_format: on

endmodule
