module mnc_dec_readout
  import mnc_pkg::*;
#(
  parameter int unsigned ZMax = 384,
  parameter int unsigned HdDepth = 6
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                active_i,
  input  logic                flush_i,
  input  logic                bg_i,
  input  logic                hd_buf_i,
  // read-out columns in the read pipeline, stages 1 to 4
  input  logic [3:0]          in_flight_i,
  output logic                issue_o,
  output logic [ColWidth-1:0] col_o,
  input  logic                col_valid_i,
  input  logic [ColWidth-1:0] col_i,
  input  logic [ZMax-1:0]     bits_i,
  output logic                done_o,
  output logic                check_err_o,
  // hard decisions
  output logic                hd_valid_o,
  input  logic                hd_ready_i,
  output mnc_hd_ctl_t         hd_ctl_o,
  output logic [ZMax-1:0]     hd_bits_o
);

  localparam int unsigned HdCountWidth = $clog2(HdDepth + 1);

  typedef struct packed {
    logic            parity;
    mnc_hd_ctl_t     ctl;
    logic [ZMax-1:0] bits;
  } hd_t;

  // columns issued against the room left in the output FIFO
  logic [ColWidth-1:0]     col_q;
  logic                    col_par_q;
  logic [ColWidth-1:0]     info_cols;
  logic                    all_issued;
  logic [HdCountWidth-1:0] hd_count;
  logic [2:0]              in_flight;
  logic                    hd_in_ready;
  logic                    hd_lost;
  hd_t                     hd_in;
  hd_t                     hd_out;

  assign info_cols  = bg_i ? ColWidth'(InfoColsBg2) : ColWidth'(InfoColsBg1);
  assign all_issued = col_q == info_cols;
  assign in_flight  = 3'(in_flight_i[0]) + 3'(in_flight_i[1]) + 3'(in_flight_i[2])
                    + 3'(in_flight_i[3]);
  assign issue_o    = active_i && !all_issued && 32'(hd_count) + 32'(in_flight) < HdDepth;
  assign col_o      = col_q;
  assign done_o     = all_issued && in_flight == '0 && !hd_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_q     <= '0;
      col_par_q <= 1'b0;
    end else if (!active_i) begin
      col_q     <= '0;
      col_par_q <= 1'b0;
    end else if (issue_o) begin
      col_q     <= col_q + ColWidth'(1);
      col_par_q <= ^(col_q + ColWidth'(1));
    end
  end

  // output FIFO
  assign hd_in.ctl.buf_sel = hd_buf_i;
  assign hd_in.ctl.col     = col_i;
  assign hd_in.ctl.last    = col_i == info_cols - ColWidth'(1);
  assign hd_in.bits        = bits_i;
  assign hd_in.parity      = ^{hd_in.ctl, hd_in.bits};

  mnc_fifo #(
    .T    (hd_t),
    .Depth(HdDepth)
  ) u_hd_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .in_valid_i (col_valid_i),
    .in_ready_o (hd_in_ready),
    .in_data_i  (hd_in),
    .out_valid_o(hd_valid_o),
    .out_ready_i(hd_ready_i),
    .out_data_o (hd_out),
    .count_o    (hd_count),
    .error_o    (hd_lost)
  );

  assign hd_ctl_o  = hd_out.ctl;
  assign hd_bits_o = hd_out.bits;

  // Every column leaves in order and carries a parity bit, and the column
  // counter has its own, so an upset in the counter or the FIFO data is found
  // before the done record is sent. A FIFO error drops the columns it held, so
  // it fails the read-out at once. Outside the read-out the FIFO holds nothing
  // that is still needed, and the error is ignored.
  logic [ColWidth-1:0] taken_q;
  logic                taken_par_q;
  logic                take;

  assign take = hd_valid_o && hd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q     <= '0;
      taken_par_q <= 1'b0;
    end else if (!active_i) begin
      taken_q     <= '0;
      taken_par_q <= 1'b0;
    end else if (take) begin
      taken_q     <= taken_q + ColWidth'(1);
      taken_par_q <= ^(taken_q + ColWidth'(1));
    end
  end

  assign check_err_o = active_i && (^{col_q, col_par_q} || ^{taken_q, taken_par_q} || hd_lost
                    || take && (^hd_out || hd_out.ctl.col != taken_q)
                    || all_issued && in_flight == '0 && hd_count == '0 && taken_q != info_cols);

`ifndef SYNTHESIS
  a_hd_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) col_valid_i |-> hd_in_ready || hd_lost);
  a_hd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    hd_valid_o && !hd_ready_i |=> $stable(hd_ctl_o) && hd_valid_o || hd_lost);
`endif

endmodule
