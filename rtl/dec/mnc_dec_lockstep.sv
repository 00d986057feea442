module mnc_dec_lockstep
  import mnc_pkg::*;
  import mnc_dec_pkg::*;
#(
  parameter int unsigned QFifoDepth = 32,
  parameter int unsigned PosWidth = 5,
  parameter int unsigned CountWidth = 8,
  parameter int unsigned TimeWidth = 10,
  parameter int unsigned SlotWidth = 2,
  parameter int unsigned IterGap = 2,
  localparam int unsigned QAddrWidth = $clog2(QFifoDepth),
  localparam int unsigned EdgeWidth = $clog2(EdgesBg1)
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       start_i,
  input  logic                       flush_i,
  input  logic                       run_i,
  input  logic [TimeWidth-1:0]       now_i,
  input  logic                       dual_i,
  input  logic                       bg_i,
  input  logic [ZcWidth-1:0]         zc_i,
  input  logic [IterWidth-1:0]       max_iter_i,
  input  logic                       early_term_i,
  input  logic [2:0][ThreshWidth-1:0] thresh_i,
  output logic                       mismatch_o,
  // edge issue
  input  logic                       edge_valid_i,
  output logic                       edge_ready_o,
  input  mnc_edge_t                  edge_i,
  output logic                       head_valid_o,
  output mnc_edge_t                  head_o,
  output logic                       head_move_o,
  output logic                       head_drop_o,
  output logic [ColWidth-1:0]        next_col_o,
  input  mnc_dec_read_e              class_i,
  input  logic [TimeWidth-1:0]       land_i,
  output logic                       issue_o,
  output logic                       sched_err_o,
  output logic                       stall_last_o,
  output logic [PosWidth-1:0]        pos_o,
  output logic [EdgeWidth-1:0]       edge_index_o,
  output logic [SlotWidth-1:0]       slot_o,
  output logic [QAddrWidth-1:0]      addr_o,
  output logic                       core_last_o,
  // write sequencer
  input  logic                       push_i,
  input  logic [ColWidth-1:0]        push_col_i,
  input  logic [ShiftWidth-1:0]      push_shift_i,
  input  logic [EdgeWidth-1:0]       push_edge_i,
  input  logic                       push_residue_i,
  output logic [QAddrWidth-1:0]      push_addr_o,
  input  logic                       last_i,
  input  logic [LayerWidth-1:0]      last_layer_i,
  input  logic [1:0]                 last_half_active_i,
  input  logic [SlotWidth-1:0]       last_slot_i,
  input  logic                       last_iter_last_i,
  input  logic                       last_core_last_i,
  input  logic [PosWidth-1:0]        last_pos_i,
  output logic                       pop_o,
  output logic [QAddrWidth-1:0]      pop_addr_o,
  output logic                       pop_residue_o,
  output logic [LayerWidth-1:0]      layer_o,
  output logic [SlotWidth-1:0]       slot_wr_o,
  output logic [1:0]                 we_o,
  output logic                       wr_valid_o,
  output logic                       wr_first_o,
  output logic [PosWidth-1:0]        wr_pos_o,
  output logic [ColWidth-1:0]        wr_col_o,
  output logic                       wr_ext_o,
  output logic [ShiftWidth-1:0]      wr_shift_o,
  output logic [EdgeWidth-1:0]       wr_edge_o,
  output logic                       wr_residue_o,
  output logic                       decide_o,
  // iteration results
  input  logic [1:0]                 flip_i,
  input  logic [1:0][CountWidth-1:0] fail_count_i,
  input  logic [1:0]                 ext_fail_i,
  output logic                       finish_o,
  output logic [1:0][1:0]            bin_next_o,
  output logic [1:0][IterWidth-1:0]  iters_o,
  output logic [1:0]                 converged_o
);

  localparam int unsigned NumCopies = 2;

  // what the copies must agree on, don't-care fields cleared
  typedef struct packed {
    logic                  edge_ready;
    logic                  head_valid;
    mnc_edge_t             head;
    logic                  head_move;
    logic                  head_drop;
    logic [ColWidth-1:0]   next_col;
    logic                  issue;
    logic                  sched_err;
    logic                  stall_last;
    logic [PosWidth-1:0]   pos;
    logic [EdgeWidth-1:0]  edge_index;
    logic [SlotWidth-1:0]  slot;
    logic [QAddrWidth-1:0] addr;
    logic                  core_last;
    logic                  first_iter;
  } issue_view_t;

  typedef struct packed {
    logic                  full;
    logic [QAddrWidth-1:0] push_addr;
    logic                  pop;
    logic [QAddrWidth-1:0] pop_addr;
    logic                  pop_residue;
    logic [LayerWidth-1:0] layer;
    logic [SlotWidth-1:0]  slot;
    logic [1:0]            we;
    logic                  wr_valid;
    logic                  wr_first;
    logic [PosWidth-1:0]   wr_pos;
    logic [ColWidth-1:0]   wr_col;
    logic [ShiftWidth-1:0] wr_shift;
    logic [EdgeWidth-1:0]  wr_edge;
    logic                  wr_residue;
    logic                  count;
    logic [1:0]            count_we;
    logic                  count_core;
    logic                  decide_core;
    logic                  decide;
  } wseq_view_t;

  typedef struct packed {
    logic [1:0]                running;
    logic                      finish;
    logic [1:0][1:0]           bin_next;
    logic [1:0][IterWidth-1:0] iters;
    logic [1:0]                converged;
  } iter_view_t;

  issue_view_t issue_copy [NumCopies];
  wseq_view_t  wseq_copy  [NumCopies];
  wseq_view_t  wseq_view  [NumCopies];
  iter_view_t  iter_copy  [NumCopies];

  logic                       issue;
  logic                       first_iter;
  mnc_edge_t                  head;
  logic [1:0]                 running;
  logic [1:0]                 layer_we;
  logic                       wr_core;
  logic                       wr_ext;
  logic [1:0]                 flip_en;
  logic [1:0][CountWidth-1:0] fail_count;
  logic [1:0]                 ext_fail;

  assign issue      = issue_copy[0].issue;
  assign first_iter = issue_copy[0].first_iter;
  assign head       = issue_copy[0].head;
  assign running    = iter_copy[0].running;
  assign layer_we   = wseq_copy[0].we;

  // Flips of an extension-parity column are not counted, because its only
  // check is the one computed at the same write.
  assign wr_core = wseq_copy[0].layer < LayerWidth'(NumCoreLayers);
  assign wr_ext  = wseq_copy[0].wr_col >= (bg_i ? ColWidth'(CoreColsBg2) : ColWidth'(CoreColsBg1));

  always_comb begin
    if (dual_i) begin
      flip_en  = layer_we & {2{wseq_copy[0].wr_valid && !wr_ext}};
      ext_fail = ext_fail_i & wseq_copy[0].count_we;
    end else begin
      flip_en  = {1'b0, wseq_copy[0].wr_valid && !wr_ext && layer_we[0]};
      ext_fail = {1'b0, wseq_copy[0].count_we[0] && ext_fail_i != 2'b00};
    end
    fail_count[0] = wseq_copy[0].count_we[0] ? fail_count_i[0] : '0;
    fail_count[1] = (dual_i ? wseq_copy[0].count_we[1] : wseq_copy[0].count_we[0])
                  ? fail_count_i[1] : '0;
  end

  // two copies of each controller, kept whole so that synthesis cannot share their flops
  for (genvar c = 0; c < NumCopies; c++) begin : g_copy
    mnc_dec_issue #(
      .QFifoDepth(QFifoDepth),
      .PosWidth  (PosWidth),
      .TimeWidth (TimeWidth),
      .SlotWidth (SlotWidth),
      .IterGap   (IterGap)
    ) u_issue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .flush_i     (flush_i),
      .run_i       (run_i),
      .now_i       (now_i),
      .edge_valid_i(edge_valid_i),
      .edge_ready_o(issue_copy[c].edge_ready),
      .edge_i      (edge_i),
      .head_valid_o(issue_copy[c].head_valid),
      .head_o      (issue_copy[c].head),
      .head_move_o (issue_copy[c].head_move),
      .head_drop_o (issue_copy[c].head_drop),
      .next_col_o  (issue_copy[c].next_col),
      .class_i     (class_i),
      .land_i      (land_i),
      .full_i      (wseq_copy[0].full),
      .issue_o     (issue_copy[c].issue),
      .sched_err_o (issue_copy[c].sched_err),
      .stall_last_o(issue_copy[c].stall_last),
      .pos_o       (issue_copy[c].pos),
      .edge_index_o(issue_copy[c].edge_index),
      .slot_o      (issue_copy[c].slot),
      .addr_o      (issue_copy[c].addr),
      .core_last_o (issue_copy[c].core_last),
      .first_iter_o(issue_copy[c].first_iter)
    );

    mnc_dec_wseq #(
      .QFifoDepth(QFifoDepth),
      .PosWidth  (PosWidth),
      .SlotWidth (SlotWidth)
    ) u_wseq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .dual_i            (dual_i),
      .running_i         (running),
      .issue_i           (issue),
      .full_o            (wseq_copy[c].full),
      .push_i            (push_i),
      .push_col_i        (push_col_i),
      .push_shift_i      (push_shift_i),
      .push_edge_i       (push_edge_i),
      .push_residue_i    (push_residue_i),
      .push_addr_o       (wseq_copy[c].push_addr),
      .last_i            (last_i),
      .last_layer_i      (last_layer_i),
      .last_half_active_i(last_half_active_i),
      .last_slot_i       (last_slot_i),
      .last_iter_last_i  (last_iter_last_i),
      .last_core_last_i  (last_core_last_i),
      .last_pos_i        (last_pos_i),
      .pop_o             (wseq_copy[c].pop),
      .pop_addr_o        (wseq_copy[c].pop_addr),
      .pop_residue_o     (wseq_copy[c].pop_residue),
      .layer_o           (wseq_copy[c].layer),
      .slot_o            (wseq_copy[c].slot),
      .we_o              (wseq_copy[c].we),
      .wr_valid_o        (wseq_copy[c].wr_valid),
      .wr_first_o        (wseq_copy[c].wr_first),
      .wr_pos_o          (wseq_copy[c].wr_pos),
      .wr_col_o          (wseq_copy[c].wr_col),
      .wr_shift_o        (wseq_copy[c].wr_shift),
      .wr_edge_o         (wseq_copy[c].wr_edge),
      .wr_residue_o      (wseq_copy[c].wr_residue),
      .count_o           (wseq_copy[c].count),
      .count_we_o        (wseq_copy[c].count_we),
      .count_core_o      (wseq_copy[c].count_core),
      .decide_core_o     (wseq_copy[c].decide_core),
      .decide_o          (wseq_copy[c].decide)
    );

    mnc_dec_iter #(
      .CountWidth(CountWidth)
    ) u_iter (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .dual_i        (dual_i),
      .zc_i          (zc_i),
      .max_iter_i    (max_iter_i),
      .early_term_i  (early_term_i),
      .thresh_i      (thresh_i),
      .layer_i       (issue && head.layer_last && first_iter),
      .layer_active_i(dual_i ? head.half_active : {1'b0, head.half_active[0]}),
      .layers_done_i (issue && head.iter_last && first_iter),
      .flip_i        (flip_i),
      .flip_en_i     (flip_en),
      .flip_core_i   (wr_core),
      .fail_i        (wseq_copy[0].count),
      .fail_count_i  (fail_count),
      .ext_fail_i    (ext_fail),
      .fail_core_i   (wseq_copy[0].count_core),
      .decide_core_i (wseq_copy[0].decide_core),
      .decide_i      (wseq_copy[0].decide),
      .running_o     (iter_copy[c].running),
      .finish_o      (iter_copy[c].finish),
      .bin_next_o    (iter_copy[c].bin_next),
      .iters_o       (iter_copy[c].iters),
      .converged_o   (iter_copy[c].converged)
    );

    // the side data of an empty Q FIFO entry is a don't-care
    always_comb begin
      wseq_view[c] = wseq_copy[c];
      if (!wseq_copy[c].wr_valid) begin
        wseq_view[c].wr_col   = '0;
        wseq_view[c].wr_shift = '0;
        wseq_view[c].wr_edge  = '0;
      end
    end
  end

  assign mismatch_o = issue_copy[0] != issue_copy[1] || wseq_view[0] != wseq_view[1]
                   || iter_copy[0] != iter_copy[1];

  // outputs follow copy 0
  assign edge_ready_o  = issue_copy[0].edge_ready;
  assign head_valid_o  = issue_copy[0].head_valid;
  assign head_o        = head;
  assign head_move_o   = issue_copy[0].head_move;
  assign head_drop_o   = issue_copy[0].head_drop;
  assign next_col_o    = issue_copy[0].next_col;
  assign issue_o       = issue;
  assign sched_err_o   = issue_copy[0].sched_err;
  assign stall_last_o  = issue_copy[0].stall_last;
  assign pos_o         = issue_copy[0].pos;
  assign edge_index_o  = issue_copy[0].edge_index;
  assign slot_o        = issue_copy[0].slot;
  assign addr_o        = issue_copy[0].addr;
  assign core_last_o   = issue_copy[0].core_last;
  assign push_addr_o   = wseq_copy[0].push_addr;
  assign pop_o         = wseq_copy[0].pop;
  assign pop_addr_o    = wseq_copy[0].pop_addr;
  assign pop_residue_o = wseq_copy[0].pop_residue;
  assign layer_o       = wseq_copy[0].layer;
  assign slot_wr_o     = wseq_copy[0].slot;
  assign we_o          = layer_we;
  assign wr_valid_o    = wseq_copy[0].wr_valid;
  assign wr_first_o    = wseq_copy[0].wr_first;
  assign wr_pos_o      = wseq_copy[0].wr_pos;
  assign wr_col_o      = wseq_copy[0].wr_col;
  assign wr_ext_o      = wr_ext;
  assign wr_shift_o    = wseq_copy[0].wr_shift;
  assign wr_edge_o     = wseq_copy[0].wr_edge;
  assign wr_residue_o  = wseq_copy[0].wr_residue;
  assign decide_o      = wseq_copy[0].decide;
  assign finish_o      = iter_copy[0].finish;
  assign bin_next_o    = iter_copy[0].bin_next;
  assign iters_o       = iter_copy[0].iters;
  assign converged_o   = iter_copy[0].converged;

endmodule
