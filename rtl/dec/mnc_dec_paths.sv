module mnc_dec_paths
  import mnc_pkg::*;
  import mnc_dec_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               start_i,
  input  logic               issue_i,
  input  mnc_dec_read_e      class_i,
  input  logic               iter_end_i,
  input  logic               held_i,
  input  logic               run_i,
  input  logic               bg_i,
  input  logic [ZcWidth-1:0] zc_i,
  input  logic               dual_i,
  output mnc_dec_paths_t     last_o
);

`ifndef SYNTHESIS

  int unsigned     path_iteration;
  int unsigned     path_fresh;
  int unsigned     path_forward;
  int unsigned     path_residue;
  int unsigned     path_stalled;
  logic            path_held;
  logic            path_started;
  longint unsigned path_cycle;
  longint unsigned path_mark;
  mnc_dec_paths_t  path_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_iteration <= 0;
      path_fresh     <= 0;
      path_forward   <= 0;
      path_residue   <= 0;
      path_stalled   <= 0;
      path_held      <= 1'b0;
      path_started   <= 1'b0;
      path_cycle     <= 0;
      path_mark      <= 0;
      path_last      <= '{default: 0};
    end else begin
      path_cycle <= path_cycle + 1;
      if (start_i) begin
        path_iteration <= 0;
        path_fresh     <= 0;
        path_forward   <= 0;
        path_residue   <= 0;
        path_stalled   <= 0;
        path_held      <= 1'b0;
        path_started   <= 1'b0;
      end else if (issue_i) begin
        automatic int unsigned fresh = path_fresh + 32'(class_i == ReadFresh);
        automatic int unsigned forward = path_forward + 32'(class_i inside {ReadForwardHeld, ReadForwardNow});
        automatic int unsigned residue = path_residue + 32'(class_i == ReadResidue);
        automatic int unsigned stalled = path_stalled + 32'(path_held);
        automatic longint unsigned mark = path_started ? path_mark : path_cycle;
        path_held    <= 1'b0;
        path_started <= 1'b1;
        path_mark    <= mark;
        path_fresh   <= fresh;
        path_forward <= forward;
        path_residue <= residue;
        path_stalled <= stalled;
        if (iter_end_i) begin
          path_iteration <= path_iteration + 1;
          path_mark      <= path_cycle;
          path_fresh     <= 0;
          path_forward   <= 0;
          path_residue   <= 0;
          path_stalled   <= 0;
          path_last      <= '{
              iteration: path_iteration + 1,
              fresh: fresh,
              forward: forward,
              residue: residue,
              stalled: stalled,
              cycles: int'(path_cycle - mark)
          };
          if ($test$plusargs("dec_paths")) begin
            $display("%m: BG%0d Zc %0d dual %0d iteration %0d: %0d cycles, reads %0d fresh, %0d forwarded, %0d residue, %0d stalled",
                     bg_i ? 2 : 1, zc_i, dual_i, path_iteration + 1, path_cycle - mark,
                     fresh, forward, residue, stalled);
          end
        end
      end else if (held_i) begin
        path_held <= 1'b1;
      end else if (!run_i) begin
        path_held <= 1'b0;
      end
    end
  end
  assign last_o = path_last;
`else
  logic unused;

  assign last_o = '0;

  assign unused = ^{clk_i, rst_ni, start_i, issue_i, class_i, iter_end_i, held_i, run_i, bg_i, zc_i,
                    dual_i};
`endif

endmodule
