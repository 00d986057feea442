(* keep_hierarchy *)
module mnc_dec_sb
  import mnc_pkg::*;
  import mnc_dec_pkg::*;
#(
  parameter int unsigned PosWidth = 5,
  parameter int unsigned TimeWidth = 10,
  parameter int unsigned NumSlots = 4,
  parameter int unsigned QAddrWidth = 5,
  localparam int unsigned SlotWidth = $clog2(NumSlots)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  clear_i,
  input  logic [TimeWidth-1:0]  now_i,
  // lookup for the edge at the head of the stream, registered from the
  // column that the head moves to
  input  logic                  look_move_i,
  input  logic                  look_drop_i,
  input  logic [ColWidth-1:0]   look_next_col_i,
  input  logic [ColWidth-1:0]   look_col_i,
  input  logic [PosWidth-1:0]   look_pos_i,
  input  logic                  look_last_i,
  output mnc_dec_read_e         read_class_o,
  output logic                  pending_o,
  output logic [TimeWidth-1:0]  land_o,
  output logic [ShiftWidth-1:0] writer_shift_o,
  output logic [1:0]            writer_we_o,
  output logic                  unbased_o,
  output logic                  look_err_o,
  // issue of an edge
  input  logic                  issue_i,
  input  logic [ColWidth-1:0]   issue_col_i,
  input  logic [SlotWidth-1:0]  issue_slot_i,
  input  logic [PosWidth-1:0]   issue_pos_i,
  input  logic [ShiftWidth-1:0] issue_shift_i,
  input  logic [1:0]            issue_we_i,
  input  logic                  issue_residue_i,
  input  logic [QAddrWidth-1:0] issue_addr_i,
  input  logic [ShiftWidth-1:0] issue_rot_i,
  // write time of a layer fixed by its last edge
  input  logic                  base_set_i,
  input  logic [SlotWidth-1:0]  base_slot_i,
  input  logic [TimeWidth-1:0]  base_time_i,
  // landed write
  input  logic                  land_i,
  input  logic [ColWidth-1:0]   land_col_i,
  input  logic [SlotWidth-1:0]  land_slot_i,
  input  logic [PosWidth-1:0]   land_pos_i,
  // residue of a landed write that a later read went ahead of
  output logic                  residue_o,
  output logic [QAddrWidth-1:0] residue_addr_o,
  output logic [ShiftWidth-1:0] residue_rot_o,
  // residue store, once the shifter has rotated it
  output logic                  res_wr_en_o,
  output logic [QAddrWidth-1:0] res_wr_addr_o
);

  logic [NumColsMax-1:0]                 pending_q;
  logic [NumColsMax-1:0]                 based_q;
  logic [NumColsMax-1:0][SlotWidth-1:0]  slot_q;
  logic [NumColsMax-1:0][PosWidth-1:0]   pos_q;
  logic [NumColsMax-1:0][ShiftWidth-1:0] shift_q;
  logic [NumColsMax-1:0][1:0]            we_q;
  logic [NumSlots-1:0][TimeWidth-1:0]    base_q;

  // the write before the newest one, which a read must not pass
  logic [NumColsMax-1:0]                 prev_pending_q;
  logic [NumColsMax-1:0][TimeWidth-1:0]  prev_land_q;

  // reads that went ahead of the newest write
  logic [NumColsMax-1:0]                 mark_q;
  logic [NumColsMax-1:0][QAddrWidth-1:0] mark_addr_q;
  logic [NumColsMax-1:0][ShiftWidth-1:0] mark_rot_q;

  // a landing write that clears its column's pending bit
  logic land_clear;

  assign land_clear = land_i && pending_q[land_col_i] && slot_q[land_col_i] == land_slot_i
                   && pos_q[land_col_i] == land_pos_i;

  // The pending, based, earlier-write and mark bits are cleared one cycle
  // after the clear, so that the flush, which a memory parity error raises
  // late in its cycle, stays off the scoreboard. Nothing issues, lands or sets
  // a base in that cycle, because the flush empties the edge buffer and the
  // write stage, and the lookup entry is stale then. The other fields have a
  // meaning only while one of those bits is set, so they are written without
  // regard to the clear.
  logic clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear_i;
    end
  end

  // registered lookup
  // The entry of the head column is taken a cycle ahead, from the column that
  // the head moves to or from the entry already held, with the cycle's updates
  // of the arrays applied to both. It also holds the cycles to the landing of
  // both writes, counted down in every cycle, so that the read class starts at
  // a flop. The entry is stale for one cycle after a flush, while the head is
  // empty, and is taken again from the next head.
  typedef struct packed {
    logic [ColWidth-1:0]   col;
    logic                  pending;
    logic                  based;
    logic [SlotWidth-1:0]  slot;
    logic [PosWidth-1:0]   pos;
    logic [ShiftWidth-1:0] shift;
    logic [1:0]            we;
    logic                  prev_pending;
    logic [TimeWidth-1:0]  prev_land;
    logic [TimeWidth-1:0]  wait_cycles;
    logic [TimeWidth-1:0]  prev_wait;
  } entry_t;

  entry_t                             look_q;
  logic                               stale_q;
  entry_t                             fetched;
  logic [ColWidth-1:0]                next_col;
  logic [NumSlots-1:0][TimeWidth-1:0] base_wait_next;
  logic [TimeWidth-1:0]               new_base_wait;
  logic [TimeWidth-1:0]               land;
  logic [TimeWidth-1:0]               wait_cycles;
  logic [TimeWidth-1:0]               prev_wait;
  logic                               landed;
  logic                               prev_ahead;
  logic                               residue_room;

  // cycles from the next cycle to each slot's base, without and with a new base
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      base_wait_next[s] = base_q[s] - now_i - TimeWidth'(1);
    end
  end

  assign new_base_wait = base_time_i - now_i - TimeWidth'(1);

  assign next_col = (look_next_col_i < ColWidth'(NumColsMax)) ? look_next_col_i : '0;

  // cycle counts of every column for the next cycle, ahead of the column select
  logic [NumColsMax-1:0][TimeWidth-1:0] col_wait;
  logic [NumColsMax-1:0][TimeWidth-1:0] col_prev_wait;

  always_comb begin
    for (int unsigned c = 0; c < NumColsMax; c++) begin
      col_wait[c]      = base_wait_next[slot_q[c]] + TimeWidth'(pos_q[c]);
      col_prev_wait[c] = prev_land_q[c] - now_i - TimeWidth'(1);
    end
  end

  always_comb begin
    fetched.col          = next_col;
    fetched.pending      = pending_q[next_col];
    fetched.based        = based_q[next_col];
    fetched.slot         = slot_q[next_col];
    fetched.pos          = pos_q[next_col];
    fetched.shift        = shift_q[next_col];
    fetched.we           = we_q[next_col];
    fetched.prev_pending = prev_pending_q[next_col];
    fetched.prev_land    = prev_land_q[next_col];
    fetched.wait_cycles  = col_wait[next_col];
    fetched.prev_wait    = col_prev_wait[next_col];
  end

  // An entry as the arrays hold it in the next cycle. The fetched entry comes
  // with its cycle counts for the next cycle, and the held one is counted down.
  // A clear always comes with a flush, which leaves the entry stale.
  function automatic entry_t updated(entry_t entry, logic held);
    entry_t result;
    result = entry;
    if (held) begin
      result.wait_cycles = entry.wait_cycles - TimeWidth'(1);
      result.prev_wait   = entry.prev_wait - TimeWidth'(1);
    end
    if (land_clear && land_col_i == entry.col) begin
      result.pending = 1'b0;
    end
    if (entry.prev_pending && entry.prev_land == now_i) begin
      result.prev_pending = 1'b0;
    end
    if (base_set_i && entry.slot == base_slot_i) begin
      result.wait_cycles = new_base_wait + TimeWidth'(entry.pos);
      if (entry.pending) begin
        result.based = 1'b1;
      end
    end
    if (issue_i && issue_col_i == entry.col) begin
      result.pending      = 1'b1;
      result.based        = base_set_i && base_slot_i == issue_slot_i;
      result.slot         = issue_slot_i;
      result.pos          = issue_pos_i;
      result.shift        = issue_shift_i;
      result.we           = issue_we_i;
      result.prev_pending = look_q.pending && !landed;
      result.prev_land    = land;
      result.wait_cycles  = ((base_set_i && base_slot_i == issue_slot_i) ? new_base_wait
                                                                        : base_wait_next[issue_slot_i])
                          + TimeWidth'(issue_pos_i);
      result.prev_wait    = look_q.wait_cycles - TimeWidth'(1);
    end
    if (clear_q) begin
      result.pending      = 1'b0;
      result.based        = 1'b0;
      result.prev_pending = 1'b0;
    end
    return result;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_q  <= '0;
      stale_q <= 1'b1;
    end else begin
      look_q  <= look_move_i ? updated(fetched, 1'b0) : updated(look_q, 1'b1);
      stale_q <= look_drop_i;
    end
  end

  // landing cycles of the writes to the looked-up column
  assign land         = base_q[look_q.slot] + TimeWidth'(look_q.pos);
  assign wait_cycles  = look_q.wait_cycles;
  assign prev_wait    = look_q.prev_wait;
  assign landed       = !look_q.pending || wait_cycles[TimeWidth-1] || wait_cycles == '0;
  assign prev_ahead   = look_q.prev_pending && !prev_wait[TimeWidth-1] && prev_wait != '0;
  assign residue_room = !look_last_i || TimeWidth'(look_pos_i) >= wait_cycles;

  assign pending_o      = look_q.pending;
  assign land_o         = land;
  assign writer_shift_o = look_q.shift;
  assign writer_we_o    = look_q.we;
  assign unbased_o      = look_q.pending && !look_q.based;

  // The entry is compared with the arrays at the head column in every cycle
  // but a stale one, off the issue path, so that an upset of the arrays or of
  // the entry is seen while the column is held as well. The result is
  // registered, because the compare follows a column select of its own.
  logic [ColWidth-1:0] look;
  entry_t              direct;
  logic                look_err_q;

  assign look = (look_col_i < ColWidth'(NumColsMax)) ? look_col_i : '0;

  always_comb begin
    direct.col          = look;
    direct.pending      = pending_q[look];
    direct.based        = based_q[look];
    direct.slot         = slot_q[look];
    direct.pos          = pos_q[look];
    direct.shift        = shift_q[look];
    direct.we           = we_q[look];
    direct.prev_pending = prev_pending_q[look];
    direct.prev_land    = prev_land_q[look];
    direct.wait_cycles  = base_q[direct.slot] - now_i + TimeWidth'(direct.pos);
    direct.prev_wait    = direct.prev_land - now_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_err_q <= 1'b0;
    end else begin
      look_err_q <= !stale_q && look_q != direct;
    end
  end

  assign look_err_o = look_err_q;

  // read class
  always_comb begin
    if (prev_ahead || unbased_o) begin
      read_class_o = ReadStall;
    end else if (landed) begin
      read_class_o = ReadFresh;
    end else if (wait_cycles == TimeWidth'(1)) begin
      // a half left unwritten would read the P RAM in the cycle of the write
      read_class_o = (look_q.we == 2'b11) ? ReadForwardHeld : ReadStall;
    end else if (wait_cycles == TimeWidth'(2)) begin
      read_class_o = ReadForwardNow;
    end else if (residue_room) begin
      read_class_o = ReadResidue;
    end else begin
      read_class_o = ReadStall;
    end
  end

  // residue of the landing write
  logic land_marked;

  assign land_marked    = land_i && mark_q[land_col_i];
  assign residue_o      = land_marked;
  assign residue_addr_o = mark_addr_q[land_col_i];
  assign residue_rot_o  = mark_rot_q[land_col_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= '0;
      based_q        <= '0;
      prev_pending_q <= '0;
      mark_q         <= '0;
    end else if (clear_q) begin
      pending_q      <= '0;
      based_q        <= '0;
      prev_pending_q <= '0;
      mark_q         <= '0;
    end else begin
      if (land_clear) begin
        pending_q[land_col_i] <= 1'b0;
      end

      for (int unsigned c = 0; c < NumColsMax; c++) begin
        if (prev_pending_q[c] && prev_land_q[c] == now_i) begin
          prev_pending_q[c] <= 1'b0;
        end
      end

      if (land_marked) begin
        mark_q[land_col_i] <= 1'b0;
      end

      if (base_set_i) begin
        for (int unsigned c = 0; c < NumColsMax; c++) begin
          if (pending_q[c] && slot_q[c] == base_slot_i) begin
            based_q[c] <= 1'b1;
          end
        end
      end

      if (issue_i) begin
        pending_q[issue_col_i]      <= 1'b1;
        based_q[issue_col_i]        <= base_set_i && base_slot_i == issue_slot_i;
        prev_pending_q[issue_col_i] <= look_q.pending && !landed;
        if (issue_residue_i) begin
          mark_q[issue_col_i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q      <= '0;
      pos_q       <= '0;
      shift_q     <= '0;
      we_q        <= '0;
      base_q      <= '0;
      prev_land_q <= '0;
      mark_addr_q <= '0;
      mark_rot_q  <= '0;
    end else begin
      if (base_set_i) begin
        base_q[base_slot_i] <= base_time_i;
      end

      if (issue_i) begin
        slot_q[issue_col_i]      <= issue_slot_i;
        pos_q[issue_col_i]       <= issue_pos_i;
        shift_q[issue_col_i]     <= issue_shift_i;
        we_q[issue_col_i]        <= issue_we_i;
        prev_land_q[issue_col_i] <= land;
        if (issue_residue_i) begin
          mark_addr_q[issue_col_i] <= issue_addr_i;
          mark_rot_q[issue_col_i]  <= issue_rot_i;
        end
      end
    end
  end

  logic [1:0]                 res_valid_q;
  logic [1:0][QAddrWidth-1:0] res_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= '0;
      res_addr_q  <= '0;
    end else if (clear_i) begin
      res_valid_q <= '0;
    end else begin
      res_valid_q <= {res_valid_q[0], land_marked};
      res_addr_q  <= {res_addr_q[0], residue_addr_o};
    end
  end

  assign res_wr_en_o   = res_valid_q[1];
  assign res_wr_addr_o = res_addr_q[1];

`ifndef SYNTHESIS
  a_clear_own_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    land_i && pending_q[land_col_i] && slot_q[land_col_i] == land_slot_i
      |-> based_q[land_col_i]);
  a_no_early_land :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    land_i && pending_q[land_col_i] && slot_q[land_col_i] == land_slot_i
      && pos_q[land_col_i] == land_pos_i
      |-> base_q[land_slot_i] + TimeWidth'(land_pos_i) == now_i);
  // the lookup column is the issue column whenever an edge issues
  a_issue_looked :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    issue_i |-> issue_col_i == look_col_i && read_class_o != ReadStall);
  a_residue_marks_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    issue_i && issue_residue_i |-> read_class_o == ReadResidue
      && (!mark_q[issue_col_i] || land_marked && land_col_i == issue_col_i));
  a_look_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !stale_q |-> look_q == direct);
  a_prev_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i || stale_q)
    prev_ahead |-> prev_wait <= TimeWidth'(2));
`endif

endmodule
