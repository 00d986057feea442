(* keep_hierarchy *)
module mnc_dec_issue
  import mnc_pkg::*;
  import mnc_dec_pkg::*;
#(
  parameter int unsigned QFifoDepth = 32,
  parameter int unsigned PosWidth = 5,
  parameter int unsigned TimeWidth = 10,
  parameter int unsigned SlotWidth = 2,
  parameter int unsigned IterGap = 2,
  localparam int unsigned QAddrWidth = $clog2(QFifoDepth),
  localparam int unsigned EdgeWidth = $clog2(EdgesBg1)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  start_i,
  input  logic                  flush_i,
  input  logic                  run_i,
  input  logic [TimeWidth-1:0]  now_i,
  // schedule stream
  input  logic                  edge_valid_i,
  output logic                  edge_ready_o,
  input  mnc_edge_t             edge_i,
  // head of the stream and its read class
  output logic                  head_valid_o,
  output mnc_edge_t             head_o,
  output logic                  head_move_o,
  output logic                  head_drop_o,
  output logic [ColWidth-1:0]   next_col_o,
  input  mnc_dec_read_e         class_i,
  input  logic [TimeWidth-1:0]  land_i,
  input  logic                  full_i,
  // issue
  output logic                  issue_o,
  output logic                  sched_err_o,
  output logic                  stall_last_o,
  output logic [PosWidth-1:0]   pos_o,
  output logic [EdgeWidth-1:0]  edge_index_o,
  output logic [SlotWidth-1:0]  slot_o,
  output logic [QAddrWidth-1:0] addr_o,
  output logic                  core_last_o,
  output logic                  first_iter_o
);

  // edge buffer
  // Edges wait in a three-entry buffer, so that edge_ready does not depend on
  // the hazard check of the edge it takes. A flush or any state but run
  // empties it, which drops the edges of an iteration that is not run.
  // The head is a register of its own, zero while the buffer is empty, so
  // that the scoreboard lookup and the issue rules start at a flop. An edge
  // from the stream never goes straight to the head, because it arrives too
  // late in the cycle to select the next scoreboard entry. It waits in one of
  // the two entries behind the head, which keep an edge ready for an issue
  // in every cycle at the cost of one cycle at the start of a block.
  logic      buf_flush;
  logic      head_valid_q;
  mnc_edge_t head_q;
  logic      next_valid_q;
  mnc_edge_t next_q;
  logic      tail_valid_q;
  mnc_edge_t tail_q;
  logic      buf_ready;
  logic      push;
  logic      move;
  logic      head_valid;
  mnc_edge_t head;
  logic      issue;

  assign buf_flush  = !run_i || flush_i;
  assign buf_ready  = !tail_valid_q;
  assign push       = edge_valid_i && buf_ready;
  assign move       = issue || !head_valid_q;
  assign head_valid = head_valid_q;
  assign head       = head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_q       <= '0;
      next_valid_q <= 1'b0;
      tail_valid_q <= 1'b0;
    end else if (buf_flush) begin
      head_valid_q <= 1'b0;
      head_q       <= '0;
      next_valid_q <= 1'b0;
      tail_valid_q <= 1'b0;
    end else if (move) begin
      head_valid_q <= next_valid_q;
      head_q       <= next_valid_q ? next_q : '0;
      next_valid_q <= tail_valid_q || push;
      tail_valid_q <= 1'b0;
    end else if (push) begin
      next_valid_q <= 1'b1;
      tail_valid_q <= next_valid_q;
    end
  end

  // the entries behind the head need no reset, they are shown only when valid
  always_ff @(posedge clk_i) begin
    if (!buf_flush) begin
      if (move) begin
        if (tail_valid_q) begin
          next_q <= tail_q;
        end else if (push) begin
          next_q <= edge_i;
        end
      end else if (push && !next_valid_q) begin
        next_q <= edge_i;
      end
      if (push && !move && next_valid_q) begin
        tail_q <= edge_i;
      end
    end
  end

  // column of the head after a move, for the registered scoreboard lookup,
  // which a flush leaves stale instead
  assign head_move_o = move;
  assign head_drop_o = buf_flush;
  assign next_col_o  = next_valid_q ? next_q.col : '0;

  assign edge_ready_o = run_i ? buf_ready : 1'b1;
  assign head_valid_o = head_valid;
  assign head_o       = head;

  // issue rules
  logic                  last_gate_q;
  logic [TimeWidth-1:0]  last_earliest_q;
  logic [TimeWidth-1:0]  last_wait;
  logic                  stall_last;
  logic [PosWidth-1:0]   pos_q;
  logic [PosWidth-1:0]   issue_pos;
  logic [EdgeWidth-1:0]  edge_index_q;
  logic                  iter_start_q;
  logic [EdgeWidth-1:0]  issue_edge_index;
  logic [SlotWidth-1:0]  slot_q;
  logic                  first_iter_q;
  logic [QAddrWidth-1:0] issue_addr_q;
  logic [1:0]            core_done_q;
  logic                  core_last;
  logic                  issue_residue;
  logic [TimeWidth-1:0]  residue_limit;
  logic [TimeWidth-1:0]  residue_ahead;

  assign last_wait        = now_i - last_earliest_q;
  assign stall_last       = head.layer_last && last_gate_q && last_wait[TimeWidth-1];
  assign sched_err_o      = run_i && head_valid && head.err;
  assign issue            = run_i && head_valid && !head.err && class_i != ReadStall
                         && !stall_last && !full_i;
  assign issue_pos        = head.layer_first ? '0 : pos_q + PosWidth'(1);
  assign issue_edge_index = iter_start_q ? '0 : edge_index_q + EdgeWidth'(1);
  assign core_last        = head.layer_last && head.layer < LayerWidth'(NumCoreLayers)
                         && core_done_q == 2'(NumCoreLayers - 1);
  assign issue_residue    = issue && class_i == ReadResidue;

  // the residue rule holds the layer's last edge until the residue has been stored
  assign residue_limit = land_i - TimeWidth'(issue_pos);
  assign residue_ahead = residue_limit - last_earliest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_gate_q     <= 1'b0;
      last_earliest_q <= '0;
      pos_q           <= '0;
      edge_index_q    <= '0;
      iter_start_q    <= 1'b1;
      slot_q          <= '0;
      first_iter_q    <= 1'b0;
      core_done_q     <= '0;
    end else if (start_i) begin
      last_gate_q  <= 1'b0;
      iter_start_q <= 1'b1;
      slot_q       <= '0;
      first_iter_q <= 1'b1;
      core_done_q  <= '0;
      pos_q        <= '0;
    end else begin
      // the gate opens for good once its cycle is reached, so a long gap in
      // the edge stream cannot wrap the cycle comparison
      if (last_gate_q && !last_wait[TimeWidth-1]) begin
        last_gate_q <= 1'b0;
      end
      if (issue) begin
        pos_q        <= issue_pos;
        edge_index_q <= issue_edge_index;
        iter_start_q <= head.iter_last;
        if (head.iter_last) begin
          first_iter_q <= 1'b0;
        end
        if (head.iter_last) begin
          core_done_q <= '0;
        end else if (head.layer_last && head.layer < LayerWidth'(NumCoreLayers)) begin
          core_done_q <= core_done_q + 2'd1;
        end
        if (head.layer_last) begin
          last_gate_q     <= 1'b1;
          last_earliest_q <= now_i + TimeWidth'(issue_pos) + TimeWidth'(1)
                         + ((head.iter_last || core_last) ? TimeWidth'(IterGap) : '0);
          slot_q          <= slot_q + SlotWidth'(1);
        end else if (issue_residue && (!last_gate_q || !residue_ahead[TimeWidth-1])) begin
          last_gate_q     <= 1'b1;
          last_earliest_q <= residue_limit;
        end
      end
    end
  end

  // Q FIFO address of the next edge, which its residue shares
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_addr_q <= '0;
    end else if (flush_i) begin
      issue_addr_q <= '0;
    end else if (issue) begin
      issue_addr_q <= (issue_addr_q == QAddrWidth'(QFifoDepth - 1)) ? '0
                    : issue_addr_q + QAddrWidth'(1);
    end
  end

  assign issue_o      = issue;
  assign stall_last_o = stall_last;
  assign pos_o        = issue_pos;
  assign edge_index_o = issue_edge_index;
  assign slot_o       = slot_q;
  assign addr_o       = issue_addr_q;
  assign core_last_o  = core_last;
  assign first_iter_o = first_iter_q;

`ifndef SYNTHESIS
  a_tail_behind_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_valid_q |-> next_valid_q && head_valid_q);
  a_degree_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue && !head.layer_first |-> pos_q != '1);
  // the Q FIFO pops a layer's first entry two cycles after its last issue
  a_layer_degree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue && head.layer_last |-> issue_pos >= PosWidth'(2));
`endif

endmodule
