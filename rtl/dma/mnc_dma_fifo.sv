module mnc_dma_fifo #(
  parameter type T = logic,
  parameter int unsigned Depth = 2,
  parameter bit TmrData = 1'b1,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  in_valid_i,
  output logic                  in_ready_o,
  input  T                      in_data_i,
  output logic                  out_valid_o,
  input  logic                  out_ready_i,
  output T                      out_data_o,
  output logic [CountWidth-1:0] count_o,
  output logic                  tmr_mismatch_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  typedef struct packed {
    logic [PtrWidth-1:0]   wr_ptr;
    logic [PtrWidth-1:0]   rd_ptr;
    logic [CountWidth-1:0] count;
  } pointers_t;

  typedef T [Depth-1:0] storage_t;

  pointers_t pointers;
  pointers_t pointers_next;
  storage_t  storage;
  logic      push;
  logic      pop;
  logic      pointers_mismatch;
  logic      storage_mismatch;

  assign in_ready_o  = pointers.count != CountWidth'(Depth);
  assign out_valid_o = pointers.count != '0;
  assign out_data_o  = storage[pointers.rd_ptr];
  assign count_o     = pointers.count;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    pointers_next = pointers;
    if (push) begin
      pointers_next.wr_ptr = next_ptr(pointers.wr_ptr);
    end
    if (pop) begin
      pointers_next.rd_ptr = next_ptr(pointers.rd_ptr);
    end
    pointers_next.count = pointers.count + CountWidth'(push) - CountWidth'(pop);
  end

  mnc_tmr_reg #(
    .T(pointers_t)
  ) u_ptr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (pointers_next),
    .q_o       (pointers),
    .mismatch_o(pointers_mismatch)
  );

  // storage, triplicated when its words carry no check of their own
  if (TmrData) begin : g_tmr_data
    storage_t storage_next;

    always_comb begin
      storage_next = storage;
      if (push) begin
        storage_next[pointers.wr_ptr] = in_data_i;
      end
    end

    mnc_tmr_reg #(
      .T(storage_t)
    ) u_storage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (push),
      .d_i       (storage_next),
      .q_o       (storage),
      .mismatch_o(storage_mismatch)
    );
  end else begin : g_plain_data
    storage_t storage_q;

    always_ff @(posedge clk_i) begin
      if (push) begin
        storage_q[pointers.wr_ptr] <= in_data_i;
      end
    end

    assign storage          = storage_q;
    assign storage_mismatch = 1'b0;
  end

  assign tmr_mismatch_o = pointers_mismatch || storage_mismatch;

  // verilog_format: off
`ifndef SYNTHESIS
  a_count_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pointers.count <= CountWidth'(Depth));
  a_out_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o));
`endif
  // verilog_format: on

endmodule
