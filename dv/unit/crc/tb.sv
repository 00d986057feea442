module tb;
  import mnc_pkg::*;

  localparam mnc_cfg_t Cfg = MncCfgDefault;
  localparam int unsigned HalfWidth = Cfg.ZMax / 2;
  localparam int unsigned Trials = 400;

  typedef enum int unsigned {
    FlipNone,
    FlipData,
    FlipParity
  } flip_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 400000) begin
      $fatal(1, "watchdog: crc unit test did not finish");
    end
  end

  // hard-decision buffer
  logic                hd_valid = 1'b0;
  logic                hd_ready;
  mnc_hd_ctl_t         hd_ctl = '0;
  logic [Cfg.ZMax-1:0] hd_bits = '0;
  logic                rd_en = 1'b0;
  logic                rd_buf = 1'b0;
  logic [ColWidth-1:0] rd_col = '0;
  logic [Cfg.ZMax-1:0] rd_data;
  logic [1:0]          rd_corrected;
  logic [1:0]          rd_uncorrectable;
  logic                tmr_mismatch;

  mnc_crc_hd_buf #(
    .Cfg(Cfg)
  ) u_hd_buf (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .hd_valid_i        (hd_valid),
    .hd_ready_o        (hd_ready),
    .hd_ctl_i          (hd_ctl),
    .hd_bits_i         (hd_bits),
    .rd_en_i           (rd_en),
    .rd_buf_i          (rd_buf),
    .rd_col_i          (rd_col),
    .rd_data_o         (rd_data),
    .rd_corrected_o    (rd_corrected),
    .rd_uncorrectable_o(rd_uncorrectable),
    .tmr_mismatch_o    (tmr_mismatch)
  );

  // event register
  mnc_err_t err_in = '0;
  mnc_err_t err_out;

  mnc_err_reg u_err_reg (
    .clk_i (clk),
    .rst_ni(rst_n),
    .d_i   (err_in),
    .q_o   (err_out)
  );

  // flipped values, static so that a force can take them
  logic [Cfg.ZMax-1:0] bits_flip;
  logic [1:0]          parity_flip;
  mnc_err_t            event_flip;

  // written columns, by buffer and column
  logic [Cfg.ZMax-1:0] written[2][InfoColsBg1];
  flip_e               flipped[2][InfoColsBg1];
  int unsigned         flip_half[2][InfoColsBg1];
  int unsigned         counts[flip_e];

  // A run of columns into one buffer, one a cycle, with at most one flip. The flip
  // lands in the cycle after the column was taken, before its write.
  task automatic write_run(input logic buf_sel, input int unsigned first, input int unsigned len,
                           input int unsigned flip_at, input flip_e kind);
    for (int unsigned c = first; c < first + len; c++) begin
      @(negedge clk);
      hd_valid       = 1'b1;
      hd_ctl.buf_sel = buf_sel;
      hd_ctl.col     = ColWidth'(c);
      hd_ctl.last    = c == first + len - 1;
      for (int unsigned w = 0; w < Cfg.ZMax; w += 32) hd_bits[w+:32] = $urandom;
      written[buf_sel][c] = hd_bits;
      flipped[buf_sel][c] = FlipNone;
      if (c == flip_at && kind != FlipNone) begin
        int unsigned half;
        half = $urandom_range(1);
        flipped[buf_sel][c]   = kind;
        flip_half[buf_sel][c] = half;
        fork
          begin
            @(posedge clk);
            #1;
            if (kind == FlipData) begin
              int unsigned bit_index;
              bit_index = half * HalfWidth + $urandom_range(HalfWidth - 1);
              bits_flip = u_hd_buf.wr_bits_q;
              bits_flip[bit_index] = ~bits_flip[bit_index];
              force u_hd_buf.wr_bits_q = bits_flip;
              release u_hd_buf.wr_bits_q;
            end else begin
              parity_flip = u_hd_buf.wr_parity_q;
              parity_flip[half] = ~parity_flip[half];
              force u_hd_buf.wr_parity_q = parity_flip;
              release u_hd_buf.wr_parity_q;
            end
          end
        join_none
      end
    end
    @(negedge clk);
    hd_valid = 1'b0;
  endtask

  task automatic check_column(input logic buf_sel, input int unsigned col);
    logic [1:0] expect_bad;
    @(negedge clk);
    rd_en  = 1'b1;
    rd_buf = buf_sel;
    rd_col = ColWidth'(col);
    @(negedge clk);
    rd_en = 1'b0;
    expect_bad = '0;
    if (flipped[buf_sel][col] != FlipNone) expect_bad[flip_half[buf_sel][col]] = 1'b1;
    counts[flipped[buf_sel][col]]++;
    if (rd_uncorrectable !== expect_bad || rd_corrected !== 2'b00) begin
      $error("buffer %0d column %0d, %s: uncorrectable %b corrected %b, expected %b and 00",
             buf_sel, col, flipped[buf_sel][col].name(), rd_uncorrectable, rd_corrected,
             expect_bad);
      errors++;
    end
    for (int unsigned h = 0; h < 2; h++) begin
      if (!expect_bad[h] &&
          rd_data[h*HalfWidth+:HalfWidth] !== written[buf_sel][col][h*HalfWidth+:HalfWidth]) begin
        $error("buffer %0d column %0d half %0d: data differs", buf_sel, col, h);
        errors++;
      end
    end
  endtask

  task automatic run_buffer();
    for (int unsigned trial = 0; trial < Trials; trial++) begin
      logic        buf_sel;
      int unsigned first;
      int unsigned len;
      flip_e       kind;
      buf_sel = 1'($urandom);
      first   = $urandom_range(InfoColsBg1 - 1);
      len     = $urandom_range(InfoColsBg1 - first, 1);
      kind    = flip_e'($urandom_range(2));
      write_run(buf_sel, first, len, first + $urandom_range(len - 1), kind);
      for (int unsigned c = first; c < first + len; c++) check_column(buf_sel, c);
    end
    if (tmr_mismatch !== 1'b0) begin
      $error("write control reports a mismatch without an upset");
      errors++;
    end
    $display("hd_buf: %0d clean, %0d data flips, %0d parity flips read back", counts[FlipNone],
             counts[FlipData], counts[FlipParity]);
    if (counts[FlipData] == 0 || counts[FlipParity] == 0) begin
      $error("hd_buf: a flip kind was not run");
      errors++;
    end
  endtask

  // event register: every event passes one cycle late, a flip gives one parity event
  task automatic run_events();
    mnc_err_t    sent;
    int unsigned flips;
    flips = 0;
    for (int unsigned step = 0; step < 4000; step++) begin
      bit flip;
      @(negedge clk);
      err_in = mnc_err_t'({$urandom, $urandom});
      @(posedge clk);
      sent = err_in;
      #1;
      flip = $urandom_range(3) == 0;
      if (flip) begin
        int unsigned bit_index;
        flips++;
        bit_index = $urandom_range(2 * $bits(mnc_err_t) - 1);
        if (bit_index >= $bits(mnc_err_t)) begin
          event_flip = u_err_reg.u_copy.value_q;
          event_flip[bit_index-$bits(mnc_err_t)] = ~event_flip[bit_index-$bits(mnc_err_t)];
          force u_err_reg.u_copy.value_q = event_flip;
          release u_err_reg.u_copy.value_q;
        end else begin
          event_flip = u_err_reg.u_event.value_q;
          event_flip[bit_index] = ~event_flip[bit_index];
          force u_err_reg.u_event.value_q = event_flip;
          release u_err_reg.u_event.value_q;
        end
      end
      #1;
      if (!flip && err_out !== sent) begin
        $error("event register: %h out, %h in", err_out, sent);
        errors++;
      end
      if (flip && !(err_out.valid && err_out.uncorrectable && err_out.kind == FaultParity &&
                    !err_out.corrected && err_out.more_corrected == '0 &&
                    err_out.more_uncorrectable == '0)) begin
        $error("event register: flip not flagged, %h out", err_out);
        errors++;
      end
    end
    $display("err_reg: 4000 events, %0d flips flagged", flips);
  endtask

  initial begin
    counts[FlipNone]   = 0;
    counts[FlipData]   = 0;
    counts[FlipParity] = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    @(negedge clk);
    if (hd_ready !== 1'b1) begin
      $error("hd_ready low after reset");
      errors++;
    end

    run_buffer();
    run_events();

    if (errors == 0) $display("PASS crc");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
