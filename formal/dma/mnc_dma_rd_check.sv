module mnc_dma_rd_check
  import mnc_pkg::*;
  import mnc_dma_rd_proof_pkg::*;
(
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  logic           [NumRdClients-1:0]         req_valid_i,
  input  logic           [NumRdClients-1:0]         req_ready_o,
  input  mnc_dma_req_t   [NumRdClients-1:0]         req_i,
  input  logic           [NumRdClients-1:0]         data_valid_o,
  input  logic           [NumRdClients-1:0]         data_ready_i,
  input  mnc_dma_rdata_t [NumRdClients-1:0]         data_o,
  output logic           [NumRdClients-1:0][StreamTagWidth-1:0] next_tag_o,
  output logic           [NumRdClients-1:0]         full_o
);

  localparam int unsigned SeqWidth = $clog2(OpenStreams) + 1;
  localparam int unsigned Lanes = AxiDataWidth / 8;

  // open streams per client, in request order
  typedef struct packed {
    logic [7:0] offset;
    logic [8:0] len;
  } stream_t;

  stream_t [NumRdClients-1:0][OpenStreams-1:0] stream_q;
  logic    [NumRdClients-1:0][SeqWidth-1:0]    wr_q;
  logic    [NumRdClients-1:0][SeqWidth-1:0]    rd_q;
  logic    [NumRdClients-1:0][3:0]             beat_q;

  logic    [NumRdClients-1:0]                  accept;
  logic    [NumRdClients-1:0]                  deliver;
  logic    [NumRdClients-1:0]                  open;
  stream_t [NumRdClients-1:0]                  current;
  logic    [NumRdClients-1:0]                  last_expected;
  logic    [NumRdClients-1:0]                  data_expected;

  for (genvar c = 0; c < NumRdClients; c++) begin : g_client
    assign accept[c]     = req_valid_i[c] && req_ready_o[c];
    assign deliver[c]    = data_valid_o[c] && data_ready_i[c];
    assign open[c]       = wr_q[c] != rd_q[c];
    assign full_o[c]     = SeqWidth'(wr_q[c] - rd_q[c]) == SeqWidth'(OpenStreams);
    assign next_tag_o[c] = {2'(c), wr_q[c][SeqWidth-2:0]};
    assign current[c]    = stream_q[c][rd_q[c][SeqWidth-2:0]];

    // the last output beat of a stream is beat (len - 1) / 16
    assign last_expected[c] = beat_q[c] == current[c].len[7:4] - 4'(current[c].len[3:0] == '0);

    // expected stream bytes, bytes past the length are undefined
    always_comb begin
      data_expected[c] = 1'b1;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        logic [8:0] index;
        logic [7:0] window_addr;
        index       = {1'b0, beat_q[c], 4'(lane)};
        window_addr = current[c].offset + index[7:0];
        if (index < current[c].len &&
            data_o[c].data[lane*8+:8] != memory_byte({2'(c), rd_q[c][SeqWidth-2:0], window_addr})) begin
          data_expected[c] = 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_q[c]   <= '0;
        rd_q[c]   <= '0;
        beat_q[c] <= '0;
      end else begin
        if (accept[c]) begin
          wr_q[c] <= wr_q[c] + 1'b1;
        end
        if (deliver[c]) begin
          if (data_o[c].last) begin
            rd_q[c]   <= rd_q[c] + 1'b1;
            beat_q[c] <= '0;
          end else begin
            beat_q[c] <= beat_q[c] + 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (accept[c]) begin
        stream_q[c][wr_q[c][SeqWidth-2:0]] <= '{offset: req_i[c].addr[7:0], len: req_i[c].len[8:0]};
      end
    end
  end

  // verilog_format: off
  for (genvar c = 0; c < NumRdClients; c++) begin : g_assert
    a_open: assert property (@(posedge clk_i) !rst_ni || !data_valid_o[c] || open[c]);
    a_no_err: assert property (@(posedge clk_i) !rst_ni || !data_valid_o[c] || !data_o[c].err);
    a_last: assert property (@(posedge clk_i) !rst_ni || !data_valid_o[c] || data_o[c].last == last_expected[c]);
    a_data: assert property (@(posedge clk_i) !rst_ni || !data_valid_o[c] || data_expected[c]);
    a_open_range: assert property (@(posedge clk_i) !rst_ni || SeqWidth'(wr_q[c] - rd_q[c]) <= SeqWidth'(OpenStreams));
  end

  c_stream: cover property (@(posedge clk_i) rst_ni && deliver[0] && data_o[0].last);
  c_long_stream: cover property (@(posedge clk_i) rst_ni && deliver[1] && data_o[1].last && beat_q[1] == 4'd2);
  c_two_clients: cover property (@(posedge clk_i) rst_ni && rd_q[0] == SeqWidth'(1) && rd_q[2] == SeqWidth'(1));
  c_second_stream: cover property (@(posedge clk_i) rst_ni && deliver[3] && data_o[3].last && rd_q[3] == SeqWidth'(1));
  c_offset: cover property (@(posedge clk_i) rst_ni && deliver[2] && current[2].offset[3:0] != '0);
  c_flush: cover property (@(posedge clk_i) rst_ni && deliver[0] && data_o[0].last &&
    current[0].offset[3:0] != '0 && 5'(current[0].offset[3:0]) + 5'(current[0].len[3:0] - 4'd1) < 5'd16);
  // verilog_format: on

endmodule
