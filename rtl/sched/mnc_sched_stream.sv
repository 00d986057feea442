(* keep_hierarchy *)
module mnc_sched_stream
  import mnc_pkg::*;
  import mnc_sched_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  parameter int unsigned FifoDepth = 8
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
  output logic                           parity_err_o,
  output logic                           rd_req_o,
  output mnc_sched_addr_t                rd_addr_o,
  input  logic                           rd_grant_i,
  input  logic                           rd_valid_i,
  input  mnc_sched_data_t                rd_data_i,
  input  logic                           rd_uncorrectable_i
);

  localparam int unsigned TableBase = Cfg.SchedWords - TableRegion;
  localparam int unsigned PosWidth = LayerWidth;
  localparam int unsigned ReturnLatency = 2;
  localparam int unsigned ModLatency = 3;
  localparam int unsigned CreditWidth = $clog2(FifoDepth + 1);
  localparam int unsigned BuildWidth = $clog2(TableWords + 1);

  typedef enum logic [2:0] {
    StIdle,
    StBuild,
    StPrime,
    StRun,
    StHold
  } state_e;

  // list entry of one processing position
  typedef struct packed {
    logic                   parity;
    logic [1:0]             active;
    logic [DegreeWidth-1:0] degree;
    mnc_sched_addr_t        addr;
    logic [1:0]             deg_class;
    logic [LayerWidth-1:0]  row;
  } list_entry_t;

  // what travels with a read
  typedef struct packed {
    logic                  build;
    logic [BuildWidth-1:0] word;
    logic [LayerWidth-1:0] row;
    logic [1:0]            deg_class;
    logic [1:0]            active;
    logic                  first;
    logic                  last;
    logic                  second;
    logic                  iter_last;
  } read_tag_t;

  typedef struct packed {
    mnc_edge_t [1:0] edges;
    logic            second;
  } pair_t;

  state_e                        state_q;
  logic                          bg_q;
  logic [ZcWidth-1:0]            zc_q;
  logic                          dual_q;
  logic [2:0]                    set_q;
  logic [1:0][NumColsMax-1:0]    col_active_q;
  logic [NumLayersWidth-1:0]     num_layers_q;
  logic                          fail_q;
  logic                          err_sent_q;

  list_entry_t                   list_q [NumLayersMax];
  logic [NumLayersMax-1:0]       mask_q;
  logic                          mask_parity_q;
  logic [PosWidth-1:0]           first_pos_q;
  logic [PosWidth-1:0]           last_pos_q;

  logic [BuildWidth-1:0]         build_issued_q;
  logic [BuildWidth-1:0]         build_done_q;
  logic [BuildWidth-1:0]         build_words;
  logic                          build_err_q;

  logic [PosWidth-1:0]           cur_pos_q;
  mnc_sched_addr_t               cur_addr_q;
  logic [DegreeWidth-1:0]        words_left_q;
  logic                          cur_odd_q;
  logic                          cur_first_q;
  logic [LayerWidth-1:0]         cur_row_q;
  logic [1:0]                    cur_class_q;
  logic [1:0]                    cur_active_q;

  logic [CreditWidth-1:0]        inflight_q;
  read_tag_t [ReturnLatency-1:0] tag_q;
  logic [ReturnLatency-1:0]      tag_valid_q;
  read_tag_t [ModLatency-1:0]    mod_tag_q;
  logic [ModLatency-1:0]         mod_valid_q;
  logic [ModLatency-1:0]         mod_err_q;

  logic                          flush;
  logic                          grant;
  logic                          push;
  pair_t                         push_pair;
  logic                          fifo_ready;
  logic                          fifo_valid;
  pair_t                         fifo_pair;
  logic [CreditWidth-1:0]        fifo_count;
  logic                          fifo_err;
  logic                          pop;
  logic                          sel_q;

  logic failed;

  assign failed   = fail_i || fail_q;
  assign flush    = stop_i;
  assign grant    = rd_req_o && rd_grant_i;
  assign active_o = state_q != StIdle;

  // command
  assign cmd_ready_o = state_q == StIdle && image_ready_i && !fail_i;

  // first active layer, taken when the list is complete
  logic [PosWidth-1:0] start_pos;
  list_entry_t         start_entry;

  assign start_pos   = lowest_set(mask_q);
  assign start_entry = (start_pos < PosWidth'(NumLayersMax)) ? list_q[start_pos] : '0;

  assign build_words = BuildWidth'((num_layers_q + NumLayersWidth'(EntriesPerWord - 1))
                                   >> $clog2(EntriesPerWord));

  // layer activity from the extension column
  function automatic logic [1:0] layer_active(logic [ColWidth-1:0] ext_col,
                                              logic [1:0][NumColsMax-1:0] col_active, logic dual);
    logic [1:0] active;
    for (int unsigned h = 0; h < 2; h++) begin
      if (ext_col == ColWidth'(NoExtCol)) begin
        active[h] = 1'b1;
      end else if (ext_col < ColWidth'(NumColsMax)) begin
        active[h] = col_active[h][ext_col];
      end else begin
        active[h] = 1'b0;
      end
    end
    active[1] = active[1] && dual;
    return active;
  endfunction

  function automatic logic [PosWidth-1:0] lowest_set(logic [NumLayersMax-1:0] bits);
    logic [PosWidth-1:0] index;
    index = '0;
    for (int i = NumLayersMax - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = PosWidth'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [PosWidth-1:0] highest_set(logic [NumLayersMax-1:0] bits);
    logic [PosWidth-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < NumLayersMax; i++) begin
      if (bits[i]) begin
        index = PosWidth'(i);
      end
    end
    return index;
  endfunction

  // next active position after the current one, wrapping to the first
  logic [NumLayersMax-1:0] above;
  logic [PosWidth-1:0]     next_pos;
  list_entry_t             next_entry;
  logic                    next_parity_err;
  logic                    mask_parity_err;

  always_comb begin
    for (int unsigned p = 0; p < NumLayersMax; p++) begin
      above[p] = mask_q[p] && PosWidth'(p) > cur_pos_q;
    end
    next_pos        = (above != '0) ? lowest_set(above) : first_pos_q;
    next_entry      = (next_pos < PosWidth'(NumLayersMax)) ? list_q[next_pos] : '0;
    next_parity_err = ^next_entry;
    mask_parity_err = (^mask_q) != mask_parity_q;
  end

  // read requests
  logic credit_ok;
  logic last_word;

  assign credit_ok = fifo_count + inflight_q < CreditWidth'(FifoDepth);
  assign last_word = words_left_q == DegreeWidth'(1);

  always_comb begin
    rd_req_o  = 1'b0;
    rd_addr_o = cur_addr_q;
    if (state_q == StBuild && build_issued_q != build_words) begin
      rd_req_o  = 1'b1;
      rd_addr_o = mnc_sched_addr_t'(TableBase + (bg_q ? TableWords : 0))
          + mnc_sched_addr_t'(build_issued_q);
    end else if (state_q == StRun && !failed && credit_ok) begin
      rd_req_o = 1'b1;
    end
  end

  read_tag_t issue_tag;

  always_comb begin
    issue_tag           = '0;
    issue_tag.build     = state_q == StBuild;
    issue_tag.word      = build_issued_q;
    issue_tag.row       = cur_row_q;
    issue_tag.deg_class = cur_class_q;
    issue_tag.active    = cur_active_q;
    issue_tag.first     = cur_first_q;
    issue_tag.last      = last_word;
    issue_tag.second    = !(last_word && cur_odd_q);
    issue_tag.iter_last = last_word && cur_pos_q == last_pos_q;
  end

  // return path
  read_tag_t           ret_tag;
  logic                ret_valid;
  mnc_sched_ram_edge_t ret_edge [EdgesPerWord];
  logic [ShiftWidth-1:0] mod_shift [EdgesPerWord];

  assign ret_tag   = tag_q[ReturnLatency-1];
  assign ret_valid = tag_valid_q[ReturnLatency-1];

  for (genvar s = 0; s < EdgesPerWord; s++) begin : g_edge
    assign ret_edge[s] = rd_data_i[s*EdgeBits+:EdgeBits];

    mnc_sched_mod u_mod (
      .clk_i  (clk_i),
      .value_i(ret_edge[s].value[set_q]),
      .zc_i   (zc_q),
      .shift_o(mod_shift[s])
    );
  end

  // column shares the mod pipeline, so hold it beside the tag
  logic [ModLatency-1:0][EdgesPerWord-1:0][ColWidth-1:0] mod_col_q;

  always_ff @(posedge clk_i) begin
    mod_tag_q[0] <= ret_tag;
    mod_err_q[0] <= rd_uncorrectable_i;
    for (int unsigned s = 0; s < EdgesPerWord; s++) begin
      mod_col_q[0][s] <= ret_edge[s].col;
    end
    for (int unsigned k = 1; k < ModLatency; k++) begin
      mod_tag_q[k] <= mod_tag_q[k-1];
      mod_err_q[k] <= mod_err_q[k-1];
      mod_col_q[k] <= mod_col_q[k-1];
    end
  end

  // pair into the fifo
  read_tag_t done_tag;
  logic      error_push;

  assign done_tag = mod_tag_q[ModLatency-1];

  logic unused_done_tag;
  assign unused_done_tag = ^{done_tag.build, done_tag.word, cmd_i.job};
  assign error_push = state_q == StHold && !err_sent_q && !fifo_valid && inflight_q == '0;

  always_comb begin
    push_pair        = '0;
    push_pair.second = done_tag.second;
    for (int unsigned s = 0; s < EdgesPerWord; s++) begin
      push_pair.edges[s].col         = mod_col_q[ModLatency-1][s];
      push_pair.edges[s].shift       = mod_shift[s];
      push_pair.edges[s].layer       = done_tag.row;
      push_pair.edges[s].deg_class   = done_tag.deg_class;
      push_pair.edges[s].half_active = done_tag.active;
      push_pair.edges[s].err         = mod_err_q[ModLatency-1] || failed;
    end
    push_pair.edges[0].layer_first = done_tag.first;
    push_pair.edges[0].layer_last  = done_tag.last && !done_tag.second;
    push_pair.edges[0].iter_last   = done_tag.iter_last && !done_tag.second;
    push_pair.edges[1].layer_last  = done_tag.last;
    push_pair.edges[1].iter_last   = done_tag.iter_last;
    push = mod_valid_q[ModLatency-1];

    // a failed stream ends on one edge with err, so the decoder never waits
    if (error_push) begin
      push_pair              = '0;
      push_pair.edges[0].err = 1'b1;
      push                   = 1'b1;
    end
  end

  // The fifo's error goes to the assertions only. An error drops edge_valid_o of this copy while
  // the fifo holds a pair, and a pair refused in the error cycle is missing from the next cycle
  // on, so the pair compare sees every lost entry. An error of an empty fifo loses nothing.
  mnc_fifo #(
    .T    (pair_t),
    .Depth(FifoDepth)
  ) u_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush),
    .in_valid_i (push),
    .in_ready_o (fifo_ready),
    .in_data_i  (push_pair),
    .out_valid_o(fifo_valid),
    .out_ready_i(pop),
    .out_data_o (fifo_pair),
    .count_o    (fifo_count),
    .error_o    (fifo_err)
  );

  // One edge a cycle out of the pair. A failure marks the edges as they enter the FIFO, not
  // at the output, because an edge the decoder holds must not change until it is taken.
  always_comb begin
    edge_valid_o = fifo_valid && state_q != StIdle;
    edge_o       = fifo_pair.edges[sel_q];
    pop          = edge_valid_o && edge_ready_i && (sel_q || !fifo_pair.second);
  end

  // table words into the list
  mnc_sched_entry_t [EntriesPerWord-1:0] table_entries;

  assign table_entries = rd_data_i[EntriesPerWord*EntryBits-1:0];

  always_ff @(posedge clk_i) begin
    if (ret_valid && ret_tag.build) begin
      for (int unsigned e = 0; e < EntriesPerWord; e++) begin
        for (int unsigned p = 0; p < NumLayersMax; p++) begin
          if (p == EntriesPerWord * ret_tag.word + e) begin
            list_q[p].row       <= table_entries[e].row;
            list_q[p].deg_class <= table_entries[e].deg_class;
            list_q[p].addr      <= table_entries[e].addr;
            list_q[p].degree    <= table_entries[e].degree;
            list_q[p].active    <= layer_active(table_entries[e].ext_col, col_active_q, dual_q);
            list_q[p].parity    <= ^{table_entries[e].row, table_entries[e].deg_class,
                                     table_entries[e].addr, table_entries[e].degree,
                                     layer_active(table_entries[e].ext_col, col_active_q, dual_q)};
          end
        end
      end
    end
  end

  // control
  logic [NumLayersWidth-1:0] entry_base;

  assign entry_base = NumLayersWidth'(EntriesPerWord) * NumLayersWidth'(ret_tag.word);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      bg_q           <= 1'b0;
      zc_q           <= ZcWidth'(2);
      dual_q         <= 1'b0;
      set_q          <= '0;
      col_active_q   <= '0;
      num_layers_q   <= '0;
      fail_q         <= 1'b0;
      err_sent_q     <= 1'b0;
      mask_q         <= '0;
      mask_parity_q  <= 1'b0;
      first_pos_q    <= '0;
      last_pos_q     <= '0;
      build_issued_q <= '0;
      build_done_q   <= '0;
      build_err_q    <= 1'b0;
      cur_pos_q      <= '0;
      cur_addr_q     <= '0;
      words_left_q   <= '0;
      cur_odd_q      <= 1'b0;
      cur_first_q    <= 1'b0;
      cur_row_q      <= '0;
      cur_class_q    <= '0;
      cur_active_q   <= '0;
      inflight_q     <= '0;
      tag_q          <= '0;
      tag_valid_q    <= '0;
      mod_valid_q    <= '0;
      sel_q          <= 1'b0;
      parity_err_o   <= 1'b0;
    end else begin
      parity_err_o <= 1'b0;

      // read pipeline valids
      tag_q[0]       <= issue_tag;
      tag_valid_q[0] <= grant;
      for (int unsigned k = 1; k < ReturnLatency; k++) begin
        tag_q[k]       <= tag_q[k-1];
        tag_valid_q[k] <= tag_valid_q[k-1];
      end
      mod_valid_q[0] <= ret_valid && !ret_tag.build;
      for (int unsigned k = 1; k < ModLatency; k++) begin
        mod_valid_q[k] <= mod_valid_q[k-1];
      end
      inflight_q <= inflight_q + CreditWidth'(grant && state_q == StRun)
          - CreditWidth'(mod_valid_q[ModLatency-1]);

      // output selection
      if (edge_valid_o && edge_ready_i) begin
        sel_q <= !pop;
      end

      if (fail_i && state_q != StIdle) begin
        fail_q <= 1'b1;
      end

      case (state_q)
        StIdle: begin
          if (cmd_valid_i && cmd_ready_o) begin
            bg_q           <= cmd_i.bg;
            zc_q           <= cmd_i.zc;
            dual_q         <= cmd_i.dual;
            set_q          <= zc_lift_set(cmd_i.zc);
            col_active_q   <= col_active_i;
            num_layers_q   <= num_layers_i[cmd_i.bg];
            mask_q         <= '0;
            build_issued_q <= '0;
            build_done_q   <= '0;
            build_err_q    <= 1'b0;
            fail_q         <= 1'b0;
            err_sent_q     <= 1'b0;
            state_q        <= StBuild;
          end
        end

        StBuild: begin
          if (grant) begin
            build_issued_q <= build_issued_q + 1'b1;
          end
          if (ret_valid && ret_tag.build) begin
            build_done_q <= build_done_q + 1'b1;
            if (rd_uncorrectable_i) begin
              build_err_q <= 1'b1;
            end
            for (int unsigned e = 0; e < EntriesPerWord; e++) begin
              if (entry_base + NumLayersWidth'(e) < num_layers_q) begin
                mask_q[PosWidth'(entry_base+NumLayersWidth'(e))] <=
                    |layer_active(table_entries[e].ext_col, col_active_q, dual_q);
              end
            end
          end
          if (build_done_q == build_words) begin
            state_q <= (build_err_q || failed) ? StHold : StPrime;
          end
        end

        StPrime: begin
          mask_parity_q <= ^mask_q;
          first_pos_q   <= start_pos;
          last_pos_q    <= highest_set(mask_q);
          cur_pos_q     <= start_pos;
          cur_addr_q    <= start_entry.addr;
          words_left_q  <= (start_entry.degree + 1'b1) >> 1;
          cur_odd_q     <= start_entry.degree[0];
          cur_first_q   <= 1'b1;
          cur_row_q     <= start_entry.row;
          cur_class_q   <= start_entry.deg_class;
          cur_active_q  <= start_entry.active;
          if (failed || mask_q == '0 || ^start_entry) begin
            parity_err_o <= !failed && mask_q != '0;
            state_q      <= StHold;
          end else begin
            state_q <= StRun;
          end
        end

        StRun: begin
          if (failed) begin
            state_q <= StHold;
          end else if (mask_parity_err) begin
            parity_err_o <= 1'b1;
            state_q      <= StHold;
          end else if (grant) begin
            if (last_word) begin
              cur_pos_q    <= next_pos;
              cur_addr_q   <= next_entry.addr;
              words_left_q <= (next_entry.degree + 1'b1) >> 1;
              cur_odd_q    <= next_entry.degree[0];
              cur_first_q  <= 1'b1;
              cur_row_q    <= next_entry.row;
              cur_class_q  <= next_entry.deg_class;
              cur_active_q <= next_entry.active;
              if (next_parity_err) begin
                parity_err_o <= 1'b1;
                state_q      <= StHold;
              end
            end else begin
              cur_addr_q   <= cur_addr_q + 1'b1;
              words_left_q <= words_left_q - 1'b1;
              cur_first_q  <= 1'b0;
            end
          end
        end

        default: begin
          if (error_push) begin
            err_sent_q <= 1'b1;
          end
        end
      endcase

      // stop ends the stream in any state
      if (flush) begin
        state_q     <= StIdle;
        tag_valid_q <= '0;
        mod_valid_q <= '0;
        inflight_q  <= '0;
        sel_q       <= 1'b0;
        fail_q      <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  a_return_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_valid |-> rd_valid_i);
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && !fifo_err |-> fifo_ready);
  a_edge_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    edge_valid_o && !edge_ready_i && !flush |=> edge_valid_o && $stable(
      edge_o
  ) || fifo_err);
  a_cmd_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && cmd_ready_o |-> state_q == StIdle);
  a_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fifo_count + inflight_q <= CreditWidth'(FifoDepth) || fifo_err);
  a_build_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StBuild |-> build_words <= BuildWidth'(TableWords));
`endif

endmodule
