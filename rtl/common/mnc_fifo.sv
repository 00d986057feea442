module mnc_fifo #(
  parameter type T = logic,
  parameter int unsigned Depth = 2,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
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
  output logic [CountWidth-1:0] count_o,
  output logic                  error_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  // wide enough for a distance of -(Depth - 1) to 2 Depth - 1 and every count value
  localparam int unsigned DistWidth = CountWidth + 2;

  typedef struct packed {
    logic                wrap;
    logic [PtrWidth-1:0] index;
  } ptr_t;

  T                      storage_q [Depth];
  ptr_t                  wr_ptr_q;
  ptr_t                  rd_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic [DistWidth-1:0]  distance;
  logic                  intact;
  logic                  push;
  logic                  pop;

  // The count must equal the distance of the pointers, a lap added when their wrap bits
  // differ. One flipped bit of any of them breaks this, and the fifo then moves nothing,
  // raises error_o and empties itself at the edge, so its user must count every entry lost.
  assign distance = DistWidth'(wr_ptr_q.index) - DistWidth'(rd_ptr_q.index) +
      ((wr_ptr_q.wrap != rd_ptr_q.wrap) ? DistWidth'(Depth) : '0);
  assign intact   = distance == DistWidth'(count_q);

  assign in_ready_o  = intact && count_q != CountWidth'(Depth);
  assign out_valid_o = intact && count_q != '0;
  assign out_data_o  = storage_q[rd_ptr_q.index];
  assign count_o     = count_q;
  assign error_o     = !intact;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  function automatic ptr_t next_ptr(ptr_t ptr);
    ptr_t next;
    if (ptr.index == PtrWidth'(Depth - 1)) begin
      next.wrap  = !ptr.wrap;
      next.index = '0;
    end else begin
      next.wrap  = ptr.wrap;
      next.index = ptr.index + 1'b1;
    end
    return next;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i || !intact) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // data storage needs no reset
  always_ff @(posedge clk_i) begin
    if (push && !flush_i) begin
      storage_q[wr_ptr_q.index] <= in_data_i;
    end
  end

`ifndef SYNTHESIS
  a_count_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    intact |-> count_q <= CountWidth'(Depth));
  a_out_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(out_data_o) || error_o);
`endif

endmodule
