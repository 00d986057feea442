(* keep_hierarchy *)
module mnc_dec_wseq
  import mnc_pkg::*;
  import mnc_dec_pkg::*;
#(
  parameter int unsigned QFifoDepth = 32,
  parameter int unsigned PosWidth = 5,
  parameter int unsigned SlotWidth = 2,
  localparam int unsigned QAddrWidth = $clog2(QFifoDepth),
  localparam int unsigned EdgeWidth = $clog2(EdgesBg1)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   flush_i,
  input  logic                   dual_i,
  input  logic [1:0]             running_i,
  // read side
  input  logic                   issue_i,
  output logic                   full_o,
  input  logic                   push_i,
  input  logic [ColWidth-1:0]    push_col_i,
  input  logic [ShiftWidth-1:0]  push_shift_i,
  input  logic [EdgeWidth-1:0]   push_edge_i,
  input  logic                   push_residue_i,
  output logic [QAddrWidth-1:0]  push_addr_o,
  // last edge of a layer, one stage before the check-node update
  input  logic                   last_i,
  input  logic [LayerWidth-1:0]  last_layer_i,
  input  logic [1:0]             last_half_active_i,
  input  logic [SlotWidth-1:0]   last_slot_i,
  input  logic                   last_iter_last_i,
  input  logic                   last_core_last_i,
  input  logic [PosWidth-1:0]    last_pos_i,
  // Q FIFO read
  output logic                   pop_o,
  output logic [QAddrWidth-1:0]  pop_addr_o,
  output logic                   pop_residue_o,
  // layer being written
  output logic [LayerWidth-1:0]  layer_o,
  output logic [SlotWidth-1:0]   slot_o,
  output logic [1:0]             we_o,
  // write of one edge
  output logic                   wr_valid_o,
  output logic                   wr_first_o,
  output logic [PosWidth-1:0]    wr_pos_o,
  output logic [ColWidth-1:0]    wr_col_o,
  output logic [ShiftWidth-1:0]  wr_shift_o,
  output logic [EdgeWidth-1:0]   wr_edge_o,
  output logic                   wr_residue_o,
  // layer and iteration ends
  output logic                   count_o,
  output logic [1:0]             count_we_o,
  output logic                   count_core_o,
  output logic                   decide_core_o,
  output logic                   decide_o
);

  localparam int unsigned OutstandingWidth = $clog2(QFifoDepth + 1);

  typedef struct packed {
    logic [ColWidth-1:0]   col;
    logic [ShiftWidth-1:0] shift;
    logic [EdgeWidth-1:0]  edge_index;
    logic                  residue;
  } side_t;

  typedef struct packed {
    logic [LayerWidth-1:0] layer;
    logic [1:0]            half_active;
    logic [SlotWidth-1:0]  slot;
    logic                  iter_last;
    logic                  core_last;
    logic [PosWidth-1:0]   count;
  } wlayer_t;

  function automatic logic [QAddrWidth-1:0] next_ptr(logic [QAddrWidth-1:0] ptr);
    return (ptr == QAddrWidth'(QFifoDepth - 1)) ? '0 : ptr + QAddrWidth'(1);
  endfunction

  // pointers and side data of the Q FIFO
  logic [QAddrWidth-1:0]       wr_ptr_q;
  logic [QAddrWidth-1:0]       rd_ptr_q;
  logic [OutstandingWidth-1:0] outstanding_q;
  side_t                       side_q [QFifoDepth];

  assign push_addr_o = wr_ptr_q;
  assign full_o      = outstanding_q >= OutstandingWidth'(QFifoDepth);

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      side_q[wr_ptr_q] <= '{
        col: push_col_i,
        shift: push_shift_i,
        edge_index: push_edge_i,
        residue: push_residue_i
      };
    end
  end

  // pops
  wlayer_t             wl_q;
  logic                busy_q;
  logic [PosWidth-1:0] pos_q;
  logic                pop;
  logic [PosWidth-1:0] pop_pos;
  logic [PosWidth-1:0] pop_count;
  logic                wr_valid_q;
  logic                wr_first_q;
  logic                wr_last_q;
  logic [PosWidth-1:0] wr_pos_q;
  side_t               wr_side_q;

  assign pop        = last_i || busy_q;
  assign pop_pos    = last_i ? '0 : pos_q;
  assign pop_count  = last_i ? last_pos_i + PosWidth'(1) : wl_q.count;
  assign pop_o      = pop;
  assign pop_addr_o = rd_ptr_q;
  assign pop_residue_o = pop && side_q[rd_ptr_q].residue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      outstanding_q <= '0;
      busy_q        <= 1'b0;
      pos_q         <= '0;
      wr_valid_q    <= 1'b0;
      wr_first_q    <= 1'b0;
      wr_last_q     <= 1'b0;
      wr_pos_q      <= '0;
      wr_side_q     <= '0;
      wl_q          <= '0;
    end else if (flush_i) begin
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      outstanding_q <= '0;
      busy_q        <= 1'b0;
      pos_q         <= '0;
      wr_valid_q    <= 1'b0;
      wl_q          <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
        pos_q    <= pop_pos + PosWidth'(1);
        busy_q   <= pop_pos != pop_count - PosWidth'(1);
      end
      outstanding_q <= outstanding_q + OutstandingWidth'(issue_i) - OutstandingWidth'(pop);
      if (last_i) begin
        wl_q <= '{
          layer: last_layer_i,
          half_active: last_half_active_i,
          slot: last_slot_i,
          iter_last: last_iter_last_i,
          core_last: last_core_last_i,
          count: last_pos_i + PosWidth'(1)
        };
      end
      wr_valid_q <= pop;
      wr_first_q <= pop_pos == '0;
      wr_last_q  <= pop_pos == pop_count - PosWidth'(1);
      wr_pos_q   <= pop_pos;
      wr_side_q  <= side_q[rd_ptr_q];
    end
  end

  // write enables, half 0 decides both halves in full mode
  always_comb begin
    if (dual_i) begin
      we_o = running_i & wl_q.half_active;
    end else begin
      we_o = {2{running_i[0] && wl_q.half_active[0]}};
    end
  end

  assign layer_o     = wl_q.layer;
  assign slot_o      = wl_q.slot;
  assign wr_valid_o  = wr_valid_q;
  assign wr_first_o  = wr_first_q;
  assign wr_pos_o    = wr_pos_q;
  assign wr_col_o    = wr_side_q.col;
  assign wr_shift_o  = wr_side_q.shift;
  assign wr_edge_o   = wr_side_q.edge_index;
  assign wr_residue_o = wr_valid_q && wr_side_q.residue;

  // the layer's failed lanes are counted the cycle after its last write and
  // the iteration is decided one cycle later, core layers being base-graph
  // rows 0 to 3
  logic       count_q;
  logic [1:0] count_we_q;
  logic       count_core_q;
  logic       count_iter_last_q;
  logic       count_core_last_q;
  logic       decide_q;
  logic       decide_core_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q           <= 1'b0;
      count_we_q        <= '0;
      count_core_q      <= 1'b0;
      count_iter_last_q <= 1'b0;
      count_core_last_q <= 1'b0;
      decide_q          <= 1'b0;
      decide_core_q     <= 1'b0;
    end else if (flush_i) begin
      count_q       <= 1'b0;
      decide_q      <= 1'b0;
      decide_core_q <= 1'b0;
    end else begin
      count_q           <= wr_valid_q && wr_last_q;
      count_we_q        <= we_o;
      count_core_q      <= wl_q.layer < LayerWidth'(NumCoreLayers);
      count_iter_last_q <= wl_q.iter_last;
      count_core_last_q <= wl_q.core_last;
      decide_q          <= count_q && count_iter_last_q;
      decide_core_q     <= count_q && count_core_last_q;
    end
  end

  assign count_o      = count_q;
  assign count_we_o   = count_we_q;
  assign count_core_o = count_core_q;
  assign decide_o      = decide_q;
  assign decide_core_o = decide_core_q;

`ifndef SYNTHESIS
  a_pop_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_i |-> !busy_q);
  a_not_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    outstanding_q <= OutstandingWidth'(QFifoDepth));
  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    push_i && pop |-> wr_ptr_q != rd_ptr_q);
  a_pop_pushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) pop |-> outstanding_q != '0);
`endif

endmodule
