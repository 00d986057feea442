module mnc_sched_lockstep
  import mnc_pkg::*;
  import mnc_sched_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault
) (
  input  logic                           clk_i,
  // the assertions' disable iff samples the reset, which is simulation only
  /* verilator lint_off SYNCASYNCNET */
  input  logic                           rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                           image_ready_i,
  input  logic [1:0][NumLayersWidth-1:0] num_layers_i,
  input  logic                           fail_i,
  input  logic                           cmd_valid_i,
  output logic                           cmd_ready_o,
  input  mnc_sched_cmd_t                 cmd_i,
  input  logic [1:0][NumColsMax-1:0]     col_active_i,
  output logic                           edge_valid_o,
  input  logic                           edge_ready_i,
  output mnc_edge_t                      edge_o,
  input  logic                           stop_i,
  output logic                           active_o,
  output logic                           job_o,
  output logic                           parity_err_o,
  output logic                           lock_err_o,
  output logic                           tmr_err_o,
  output logic                           rd_req_o,
  output mnc_sched_addr_t                rd_addr_o,
  input  logic                           rd_grant_i,
  input  logic                           rd_valid_i,
  input  mnc_sched_data_t                rd_data_i,
  input  logic                           rd_uncorrectable_i
);

  localparam int unsigned NumCopies = 2;

  // what the copies must agree on, don't-care fields cleared
  typedef struct packed {
    logic            cmd_ready;
    logic            edge_valid;
    mnc_edge_t       edge_data;
    logic            active;
    logic            parity_err;
    logic            rd_req;
    mnc_sched_addr_t rd_addr;
  } view_t;

  logic            copy_cmd_ready  [NumCopies];
  logic            copy_edge_valid [NumCopies];
  mnc_edge_t       copy_edge       [NumCopies];
  logic            copy_active     [NumCopies];
  logic            copy_parity_err [NumCopies];
  logic            copy_rd_req     [NumCopies];
  mnc_sched_addr_t copy_rd_addr    [NumCopies];
  view_t           view            [NumCopies];

  typedef struct packed {
    logic open;
    logic job;
    logic lock_err;
    logic hold;
  } pair_state_t;

  pair_state_t state_q;
  pair_state_t state_d;
  logic        open_q;
  logic        job_q;
  logic        lock_err_q;
  logic        hold_q;
  mnc_edge_t   held_edge_q;
  logic [1:0]  differ;
  logic        mismatch;
  logic recover;
  logic copy_stop;
  logic copy_fail;

  // the decoder closes a failed stream with stop, an idle pair is flushed at once
  assign recover   = lock_err_q && !open_q;
  assign copy_stop = stop_i || recover;
  assign copy_fail = fail_i || lock_err_q;

  // two copies in lockstep, each kept whole so that synthesis cannot share their flops
  for (genvar c = 0; c < NumCopies; c++) begin : g_copy
    mnc_sched_stream #(
      .Cfg(Cfg)
    ) u_stream (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .image_ready_i     (image_ready_i),
      .num_layers_i      (num_layers_i),
      .fail_i            (copy_fail),
      .cmd_valid_i       (cmd_valid_i && cmd_ready_o),
      .cmd_ready_o       (copy_cmd_ready[c]),
      .cmd_i             (cmd_i),
      .col_active_i      (col_active_i),
      .edge_valid_o      (copy_edge_valid[c]),
      .edge_ready_i      (edge_ready_i && edge_valid_o),
      .edge_o            (copy_edge[c]),
      .stop_i            (copy_stop),
      .active_o          (copy_active[c]),
      .parity_err_o      (copy_parity_err[c]),
      .rd_req_o          (copy_rd_req[c]),
      .rd_addr_o         (copy_rd_addr[c]),
      .rd_grant_i        (rd_grant_i),
      .rd_valid_i        (rd_valid_i),
      .rd_data_i         (rd_data_i),
      .rd_uncorrectable_i(rd_uncorrectable_i)
    );

    always_comb begin
      view[c]            = '0;
      view[c].cmd_ready  = copy_cmd_ready[c];
      view[c].edge_valid = copy_edge_valid[c];
      view[c].edge_data  = copy_edge_valid[c] ? copy_edge[c] : '0;
      view[c].active     = copy_active[c];
      view[c].parity_err = copy_parity_err[c];
      view[c].rd_req     = copy_rd_req[c];
      view[c].rd_addr    = copy_rd_req[c] ? copy_rd_addr[c] : '0;
    end
  end

  // the comparison is built twice, so that a fault in one comparator cannot hide a disagreement
  for (genvar k = 0; k < 2; k++) begin : g_compare
    mnc_sched_compare #(
      .T(view_t)
    ) u_compare (
      .a_i     (view[0]),
      .b_i     (view[1]),
      .differ_o(differ[k])
    );
  end

  assign mismatch = |differ;

  // Outputs follow copy 0, and a disagreement turns the stream into err edges at once. An edge
  // that the decoder holds is kept from the last agreed cycle until it is taken, because a held
  // edge must not change.
  always_comb begin
    cmd_ready_o  = copy_cmd_ready[0] && copy_cmd_ready[1] && !lock_err_q;
    edge_valid_o = copy_edge_valid[0];
    edge_o       = copy_edge[0];
    if (lock_err_q || mismatch) begin
      edge_valid_o = open_q;
      if (hold_q) begin
        edge_o = held_edge_q;
      end else begin
        edge_o     = '0;
        edge_o.err = 1'b1;
      end
    end
    active_o     = copy_active[0] || copy_active[1] || open_q || lock_err_q;
    parity_err_o = copy_parity_err[0] && !lock_err_q && !mismatch;
    rd_req_o     = copy_rd_req[0] && !lock_err_q;
    rd_addr_o    = copy_rd_addr[0];
    job_o        = job_q;
    lock_err_o   = mismatch && !lock_err_q;
  end

  // pair state, triplicated
  always_comb begin
    state_d = state_q;
    if (cmd_valid_i && cmd_ready_o) begin
      state_d.open = 1'b1;
      state_d.job  = cmd_i.job;
    end else if (stop_i) begin
      state_d.open = 1'b0;
    end

    if (copy_stop) begin
      state_d.lock_err = 1'b0;
    end else if (mismatch) begin
      state_d.lock_err = 1'b1;
    end
    state_d.hold = edge_valid_o && !edge_ready_i && !stop_i;
  end

  always_ff @(posedge clk_i) begin
    held_edge_q <= edge_o;
  end

  mnc_tmr_reg #(
    .T(pair_state_t)
  ) u_state (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (state_d),
    .q_o       (state_q),
    .mismatch_o(tmr_err_o)
  );

  assign open_q     = state_q.open;
  assign job_q      = state_q.job;
  assign lock_err_q = state_q.lock_err;
  assign hold_q     = state_q.hold;

`ifndef SYNTHESIS
  a_err_edge_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lock_err_q && open_q && !stop_i |-> edge_valid_o && (edge_o.err || hold_q));
  a_idle_recovers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) recover |=> !lock_err_q);
`endif

endmodule
