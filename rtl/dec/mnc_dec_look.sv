module mnc_dec_look
  import mnc_pkg::*;
  import mnc_dec_pkg::*;
#(
  parameter int unsigned PosWidth = 5,
  parameter int unsigned TimeWidth = 10,
  parameter int unsigned NumSlots = 4,
  parameter int unsigned QAddrWidth = 5,
  parameter int unsigned LandOffset = 4,
  localparam int unsigned SlotWidth = $clog2(NumSlots)
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       start_i,
  input  logic                       flush_i,
  input  logic [ZcWidth-1:0]         zc_i,
  input  logic                       dual_i,
  input  logic [TimeWidth-1:0]       now_i,
  // column looked up: the head edge, or a read-out column with shift 0
  input  logic                       readout_i,
  input  logic [ColWidth-1:0]        look_col_i,
  input  logic [ShiftWidth-1:0]      look_shift_i,
  input  logic [PosWidth-1:0]        look_pos_i,
  input  logic                       look_last_i,
  output mnc_dec_read_e              read_class_o,
  output logic                       forward_o,
  output logic [1:0][ShiftWidth-1:0] rot_o,
  output logic [1:0]                 src_p_o,
  output logic [1:0]                 src_ch_o,
  output logic [1:0]                 src_fwd_o,
  output logic                       par_err_o,
  output logic                       check_err_o,
  output logic                       pending_o,
  output logic [TimeWidth-1:0]       land_o,
  output logic                       unbased_o,
  // head column of the scoreboard lookup, and the column it moves to
  input  logic [ColWidth-1:0]        head_col_i,
  input  logic                       head_move_i,
  input  logic                       head_drop_i,
  input  logic [ColWidth-1:0]        next_col_i,
  // issue of the head edge
  input  logic                       issue_i,
  input  logic [SlotWidth-1:0]       issue_slot_i,
  input  logic [1:0]                 issue_half_active_i,
  input  logic [QAddrWidth-1:0]      issue_addr_i,
  // landed writes and records
  input  logic                       land_i,
  input  logic [ColWidth-1:0]        land_col_i,
  input  logic [SlotWidth-1:0]       land_slot_i,
  input  logic [PosWidth-1:0]        land_pos_i,
  input  logic [ShiftWidth-1:0]      land_shift_i,
  input  logic [1:0]                 land_we_i,
  input  logic                       rec_look_i,
  input  logic [LayerWidth-1:0]      rec_look_layer_i,
  output logic [1:0]                 rec_valid_o,
  input  logic                       rec_set_i,
  input  logic [LayerWidth-1:0]      rec_set_layer_i,
  // residue of a landed write, rotated for its reader
  output logic                       res_shift_valid_o,
  output logic [ShiftWidth-1:0]      res_rot_o,
  output logic                       res_wr_en_o,
  output logic [QAddrWidth-1:0]      res_wr_addr_o
);

  localparam int unsigned NumCopies = 2;

  logic [1:0]                 written;
  logic [1:0][ShiftWidth-1:0] offset;
  mnc_dec_read_e              sb_class;
  logic [ShiftWidth-1:0]      writer_shift;
  logic [1:0]                 writer_we;
  logic [ShiftWidth-1:0]      writer_rot;
  logic                       rec_err;

  assign read_class_o = readout_i ? ReadFresh : sb_class;
  assign forward_o    = read_class_o inside {ReadForwardHeld, ReadForwardNow};

  // Rotation still to apply is (s - r) mod Zc, both below Zc. Both outcomes
  // are subtracted side by side, from s and from s + Zc, so that the offset
  // read from the table meets one subtraction only.
  logic [ShiftWidth-1:0] shift_up;

  assign shift_up = look_shift_i + ShiftWidth'(zc_i);

  function automatic logic [ShiftWidth-1:0] rotation(logic [ShiftWidth-1:0] shift,
                                                     logic [ShiftWidth-1:0] shift_wrapped,
                                                     logic [ShiftWidth-1:0] offset_in);
    logic [ShiftWidth:0] diff;
    diff = {1'b0, shift} - {1'b0, offset_in};
    return diff[ShiftWidth] ? shift_wrapped - offset_in : diff[ShiftWidth-1:0];
  endfunction

  assign writer_rot = rotation(look_shift_i, shift_up, writer_shift);

  // a forwarded half takes the writer's word, in the writer's order
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      int unsigned t;
      t = (h == 1 && dual_i) ? 1 : 0;
      src_fwd_o[h] = forward_o && writer_we[t];
      if (src_fwd_o[h]) begin
        rot_o[h] = writer_rot;
      end else if (written[t]) begin
        rot_o[h] = rotation(look_shift_i, shift_up, offset[t]);
      end else begin
        rot_o[h] = look_shift_i;
      end
      src_p_o[h]  = !src_fwd_o[h] && written[t];
      src_ch_o[h] = !src_fwd_o[h] && !written[t] && look_col_i >= ColWidth'(2);
    end
  end

  // offset tables and record valid bits
  mnc_dec_tables u_tables (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .clear_i         (start_i),
    .look_col_i      (look_col_i),
    .written_o       (written),
    .offset_o        (offset),
    .par_err_o       (par_err_o),
    .rec_err_o       (rec_err),
    .update_i        (land_i),
    .update_col_i    (land_col_i),
    .update_we_i     (land_we_i),
    .update_offset_i (land_shift_i),
    .rec_look_i      (rec_look_i),
    .rec_look_layer_i(rec_look_layer_i),
    .rec_valid_o     (rec_valid_o),
    .rec_set_i       (rec_set_i),
    .rec_set_layer_i (rec_set_layer_i),
    .rec_set_we_i    (land_we_i)
  );

  // scoreboard, two copies in lockstep
  typedef struct packed {
    mnc_dec_read_e         read_class;
    logic                  pending;
    logic [TimeWidth-1:0]  land;
    logic [ShiftWidth-1:0] writer_shift;
    logic [1:0]            writer_we;
    logic                  unbased;
    logic                  residue;
    logic [QAddrWidth-1:0] residue_addr;
    logic [ShiftWidth-1:0] residue_rot;
    logic                  res_wr_en;
    logic [QAddrWidth-1:0] res_wr_addr;
  } sb_view_t;

  sb_view_t             sb_copy [NumCopies];
  sb_view_t             sb_view [NumCopies];
  logic [NumCopies-1:0] sb_look_err;

  for (genvar c = 0; c < NumCopies; c++) begin : g_sb
    mnc_dec_sb #(
      .PosWidth  (PosWidth),
      .TimeWidth (TimeWidth),
      .NumSlots  (NumSlots),
      .QAddrWidth(QAddrWidth)
    ) u_sb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (start_i || flush_i),
      .now_i          (now_i),
      .look_move_i    (head_move_i),
      .look_drop_i    (head_drop_i),
      .look_next_col_i(next_col_i),
      .look_col_i     (head_col_i),
      .look_pos_i     (look_pos_i),
      .look_last_i    (look_last_i),
      .read_class_o   (sb_copy[c].read_class),
      .pending_o      (sb_copy[c].pending),
      .land_o         (sb_copy[c].land),
      .writer_shift_o (sb_copy[c].writer_shift),
      .writer_we_o    (sb_copy[c].writer_we),
      .unbased_o      (sb_copy[c].unbased),
      .look_err_o     (sb_look_err[c]),
      .issue_i        (issue_i),
      .issue_col_i    (head_col_i),
      .issue_slot_i   (issue_slot_i),
      .issue_pos_i    (look_pos_i),
      .issue_shift_i  (look_shift_i),
      .issue_we_i     (dual_i ? issue_half_active_i : {2{issue_half_active_i[0]}}),
      .issue_residue_i(issue_i && sb_class == ReadResidue),
      .issue_addr_i   (issue_addr_i),
      .issue_rot_i    (writer_rot),
      .base_set_i     (issue_i && look_last_i),
      .base_slot_i    (issue_slot_i),
      .base_time_i    (now_i + TimeWidth'(LandOffset)),
      .land_i         (land_i),
      .land_col_i     (land_col_i),
      .land_slot_i    (land_slot_i),
      .land_pos_i     (land_pos_i),
      .residue_o      (sb_copy[c].residue),
      .residue_addr_o (sb_copy[c].residue_addr),
      .residue_rot_o  (sb_copy[c].residue_rot),
      .res_wr_en_o    (sb_copy[c].res_wr_en),
      .res_wr_addr_o  (sb_copy[c].res_wr_addr)
    );

    // fields that only a pending write or a marked read gives meaning to
    always_comb begin
      sb_view[c] = sb_copy[c];
      if (!sb_copy[c].pending) begin
        sb_view[c].land         = '0;
        sb_view[c].writer_shift = '0;
        sb_view[c].writer_we    = '0;
      end
      if (!sb_copy[c].residue) begin
        sb_view[c].residue_addr = '0;
        sb_view[c].residue_rot  = '0;
      end
      if (!sb_copy[c].res_wr_en) begin
        sb_view[c].res_wr_addr = '0;
      end
    end
  end

  assign sb_class          = sb_copy[0].read_class;
  assign pending_o         = sb_copy[0].pending;
  assign land_o            = sb_copy[0].land;
  assign writer_shift      = sb_copy[0].writer_shift;
  assign writer_we         = sb_copy[0].writer_we;
  assign unbased_o         = sb_copy[0].unbased;
  assign res_shift_valid_o = sb_copy[0].residue;
  assign res_rot_o         = sb_copy[0].residue_rot;
  assign res_wr_en_o       = sb_copy[0].res_wr_en;
  assign res_wr_addr_o     = sb_copy[0].res_wr_addr;
  assign check_err_o       = sb_view[0] != sb_view[1] || sb_look_err != '0 || rec_err;

`ifndef SYNTHESIS
  a_no_forward_readout :
  assert property (@(posedge clk_i) disable iff (!rst_ni) readout_i |-> src_fwd_o == 2'b00);
  a_issue_not_readout :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> !readout_i);
`endif

endmodule
