module mnc_enc_core
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgCodec,
  parameter type sched_cmd_t = mnc_sched_cmd_t,
  parameter type edge_t = mnc_edge_t,
  localparam int unsigned ZMax = Cfg.ZMax
) (
  input  logic                clk_i,
  input  logic                rst_ni,

  // block from the buffer table
  input  logic                start_i,
  input  logic                start_job_i,
  input  logic                start_bg_i,
  input  logic [ZcWidth-1:0]  start_zc_i,
  output logic                idle_o,
  output logic                result_valid_o,
  input  logic                result_ready_i,
  output mnc_stage_e          result_status_o,
  output mnc_fault_e          result_kind_o,

  // schedule passes
  output logic                sched_cmd_valid_o,
  input  logic                sched_cmd_ready_i,
  output sched_cmd_t          sched_cmd_o,
  input  logic                edge_valid_i,
  output logic                edge_ready_o,
  // verilator lint_off UNUSEDSIGNAL
  // degree class and half activity serve the decoder only
  input  edge_t               edge_i,
  // verilator lint_on UNUSEDSIGNAL

  // codeword buffer of the block, read data one cycle after the read
  output logic                rd_en_o,
  output logic [ColWidth-1:0] rd_col_o,
  input  logic [ZMax-1:0]     rd_data_i,
  input  logic                rd_uncorrectable_i,
  output logic                wr_en_o,
  output logic [ColWidth-1:0] wr_col_o,
  output logic [ZMax-1:0]     wr_data_o
);

  localparam int unsigned CoreLayers = 4;
  localparam int unsigned SolveSteps = 7;
  localparam int unsigned StepWidth = $clog2(SolveSteps);

  typedef enum logic [2:0] {
    CoreIdle,
    CoreEncodeCmd,
    CoreEncode,
    CoreCheckCmd,
    CoreCheck,
    CoreResult
  } core_state_e;

  typedef struct packed {
    logic                  valid;
    logic                  read;
    logic                  contrib;
    logic                  core;
    logic [LayerWidth-1:0] layer;
    logic [ColWidth-1:0]   col;
    logic [ShiftWidth-1:0] shift;
    logic                  first;
    logic                  last;
    logic                  pass_end;
    logic                  sched_err;
  } stage_t;

  core_state_e                 state_q;
  logic                        job_q;
  logic                        bg_q;
  logic [ZcWidth-1:0]          zc_q;
  logic                        pass_open_q;
  logic                        solved_q;
  logic                        solving_q;
  logic [StepWidth-1:0]        step_q;
  logic                        row1_has_kb_q;
  logic [2:0][ShiftWidth-1:0]  kb_shift_q;
  logic [CoreLayers-1:0][ZMax-1:0] lambda_q;
  logic [ZMax-1:0]             acc_q;
  logic                        check_fail_q;
  logic                        info_lost_q;
  logic                        parity_lost_q;
  logic                        sched_err_q;
  stage_t                      s1_q;
  stage_t                      s2_q;
  stage_t                      s3_q;
  // the column and shift are spent at the shifter, two stages earlier
  // verilator lint_off UNUSEDSIGNAL
  stage_t                      s4_q;
  // verilator lint_on UNUSEDSIGNAL

  logic                        checking;
  logic [ColWidth-1:0]         info_cols;
  logic                        edge_core;
  logic                        edge_contrib;
  logic                        hold_for_solve;
  logic                        edge_fire;
  logic                        pipe_empty;
  logic                        solve_go;
  stage_t                      s0;

  assign checking  = state_q == CoreCheck;
  assign info_cols = bg_q ? ColWidth'(InfoColsBg2) : ColWidth'(InfoColsBg1);

  // edge intake
  assign edge_core      = edge_i.layer < LayerWidth'(CoreLayers);
  assign edge_contrib   = checking ? 1'b1 :
      edge_core ? (edge_i.col < info_cols) : (edge_i.col < info_cols + ColWidth'(CoreLayers));
  assign hold_for_solve = !checking && !edge_core && !solved_q;
  assign edge_ready_o   = pass_open_q && (state_q == CoreEncode || checking) &&
      !(edge_valid_i && hold_for_solve);
  assign edge_fire      = edge_valid_i && edge_ready_o;

  // the read is issued from the registered edge, so the schedule unit's handshake does not
  // reach the buffer macros in the same cycle
  assign rd_en_o  = s1_q.valid && s1_q.read;
  assign rd_col_o = s1_q.col;

  always_comb begin
    s0           = '0;
    s0.valid     = edge_fire;
    s0.read      = edge_contrib;
    s0.contrib   = edge_contrib && !edge_i.err;
    s0.core      = edge_core;
    s0.layer     = edge_i.layer;
    s0.col       = edge_i.col;
    s0.shift     = edge_i.shift;
    s0.first     = edge_i.layer_first;
    s0.last      = edge_i.layer_last;
    s0.pass_end  = edge_i.iter_last || edge_i.err;
    s0.sched_err = edge_i.err;
  end

  assign pipe_empty = !s1_q.valid && !s2_q.valid && !s3_q.valid && !s4_q.valid;
  assign solve_go   = state_q == CoreEncode && !solved_q && !solving_q && edge_valid_i &&
      !edge_core && pipe_empty;

  // shifter, shared by the edge pipeline and the core solve
  logic                              shift_in_valid;
  logic [ZMax-1:0]                   shift_in;
  logic [1:0][ShiftWidth-1:0]        shift_amount;
  logic                              shift_out_valid;
  logic [ZMax-1:0]                   shift_out;
  logic [ShiftWidth-1:0]             middle_shift;
  logic [ShiftWidth-1:0]             middle_inverse;

  // the identity term of the first parity column sits in core row 1 of base graph 1 and row 2
  // of base graph 2, so the sum of the core rows equals that row's shift of p0
  assign middle_shift   = row1_has_kb_q ? kb_shift_q[1] : kb_shift_q[2];
  assign middle_inverse = (middle_shift == '0) ? '0 : ShiftWidth'(zc_q) - middle_shift;

  always_comb begin
    shift_in_valid  = s2_q.valid;
    shift_in        = s2_q.contrib ? rd_data_i : '0;
    shift_amount[0] = s2_q.shift;
    shift_amount[1] = '0;
    if (solving_q) begin
      case (step_q)
        StepWidth'(0): begin
          shift_in_valid  = 1'b1;
          shift_in        = lambda_q[0] ^ lambda_q[1] ^ lambda_q[2] ^ lambda_q[3];
          shift_amount[0] = middle_inverse;
        end
        StepWidth'(2): begin
          shift_in_valid  = 1'b1;
          shift_in        = shift_out;
          shift_amount[0] = kb_shift_q[0];
        end
        StepWidth'(3): begin
          shift_in_valid  = 1'b1;
          shift_in        = lambda_q[2];
          shift_amount[0] = row1_has_kb_q ? kb_shift_q[1] : '0;
        end
        default: begin
          shift_in_valid = 1'b0;
        end
      endcase
    end
  end

  mnc_shift #(
    .ZMax     (ZMax),
    .ElemWidth(1)
  ) u_shift (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(shift_in_valid),
    .data_i (shift_in),
    .zc_i   (zc_q),
    .split_i(1'b0),
    .shift_i(shift_amount),
    .valid_o(shift_out_valid),
    .data_o (shift_out)
  );

  // accumulate behind the shifter
  logic [ZMax-1:0] contrib_data;
  logic [ZMax-1:0] acc_next;

  assign contrib_data = (s4_q.valid && s4_q.contrib) ? shift_out : '0;
  assign acc_next     = (s4_q.first ? '0 : acc_q) ^ contrib_data;

  // parity writes, from the solve or at the end of an extension row
  always_comb begin
    wr_en_o   = 1'b0;
    wr_col_o  = '0;
    wr_data_o = '0;
    if (solving_q) begin
      case (step_q)
        StepWidth'(2): begin
          wr_en_o   = 1'b1;
          wr_col_o  = info_cols;
          wr_data_o = shift_out;
        end
        StepWidth'(4): begin
          wr_en_o   = 1'b1;
          wr_col_o  = info_cols + ColWidth'(1);
          wr_data_o = lambda_q[0] ^ shift_out;
        end
        StepWidth'(5): begin
          wr_en_o   = 1'b1;
          wr_col_o  = info_cols + ColWidth'(3);
          wr_data_o = lambda_q[3];
        end
        StepWidth'(6): begin
          wr_en_o   = 1'b1;
          wr_col_o  = info_cols + ColWidth'(2);
          wr_data_o = lambda_q[1];
        end
        default: begin
          wr_en_o = 1'b0;
        end
      endcase
    end else if (state_q == CoreEncode && s4_q.valid && !s4_q.core && s4_q.last &&
                 !s4_q.sched_err) begin
      wr_en_o   = 1'b1;
      wr_col_o  = info_cols + ColWidth'(s4_q.layer);
      wr_data_o = acc_next;
    end
  end

  // pipeline side information
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
      s4_q <= '0;
    end else begin
      s1_q <= s0;
      s2_q <= s1_q;
      s3_q <= s2_q;
      s4_q <= s3_q;
    end
  end

  // block sequencing
  logic pass_end;

  assign pass_end = s4_q.valid && s4_q.pass_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= CoreIdle;
      job_q         <= 1'b0;
      bg_q          <= 1'b0;
      zc_q          <= '0;
      pass_open_q   <= 1'b0;
      solved_q      <= 1'b0;
      solving_q     <= 1'b0;
      step_q        <= '0;
      row1_has_kb_q <= 1'b0;
      kb_shift_q    <= '0;
      lambda_q      <= '0;
      acc_q         <= '0;
      check_fail_q  <= 1'b0;
      info_lost_q   <= 1'b0;
      parity_lost_q <= 1'b0;
      sched_err_q   <= 1'b0;
    end else begin
      case (state_q)
        CoreIdle: begin
          if (start_i) begin
            state_q       <= CoreEncodeCmd;
            job_q         <= start_job_i;
            bg_q          <= start_bg_i;
            zc_q          <= start_zc_i;
            solved_q      <= 1'b0;
            row1_has_kb_q <= 1'b0;
            kb_shift_q    <= '0;
            lambda_q      <= '0;
            check_fail_q  <= 1'b0;
            info_lost_q   <= 1'b0;
            parity_lost_q <= 1'b0;
            sched_err_q   <= 1'b0;
          end
        end
        CoreEncodeCmd: begin
          if (sched_cmd_ready_i) begin
            state_q     <= CoreEncode;
            pass_open_q <= 1'b1;
          end
        end
        CoreEncode: begin
          if (pass_end) begin
            state_q <= s4_q.sched_err ? CoreResult : CoreCheckCmd;
          end
        end
        CoreCheckCmd: begin
          if (sched_cmd_ready_i) begin
            state_q     <= CoreCheck;
            pass_open_q <= 1'b1;
          end
        end
        CoreCheck: begin
          if (pass_end) begin
            state_q <= CoreResult;
          end
        end
        CoreResult: begin
          if (result_ready_i) begin
            state_q <= CoreIdle;
          end
        end
        default: begin
          state_q <= CoreIdle;
        end
      endcase

      if (edge_fire && s0.pass_end) begin
        pass_open_q <= 1'b0;
      end

      // shift of the first parity column in each core row
      if (edge_fire && !checking && edge_core && edge_i.col == info_cols) begin
        if (edge_i.layer[1:0] == 2'd1) begin
          row1_has_kb_q <= 1'b1;
        end
        if (edge_i.layer[1:0] != 2'd3) begin
          kb_shift_q[edge_i.layer[1:0]] <= edge_i.shift;
        end
      end

      // core solve
      if (solve_go) begin
        solving_q <= 1'b1;
        step_q    <= '0;
      end else if (solving_q) begin
        step_q <= step_q + StepWidth'(1);
        case (step_q)
          StepWidth'(2): begin
            lambda_q[2] <= shift_out;
          end
          StepWidth'(4): begin
            lambda_q[0] <= lambda_q[0] ^ shift_out;
            lambda_q[3] <= lambda_q[3] ^ shift_out;
          end
          StepWidth'(5): begin
            lambda_q[1] <= lambda_q[1] ^ lambda_q[0] ^ (row1_has_kb_q ? shift_out : '0);
          end
          StepWidth'(6): begin
            solving_q <= 1'b0;
            solved_q  <= 1'b1;
          end
          default: begin
          end
        endcase
      end

      // core row sums and extension rows
      if (s4_q.valid) begin
        if (state_q == CoreEncode && s4_q.core) begin
          lambda_q[s4_q.layer[1:0]] <= lambda_q[s4_q.layer[1:0]] ^ contrib_data;
        end else begin
          acc_q <= acc_next;
        end
        if (checking && s4_q.last && acc_next != '0) begin
          check_fail_q <= 1'b1;
        end
        if (s4_q.sched_err) begin
          sched_err_q <= 1'b1;
        end
      end

      // uncorrectable reads, split by whether the retained input is lost
      if (s2_q.valid && s2_q.contrib && rd_uncorrectable_i) begin
        if (s2_q.col < info_cols) begin
          info_lost_q <= 1'b1;
        end else begin
          parity_lost_q <= 1'b1;
        end
      end
    end
  end

  assign sched_cmd_valid_o = state_q == CoreEncodeCmd || state_q == CoreCheckCmd;
  always_comb begin
    sched_cmd_o      = '0;
    sched_cmd_o.job  = job_q;
    sched_cmd_o.bg   = bg_q;
    sched_cmd_o.zc   = zc_q;
    sched_cmd_o.dual = 1'b0;
  end

  assign idle_o         = state_q == CoreIdle;
  assign result_valid_o = state_q == CoreResult;

  always_comb begin
    result_status_o = StageOk;
    result_kind_o   = FaultNone;
    if (info_lost_q) begin
      result_status_o = StageFatal;
      result_kind_o   = FaultEccUncorr;
    end else if (sched_err_q) begin
      result_status_o = StageRetry;
      result_kind_o   = FaultSchedErr;
    end else if (parity_lost_q) begin
      result_status_o = StageRetry;
      result_kind_o   = FaultEccUncorr;
    end else if (check_fail_q) begin
      result_status_o = StageRetry;
      result_kind_o   = FaultSelfCheck;
    end
  end

`ifndef SYNTHESIS
  a_shift_in_step: assert property (@(posedge clk_i) disable iff (!rst_ni)
    s4_q.valid |-> shift_out_valid);
  a_solve_alone: assert property (@(posedge clk_i) disable iff (!rst_ni)
    solving_q |-> pipe_empty && !edge_fire);
  a_core_first: assert property (@(posedge clk_i) disable iff (!rst_ni)
    edge_fire && state_q == CoreEncode && edge_core |-> !solved_q);
  a_edge_in_pass: assert property (@(posedge clk_i) disable iff (!rst_ni)
    edge_fire |-> pass_open_q);
  a_shift_below_zc: assert property (@(posedge clk_i) disable iff (!rst_ni)
    edge_fire |-> edge_i.shift < ShiftWidth'(zc_q));
  a_cmd_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_cmd_valid_o && !sched_cmd_ready_i |=> sched_cmd_valid_o && $stable(sched_cmd_o));
  a_result_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_o && !result_ready_i |=> result_valid_o && $stable(result_status_o));
  a_start_idle: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> state_q == CoreIdle);
`endif

endmodule
