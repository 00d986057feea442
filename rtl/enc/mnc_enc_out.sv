module mnc_enc_out
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgCodec,
  parameter type col_t = mnc_col_t,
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
  output logic                fifo_error_o,

  // codeword buffer, read data one cycle after the read
  output logic                rd_en_o,
  output logic [ColWidth-1:0] rd_col_o,
  input  logic [ZMax-1:0]     rd_data_i,
  input  logic                rd_uncorrectable_i,

  // codeword columns to the rate matcher
  output logic                cw_valid_o,
  input  logic                cw_ready_i,
  output col_t                cw_col_o,
  output logic [ZMax-1:0]     cw_bits_o
);

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned CountWidth = $clog2(FifoDepth + 1);

  typedef struct packed {
    col_t            header;
    logic [ZMax-1:0] bits;
  } beat_t;

  typedef enum logic [1:0] {
    OutIdle,
    OutRead,
    OutDrain,
    OutFinish
  } out_state_e;

  out_state_e            state_q;
  logic                  job_q;
  logic [CbWidth-1:0]    cb_q;
  logic [ColWidth-1:0]   col_q;
  logic [ColWidth-1:0]   last_col_q;
  logic                  lost_q;
  logic                  pending_q;
  col_t                  pending_header_q;
  logic [CountWidth-1:0] fifo_count;
  logic                  fifo_in_ready;
  logic                  issue;
  beat_t                 fifo_in;
  beat_t                 fifo_out;
  logic                  fifo_out_valid;
  logic                  fifo_error;
  logic                  restart;

  // a read is issued only when the fifo has room for it and for the one in flight
  assign issue    = state_q == OutRead &&
      (32'(fifo_count) + 32'(pending_q)) < FifoDepth;
  assign rd_en_o  = issue;
  assign rd_col_o = col_q;

  // an uncorrectable column is still sent, marked, so the rate matcher drops the block
  always_comb begin
    fifo_in.header     = pending_header_q;
    fifo_in.header.err = rd_uncorrectable_i;
    fifo_in.bits       = rd_data_i;
  end

  mnc_fifo #(
    .T    (beat_t),
    .Depth(FifoDepth)
  ) u_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (pending_q),
    .in_ready_o (fifo_in_ready),
    .in_data_i  (fifo_in),
    .out_valid_o(fifo_out_valid),
    .out_ready_i(cw_ready_i),
    .out_data_o (fifo_out),
    .count_o    (fifo_count),
    .error_o    (fifo_error)
  );

  assign cw_valid_o = fifo_out_valid;
  assign cw_col_o   = fifo_out.header;
  assign cw_bits_o  = fifo_out.bits;

  logic last_sent;

  assign last_sent = cw_valid_o && cw_ready_i && cw_col_o.last;

  // The fifo empties itself on an error, and the read in flight is dropped with it. A block
  // being sent then starts again at column 2, which the rate matcher takes as a replacement.
  // Outside a block the fifo was empty, so nothing is lost.
  assign restart = fifo_error && (state_q == OutRead || state_q == OutDrain);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= OutIdle;
      job_q            <= 1'b0;
      cb_q             <= '0;
      col_q            <= '0;
      last_col_q       <= '0;
      lost_q           <= 1'b0;
      pending_q        <= 1'b0;
      pending_header_q <= '0;
    end else begin
      pending_q <= issue && !fifo_error;
      if (issue) begin
        pending_header_q.job  <= job_q;
        pending_header_q.cb   <= cb_q;
        pending_header_q.col  <= col_q;
        pending_header_q.last <= col_q == last_col_q;
      end
      if (pending_q && rd_uncorrectable_i) begin
        lost_q <= 1'b1;
      end

      case (state_q)
        OutIdle: begin
          if (start_i) begin
            state_q    <= OutRead;
            job_q      <= start_job_i;
            cb_q       <= start_cb_i;
            col_q      <= ColWidth'(2);
            last_col_q <= start_bg_i ? ColWidth'(ColsBg2 - 1) : ColWidth'(ColsBg1 - 1);
            lost_q     <= 1'b0;
          end
        end
        OutRead: begin
          if (issue) begin
            col_q <= col_q + ColWidth'(1);
            if (col_q == last_col_q) begin
              state_q <= OutDrain;
            end
          end
        end
        OutDrain: begin
          if (last_sent) begin
            state_q <= OutFinish;
          end
        end
        OutFinish: begin
          if (finish_ready_i) begin
            state_q <= OutIdle;
          end
        end
        default: begin
          state_q <= OutIdle;
        end
      endcase

      // the rate matcher drops its mark of an uncorrectable column on a restart, so the flag
      // starts again as well
      if (restart) begin
        state_q <= OutRead;
        col_q   <= ColWidth'(2);
        lost_q  <= 1'b0;
      end
    end
  end

  assign idle_o         = state_q == OutIdle;
  assign finish_valid_o = state_q == OutFinish;
  assign finish_lost_o  = lost_q;
  assign fifo_error_o   = fifo_error;

`ifndef SYNTHESIS
  a_fifo_room: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_q |-> fifo_in_ready || fifo_error);
  // a column withdrawn by a fifo error is followed by column 2 of the same block
  a_cw_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cw_valid_o && !cw_ready_i |=> fifo_error ||
      cw_valid_o && $stable(cw_col_o) && $stable(cw_bits_o));
  a_restart: assert property (@(posedge clk_i) disable iff (!rst_ni)
    restart |=> state_q == OutRead && col_q == ColWidth'(2) && !pending_q && !cw_valid_o);
  a_start_idle: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> state_q == OutIdle);
  a_finish_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    finish_valid_o && !finish_ready_i |=> finish_valid_o && $stable(finish_lost_o));
`endif

endmodule
