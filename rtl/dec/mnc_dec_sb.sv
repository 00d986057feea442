module mnc_dec_sb
  import mnc_pkg::*;
#(
  parameter int unsigned PosWidth = 5,
  parameter int unsigned TimeWidth = 10,
  parameter int unsigned NumSlots = 4,
  localparam int unsigned SlotWidth = $clog2(NumSlots)
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 clear_i,
  input  logic [TimeWidth-1:0] now_i,
  // lookup for the edge at the head of the stream
  input  logic [ColWidth-1:0]  look_col_i,
  output logic                 pending_o,
  output logic [TimeWidth-1:0] land_o,
  output logic                 hazard_o,
  output logic                 unbased_o,
  // issue of an edge
  input  logic                 issue_i,
  input  logic [ColWidth-1:0]  issue_col_i,
  input  logic [SlotWidth-1:0] issue_slot_i,
  input  logic [PosWidth-1:0]  issue_pos_i,
  // write time of a layer fixed by its last edge
  input  logic                 base_set_i,
  input  logic [SlotWidth-1:0] base_slot_i,
  input  logic [TimeWidth-1:0] base_time_i,
  // landed write
  input  logic                 land_i,
  input  logic [ColWidth-1:0]  land_col_i,
  input  logic [SlotWidth-1:0] land_slot_i,
  input  logic [PosWidth-1:0]  land_pos_i
);

  logic [NumColsMax-1:0]                pending_q;
  logic [NumColsMax-1:0]                based_q;
  logic [NumColsMax-1:0][SlotWidth-1:0] slot_q;
  logic [NumColsMax-1:0][PosWidth-1:0]  pos_q;
  logic [NumSlots-1:0][TimeWidth-1:0]   base_q;

  // landing cycle of the latest write to the looked-up column
  logic [ColWidth-1:0]  look;
  logic [TimeWidth-1:0] land;
  logic [TimeWidth-1:0] wait_cycles;

  assign look        = (look_col_i < ColWidth'(NumColsMax)) ? look_col_i : '0;
  assign land        = base_q[slot_q[look]] + TimeWidth'(pos_q[look]);
  assign wait_cycles = land - now_i;
  assign pending_o   = pending_q[look];
  assign land_o      = land;
  assign unbased_o   = pending_q[look] && !based_q[look];

  // a read in the landing cycle is allowed because the RAM reads one cycle after issue
  assign hazard_o = pending_q[look]
                 && (!based_q[look] || (!wait_cycles[TimeWidth-1] && wait_cycles != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= '0;
      based_q      <= '0;
      slot_q       <= '0;
      pos_q        <= '0;
      base_q       <= '0;
    end else if (clear_i) begin
      pending_q <= '0;
      based_q   <= '0;
    end else begin
      if (land_i && pending_q[land_col_i] && slot_q[land_col_i] == land_slot_i
          && pos_q[land_col_i] == land_pos_i) begin
        pending_q[land_col_i] <= 1'b0;
      end

      if (base_set_i) begin
        base_q[base_slot_i] <= base_time_i;
        for (int unsigned c = 0; c < NumColsMax; c++) begin
          if (pending_q[c] && slot_q[c] == base_slot_i) begin
            based_q[c] <= 1'b1;
          end
        end
      end

      if (issue_i) begin
        pending_q[issue_col_i] <= 1'b1;
        based_q[issue_col_i]   <= base_set_i && base_slot_i == issue_slot_i;
        slot_q[issue_col_i]    <= issue_slot_i;
        pos_q[issue_col_i]     <= issue_pos_i;
      end
    end
  end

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
`endif

endmodule
