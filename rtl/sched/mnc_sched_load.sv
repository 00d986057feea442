module mnc_sched_load
  import mnc_pkg::*;
  import mnc_sched_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault
) (
  input  logic            clk_i,
  // the assertions' disable iff samples the reset, which is simulation only
  /* verilator lint_off SYNCASYNCNET */
  input  logic            rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic            start_i,
  input  mnc_addr_t       base_i,
  output logic            busy_o,
  output logic            done_o,
  output logic            fail_o,
  output mnc_sched_geom_t geom_o,
  output logic            img_req_valid_o,
  input  logic            img_req_ready_i,
  output mnc_dma_req_t    img_req_o,
  input  logic            img_data_valid_i,
  output logic            img_data_ready_o,
  input  mnc_dma_rdata_t  img_data_i,
  output logic            wr_valid_o,
  output mnc_sched_addr_t wr_addr_o,
  output mnc_sched_data_t wr_data_o,
  output logic            tmr_err_o,
  output logic            wr_err_o
);

  localparam int unsigned TableBase = Cfg.SchedWords - TableRegion;
  localparam int unsigned BytesPerWord = AxiDataWidth / 8;
  localparam int unsigned ValueLimit = 384;

  typedef enum logic [2:0] {
    StIdle,
    StHeadReq,
    StHeadData,
    StBodyReq,
    StBody,
    StFinish
  } state_e;

  typedef enum logic [1:0] {
    SecBg1Layers,
    SecBg1Edges,
    SecBg2Layers,
    SecBg2Edges
  } section_e;

  // load control, triplicated
  typedef struct packed {
    state_e            state;
    section_e          section;
    logic [15:0]       count;
    logic [15:0]       remaining;
    logic              bad;
    logic              redo;
    mnc_addr_t         base;
    mnc_addr_t         body_addr;
    mnc_sched_header_t header;
    logic              wr_valid;
    logic              done;
    logic              fail;
  } ctl_t;

  ctl_t              ctl_q;
  ctl_t              ctl_d;
  state_e            state_q;
  section_e          section_q;
  logic [15:0]       count_q;
  logic [15:0]       remaining_q;
  logic              bad_q;
  logic              redo_q;
  mnc_addr_t         base_q;
  mnc_sched_header_t header_q;
  logic              wr_valid_q;
  logic              beat;
  logic              ctl_mismatch;

  // image beats from the dma, behind a registered handshake
  logic              img_valid;
  logic              img_ready;
  mnc_dma_rdata_t    img_data;
  logic              img_perr;
  logic              skid_mismatch;

  mnc_sched_skid u_skid (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .in_valid_i    (img_data_valid_i),
    .in_ready_o    (img_data_ready_o),
    .in_data_i     (img_data_i),
    .out_valid_o   (img_valid),
    .out_ready_i   (img_ready),
    .out_data_o    (img_data),
    .out_perr_o    (img_perr),
    .tmr_mismatch_o(skid_mismatch)
  );

  assign state_q     = ctl_q.state;
  assign section_q   = ctl_q.section;
  assign count_q     = ctl_q.count;
  assign remaining_q = ctl_q.remaining;
  assign bad_q       = ctl_q.bad;
  assign redo_q      = ctl_q.redo;
  assign base_q      = ctl_q.base;
  assign header_q    = ctl_q.header;
  assign wr_valid_q  = ctl_q.wr_valid;
  assign done_o      = ctl_q.done;
  assign fail_o      = ctl_q.fail;

  assign beat      = img_valid && img_ready;
  assign img_ready = state_q == StHeadData || state_q == StBody;
  assign busy_o    = state_q != StIdle;

  // header check
  mnc_sched_header_t header;
  logic              header_ok;
  logic [15:0]       expected_total;

  assign header = mnc_sched_header_t'(img_data.data);

  always_comb begin
    expected_total = 16'd1 + 16'(header.bg1_layers) + header.bg1_edge_words
        + 16'(header.bg2_layers) + header.bg2_edge_words;
    header_ok = header.magic == ImageMagic
        && header.version == ImageVersion
        && header.bg1_layers != '0
        && header.bg2_layers != '0
        && header.bg1_layers <= 8'(LayersBg1)
        && header.bg2_layers <= 8'(LayersBg2)
        && header.bg1_edge_words != '0
        && header.bg2_edge_words != '0
        && header.bg1_edge_words[0] == 1'b0
        && header.bg2_edge_words[0] == 1'b0
        && 17'(header.bg1_edge_words) + 17'(header.bg2_edge_words) <= 17'(2 * TableBase)
        && header.total_words == expected_total
        && header.rsvd == '0;
  end

  // section bookkeeping
  logic        bg_sel;
  logic        is_layer;
  logic [15:0] section_words;
  logic [15:0] edge_words;
  mnc_sched_addr_t edge_base;

  always_comb begin
    bg_sel    = section_q == SecBg2Layers || section_q == SecBg2Edges;
    is_layer  = section_q == SecBg1Layers || section_q == SecBg2Layers;
    edge_words = bg_sel ? header_q.bg2_edge_words : header_q.bg1_edge_words;
    edge_base = bg_sel ? mnc_sched_addr_t'(header_q.bg1_edge_words >> 1) : '0;
    case (section_q)
      SecBg1Layers: section_words = 16'(header_q.bg1_layers);
      SecBg1Edges:  section_words = header_q.bg1_edge_words;
      SecBg2Layers: section_words = 16'(header_q.bg2_layers);
      default:      section_words = header_q.bg2_edge_words;
    endcase
  end

  // word conversion
  mnc_sched_image_layer_t image_layer;
  mnc_sched_image_edge_t  image_edge;
  mnc_sched_entry_t       entry;
  mnc_sched_ram_edge_t    ram_edge;
  logic                   layer_ok;
  logic                   edge_ok;
  logic [7:0]             row_limit;
  logic [7:0]             col_limit;
  logic                   section_end;

  assign image_layer = mnc_sched_image_layer_t'(img_data.data);
  assign image_edge  = mnc_sched_image_edge_t'(img_data.data);
  assign section_end = count_q == section_words - 16'd1;

  // ranges of the section's base graph
  assign row_limit = bg_sel ? 8'(LayersBg2) : 8'(LayersBg1);
  assign col_limit = bg_sel ? 8'(ColsBg2) : 8'(ColsBg1);

  always_comb begin
    entry.row       = image_layer.row[LayerWidth-1:0];
    entry.deg_class = image_layer.deg_class[1:0];
    entry.ext_col   = image_layer.ext_col[ColWidth-1:0];
    entry.degree    = image_layer.degree[DegreeWidth-1:0];
    entry.addr      = edge_base + mnc_sched_addr_t'(image_layer.first >> 1);
    layer_ok = image_layer.row < row_limit
        && image_layer.deg_class < 8'(NumDegClasses)
        && (image_layer.ext_col < col_limit || image_layer.ext_col == 8'(NoExtCol))
        && image_layer.degree != '0
        && image_layer.degree < 8'(1 << DegreeWidth)
        && image_layer.first[0] == 1'b0
        && 17'(image_layer.first) + 17'(image_layer.degree) <= 17'(edge_words)
        && image_layer.rsvd == '0;

    ram_edge.col = image_edge.col[ColWidth-1:0];
    edge_ok      = image_edge.col < col_limit
        && image_edge.row < row_limit
        && image_edge.rsvd == '0;
    for (int unsigned s = 0; s < NumLiftSets; s++) begin
      ram_edge.value[s] = image_edge.value[s][ValueWidth-1:0];
      edge_ok = edge_ok && image_edge.value[s] < ImageValueWidth'(ValueLimit);
    end
  end

  // Staging of a ram word. Every staged part carries a parity bit from its conversion to the
  // write, and a word that fails it is not written and makes the load start again. A beat that
  // failed its lane parity in the input register stages its part with the parity bit inverted,
  // so that its word is dropped in the same way.
  mnc_sched_entry_t [EntriesPerWord-1:0] entries_q;
  logic [EntriesPerWord-1:0]             entries_parity_q;
  mnc_sched_ram_edge_t                   edge_q;
  logic                                  edge_parity_q;
  mnc_sched_addr_t                       wr_addr_q;
  logic                                  wr_addr_parity_q;
  mnc_sched_data_t                       wr_data_q;
  logic                                  wr_data_parity_q;
  mnc_sched_entry_t [EntriesPerWord-1:0] entries_next;
  logic [EntriesPerWord-1:0]             entries_parity_next;
  logic [1:0]                            entry_slot;
  mnc_sched_addr_t                       wr_addr_next;
  logic                                  wr_err;

  assign entry_slot = count_q[1:0];

  always_comb begin
    entries_next                    = entries_q;
    entries_parity_next             = entries_parity_q;
    entries_next[entry_slot]        = entry;
    entries_parity_next[entry_slot] = ^entry ^ img_perr;
    for (int unsigned e = 0; e < EntriesPerWord; e++) begin
      if (e > entry_slot) begin
        entries_next[e]        = '0;
        entries_parity_next[e] = 1'b0;
      end
    end
    if (is_layer) begin
      wr_addr_next = mnc_sched_addr_t'(TableBase + (bg_sel ? TableWords : 0))
          + mnc_sched_addr_t'(count_q >> 2);
    end else begin
      wr_addr_next = edge_base + mnc_sched_addr_t'(count_q >> 1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat && state_q == StBody) begin
      wr_addr_q        <= wr_addr_next;
      wr_addr_parity_q <= ^wr_addr_next;
      if (is_layer) begin
        entries_q[entry_slot]        <= entry;
        entries_parity_q[entry_slot] <= ^entry ^ img_perr;
        wr_data_q                    <= {TablePad'(0), entries_next};
        wr_data_parity_q             <= ^entries_parity_next;
      end else begin
        edge_q           <= ram_edge;
        edge_parity_q    <= ^ram_edge ^ img_perr;
        wr_data_q        <= {ram_edge, edge_q};
        wr_data_parity_q <= ^ram_edge ^ edge_parity_q ^ img_perr;
      end
    end
  end

  assign wr_err     = wr_valid_q && ((^wr_addr_q != wr_addr_parity_q) ||
                                     (^wr_data_q != wr_data_parity_q));
  assign wr_valid_o = wr_valid_q && !wr_err;
  // a spoilt header beat is reported here, a spoilt body beat through the word it drops
  assign wr_err_o   = wr_err || (beat && img_perr && state_q == StHeadData);
  assign wr_addr_o  = wr_addr_q;
  assign wr_data_o  = wr_data_q;

  // control
  logic stream_end;
  logic body_ok;

  assign stream_end = beat && img_data.last;
  assign body_ok = section_q == SecBg2Edges && section_end && !img_data.err;

  always_comb begin
    ctl_d          = ctl_q;
    ctl_d.wr_valid = 1'b0;
    ctl_d.done     = 1'b0;
    ctl_d.fail     = 1'b0;
    if (wr_err) begin
      ctl_d.redo = 1'b1;
    end

    case (state_q)
      StIdle: begin
        if (start_i) begin
          ctl_d.base  = base_i;
          ctl_d.bad   = 1'b0;
          ctl_d.redo  = 1'b0;
          ctl_d.state = StHeadReq;
        end
      end

      // the body address is formed here, to keep the adder off the request port
      StHeadReq: begin
        ctl_d.body_addr = base_q + mnc_addr_t'(BytesPerWord);
        if (img_req_ready_i) begin
          ctl_d.state = StHeadData;
        end
      end

      StHeadData: begin
        if (beat) begin
          ctl_d.header = header;
          if (!img_data.last) begin
            ctl_d.bad = 1'b1;
          end else if (img_perr && !img_data.err && !bad_q) begin
            // an upset in the input register: ask for the header again
            ctl_d.state = StHeadReq;
          end else if (img_data.err || !header_ok || bad_q) begin
            ctl_d.fail  = 1'b1;
            ctl_d.state = StIdle;
          end else begin
            ctl_d.state = StBodyReq;
          end
        end
      end

      StBodyReq: begin
        ctl_d.section   = SecBg1Layers;
        ctl_d.count     = '0;
        ctl_d.remaining = header_q.total_words - 16'd1;
        if (img_req_ready_i) begin
          ctl_d.state = StBody;
        end
      end

      StBody: begin
        if (beat) begin
          ctl_d.remaining = remaining_q - 16'd1;
          // a beat spoilt in the input register is checked again on the second pass
          if (img_perr) begin
            ctl_d.redo = 1'b1;
          end else if (is_layer ? !layer_ok : !edge_ok) begin
            ctl_d.bad = 1'b1;
          end
          if (is_layer ? (entry_slot == 2'd3 || section_end) : count_q[0]) begin
            ctl_d.wr_valid = !img_data.err;
          end
          if (section_end) begin
            ctl_d.count   = '0;
            ctl_d.section = section_e'(section_q + 2'd1);
          end else begin
            ctl_d.count = count_q + 16'd1;
          end
          if (img_data.last != (remaining_q == 16'd1)) begin
            ctl_d.bad = 1'b1;
          end

          if (stream_end) begin
            if (body_ok && !bad_q && (img_perr || (is_layer ? layer_ok : edge_ok))) begin
              ctl_d.state = StFinish;
            end else begin
              ctl_d.fail  = 1'b1;
              ctl_d.state = StIdle;
            end
          end
        end
      end

      // the last word is written here, and a word dropped by an upset is written again by a
      // second pass over the image
      StFinish: begin
        if (redo_q || wr_err) begin
          ctl_d.redo  = 1'b0;
          ctl_d.state = StHeadReq;
        end else begin
          ctl_d.done  = 1'b1;
          ctl_d.state = StIdle;
        end
      end

      default: ctl_d.state = StIdle;
    endcase
  end

  mnc_tmr_reg #(
    .T(ctl_t)
  ) u_ctl (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (ctl_d),
    .q_o       (ctl_q),
    .mismatch_o(ctl_mismatch)
  );

  assign tmr_err_o = ctl_mismatch || skid_mismatch;

  // dma requests
  always_comb begin
    img_req_valid_o = state_q == StHeadReq || state_q == StBodyReq;
    img_req_o.job   = 1'b0;
    if (state_q == StHeadReq) begin
      img_req_o.addr = base_q;
      img_req_o.len  = LenWidth'(BytesPerWord);
    end else begin
      img_req_o.addr = ctl_q.body_addr;
      img_req_o.len  = LenWidth'(header_q.total_words - 16'd1) * LenWidth'(BytesPerWord);
    end
  end

  // magic and version were checked on arrival
  logic unused_header;
  assign unused_header = ^{header_q.rsvd, header_q.version, header_q.magic};

  // geometry of the held image
  always_comb begin
    geom_o.num_layers[0] = NumLayersWidth'(header_q.bg1_layers);
    geom_o.num_layers[1] = NumLayersWidth'(header_q.bg2_layers);
    geom_o.edge_end      = mnc_sched_addr_t'((header_q.bg1_edge_words
                                              + header_q.bg2_edge_words) >> 1);
  end

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.SchedWords >= 2 * TableRegion && Cfg.SchedWords <= (1 << WordAddrWidth))
    else $fatal(1, "SchedWords out of range");
    assert (2 ** $clog2(Cfg.SchedWords) == Cfg.SchedWords)
    else $fatal(1, "SchedWords must be a power of two");
  end

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == StIdle);
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    img_req_valid_o && !img_req_ready_i |=> img_req_valid_o && $stable(
      img_req_o
  ));
  a_one_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done_o && fail_o));
`endif

endmodule
