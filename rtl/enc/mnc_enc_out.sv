module mnc_enc_out
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgCodec,
  parameter type col_t = mnc_col_t,
  parameter int unsigned NumSegs = 1,
  localparam int unsigned ZMax = Cfg.ZMax
) (
  input  logic                clk_i,
  input  logic                rst_ni,

  // block handed over after its check
  input  logic                start_i,
  input  logic                start_job_i,
  input  logic [CbWidth-1:0]  start_cb_i,
  input  logic                start_bg_i,
  output logic                idle_o,
  output logic                finish_valid_o,
  input  logic                finish_ready_i,
  output logic                finish_lost_o,
  output mnc_fault_e          finish_kind_o,

  // upset events
  output logic                fifo_error_o,
  output logic                header_error_o,
  output logic                bits_error_o,
  output logic                control_mismatch_o,

  // codeword buffer, read data one cycle after the read
  output logic                rd_en_o,
  output logic [ColWidth-1:0] rd_col_o,
  input  logic [ZMax-1:0]     rd_data_i,
  input  logic [NumSegs-1:0]  rd_parity_i,
  input  logic                rd_uncorrectable_i,

  // codeword columns to the rate matcher
  output logic                cw_valid_o,
  input  logic                cw_ready_i,
  output col_t                cw_col_o,
  output logic [ZMax-1:0]     cw_bits_o
);

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned CountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned SegWidth = ZMax / NumSegs;

  typedef struct packed {
    logic               header_parity;
    logic [NumSegs-1:0] bits_parity;
    col_t               header;
    logic [ZMax-1:0]    bits;
  } beat_t;

  typedef enum logic [1:0] {
    OutIdle,
    OutRead,
    OutDrain,
    OutFinish
  } out_state_e;

  typedef struct packed {
    out_state_e          state;
    logic                job;
    logic [CbWidth-1:0]  cb;
    logic [ColWidth-1:0] col;
    logic [ColWidth-1:0] last_col;
    logic                lost;
    logic                parity_lost;
    logic                pending;
    col_t                pending_header;
  } control_t;

  control_t              control;
  control_t              control_next;
  logic                  control_mismatch;
  logic [CountWidth-1:0] fifo_count;
  logic                  fifo_in_ready;
  logic                  issue;
  beat_t                 fifo_in;
  beat_t                 fifo_out;
  logic                  fifo_out_valid;
  logic                  fifo_error;
  logic                  header_bad;
  logic [NumSegs-1:0]    bits_bad;
  logic                  beat_bad;
  logic                  bits_sent_bad;
  logic                  restart;
  logic                  last_sent;

  // control registers, voted
  mnc_tmr_reg #(
    .T(control_t)
  ) u_control (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (control_next),
    .q_o       (control),
    .mismatch_o(control_mismatch)
  );

  // a read is issued only when the fifo has room for it and for the one in flight
  assign issue    = control.state == OutRead &&
      (32'(fifo_count) + 32'(control.pending)) < FifoDepth;
  assign rd_en_o  = issue;
  assign rd_col_o = control.col;

  // An uncorrectable column is still sent, marked, so the rate matcher drops the block. The
  // flag arrives late from the buffer's decoder, so it joins the header parity last.
  always_comb begin
    fifo_in.header        = control.pending_header;
    fifo_in.header.err    = 1'b0;
    fifo_in.header_parity = ^fifo_in.header;
    fifo_in.header.err    = rd_uncorrectable_i;
    fifo_in.header_parity = fifo_in.header_parity ^ rd_uncorrectable_i;
    fifo_in.bits          = rd_data_i;
    fifo_in.bits_parity   = rd_parity_i;
  end

  mnc_fifo #(
    .T    (beat_t),
    .Depth(FifoDepth)
  ) u_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (beat_bad),
    .in_valid_i (control.pending),
    .in_ready_o (fifo_in_ready),
    .in_data_i  (fifo_in),
    .out_valid_o(fifo_out_valid),
    .out_ready_i(cw_ready_i),
    .out_data_o (fifo_out),
    .count_o    (fifo_count),
    .error_o    (fifo_error)
  );

  // leaving beat check
  always_comb begin
    header_bad = ^{fifo_out.header_parity, fifo_out.header};
    for (int unsigned s = 0; s < NumSegs; s++) begin
      bits_bad[s] = ^{fifo_out.bits_parity[s], fifo_out.bits[s*SegWidth+:SegWidth]};
    end
  end

  // A beat whose header fails its parity is withheld, so the rate matcher never sees a wrong
  // job, block, column or last flag. The fifo is flushed at the edge and the block restarts as
  // on a fifo error. A beat whose bits fail their parity is sent marked, like an
  // uncorrectable read, because the wide check in front of cw_valid_o cost the rate matcher's
  // fill its timing in the codec build.
  assign beat_bad      = fifo_out_valid && header_bad;
  assign cw_valid_o    = fifo_out_valid && !header_bad;
  assign bits_sent_bad = cw_valid_o && cw_ready_i && bits_bad != '0;

  always_comb begin
    cw_col_o     = fifo_out.header;
    cw_col_o.err = fifo_out.header.err || bits_bad != '0;
  end

  assign cw_bits_o = fifo_out.bits;

  assign last_sent = cw_valid_o && cw_ready_i && cw_col_o.last;

  // The fifo empties itself on an error, and the read in flight is dropped with it. A block
  // being sent then starts again at column 2, which the rate matcher takes as a replacement.
  // Outside a block the fifo was empty, so nothing is lost.
  assign restart = (fifo_error || beat_bad) &&
      (control.state == OutRead || control.state == OutDrain);

  always_comb begin
    control_next         = control;
    control_next.pending = issue && !fifo_error && !beat_bad;
    if (issue) begin
      control_next.pending_header.job  = control.job;
      control_next.pending_header.cb   = control.cb;
      control_next.pending_header.col  = control.col;
      control_next.pending_header.last = control.col == control.last_col;
    end
    if (control.pending && rd_uncorrectable_i) begin
      control_next.lost = 1'b1;
    end
    if (bits_sent_bad) begin
      control_next.parity_lost = 1'b1;
    end

    case (control.state)
      OutIdle: begin
        if (start_i) begin
          control_next.state    = OutRead;
          control_next.job      = start_job_i;
          control_next.cb       = start_cb_i;
          control_next.col      = ColWidth'(2);
          control_next.last_col = start_bg_i ? ColWidth'(ColsBg2 - 1) : ColWidth'(ColsBg1 - 1);
          control_next.lost        = 1'b0;
          control_next.parity_lost = 1'b0;
        end
      end
      OutRead: begin
        if (issue) begin
          control_next.col = control.col + ColWidth'(1);
          if (control.col == control.last_col) begin
            control_next.state = OutDrain;
          end
        end
      end
      OutDrain: begin
        if (last_sent) begin
          control_next.state = OutFinish;
        end
      end
      OutFinish: begin
        if (finish_ready_i) begin
          control_next.state = OutIdle;
        end
      end
      default: begin
        control_next.state = OutIdle;
      end
    endcase

    // the rate matcher drops its mark of a marked column on a restart, so the flags start
    // again as well
    if (restart) begin
      control_next.state       = OutRead;
      control_next.col         = ColWidth'(2);
      control_next.lost        = 1'b0;
      control_next.parity_lost = 1'b0;
    end
  end

  assign idle_o             = control.state == OutIdle;
  assign finish_valid_o     = control.state == OutFinish;
  assign finish_lost_o      = control.lost || control.parity_lost;
  assign finish_kind_o      = control.lost ? FaultEccUncorr :
      control.parity_lost ? FaultParity : FaultNone;
  assign fifo_error_o       = fifo_error;
  assign header_error_o     = beat_bad;
  assign bits_error_o       = bits_sent_bad;
  assign control_mismatch_o = control_mismatch;

`ifndef SYNTHESIS
  a_fifo_room: assert property (@(posedge clk_i) disable iff (!rst_ni)
    control.pending |-> fifo_in_ready || fifo_error);
  // A column withdrawn by a fifo error or a failed header is followed by column 2 of the
  // block. A column whose bits fail their parity while it waits is marked instead.
  a_cw_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cw_valid_o && !cw_ready_i |=> fifo_error || beat_bad ||
      cw_valid_o && (cw_col_o.err || $stable(cw_col_o) && $stable(cw_bits_o)));
  a_restart: assert property (@(posedge clk_i) disable iff (!rst_ni)
    restart |=> control.state == OutRead && control.col == ColWidth'(2) && !control.pending &&
      !cw_valid_o);
  a_start_idle: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> control.state == OutIdle);
  a_finish_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    finish_valid_o && !finish_ready_i |=> finish_valid_o && $stable(finish_lost_o) &&
      $stable(finish_kind_o));

  // columns held by the rate matcher, while columns are still read and once all are queued
  c_held_reading: cover property (@(posedge clk_i) disable iff (!rst_ni)
    cw_valid_o && !cw_ready_i && control.state == OutRead);
  c_held_draining: cover property (@(posedge clk_i) disable iff (!rst_ni)
    cw_valid_o && !cw_ready_i && control.state == OutDrain);
`endif

endmodule
