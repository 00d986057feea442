module tb;
  import mnc_pkg::*;

  localparam int unsigned Widths[3] = '{64, 128, 39};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 200000) begin
      $fatal(1, "watchdog: common block test did not finish");
    end
  end

  // secded at three widths
  for (genvar w = 0; w < 3; w++) begin : g_secded
    localparam int unsigned DataWidth = Widths[w];
    localparam int unsigned CheckWidth = secded_check_width(DataWidth);

    logic [DataWidth-1:0]  data;
    logic [CheckWidth-1:0] check;
    logic [DataWidth-1:0]  bad_data;
    logic [CheckWidth-1:0] bad_check;
    logic [DataWidth-1:0]  fixed;
    logic                  corrected;
    logic                  uncorrectable;

    mnc_secded_enc #(
      .DataWidth(DataWidth)
    ) u_enc (
      .data_i (data),
      .check_o(check)
    );

    mnc_secded_dec #(
      .DataWidth(DataWidth)
    ) u_dec (
      .data_i         (bad_data),
      .check_i        (bad_check),
      .data_o         (fixed),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
    );

    task automatic run();
      int unsigned total;
      int unsigned first;
      int unsigned second;
      total = DataWidth + CheckWidth;
      for (int trial = 0; trial < 300; trial++) begin
        for (int unsigned b = 0; b < DataWidth; b++) begin
          data[b] = 1'($urandom);
        end
        #1;

        // clean word
        bad_data  = data;
        bad_check = check;
        #1;
        if (corrected || uncorrectable || fixed != data) begin
          $error("secded %0d: clean word flagged", DataWidth);
          errors++;
        end

        // one flipped bit
        first = $urandom_range(total - 1);
        bad_data  = data;
        bad_check = check;
        if (first < DataWidth) bad_data[first] = ~bad_data[first];
        else bad_check[first-DataWidth] = ~bad_check[first-DataWidth];
        #1;
        if (!corrected || uncorrectable || fixed != data) begin
          $error("secded %0d: single error at %0d not corrected", DataWidth, first);
          errors++;
        end

        // two flipped bits
        second = $urandom_range(total - 1);
        if (second == first) second = (first + 1) % total;
        if (second < DataWidth) bad_data[second] = ~bad_data[second];
        else bad_check[second-DataWidth] = ~bad_check[second-DataWidth];
        #1;
        if (corrected || !uncorrectable) begin
          $error("secded %0d: double error at %0d and %0d not detected", DataWidth, first, second);
          errors++;
        end
      end
    endtask
  end

  // tmr register
  typedef logic [11:0] tmr_word_t;
  logic      tmr_en;
  tmr_word_t tmr_d;
  tmr_word_t tmr_q;
  logic      tmr_mismatch;
  int unsigned mismatch_seen = 0;

  mnc_tmr_reg #(
    .T         (tmr_word_t),
    .ResetValue(12'h5a5)
  ) u_tmr (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .en_i      (tmr_en),
    .d_i       (tmr_d),
    .q_o       (tmr_q),
    .mismatch_o(tmr_mismatch)
  );

  always @(posedge clk) begin
    if (tmr_mismatch) mismatch_seen++;
  end

  // fifo against a queue
  typedef logic [15:0] fifo_word_t;
  logic       fifo_in_valid;
  logic       fifo_in_ready;
  fifo_word_t fifo_in_data;
  logic       fifo_out_valid;
  logic       fifo_out_ready;
  fifo_word_t fifo_out_data;
  logic [2:0] fifo_count;
  logic       fifo_error;
  logic       flipping = 1'b0;
  fifo_word_t expected[$];

  mnc_fifo #(
    .T    (fifo_word_t),
    .Depth(5)
  ) u_fifo (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .flush_i    (1'b0),
    .in_valid_i (fifo_in_valid),
    .in_ready_o (fifo_in_ready),
    .in_data_i  (fifo_in_data),
    .out_valid_o(fifo_out_valid),
    .out_ready_i(fifo_out_ready),
    .out_data_o (fifo_out_data),
    .count_o    (fifo_count),
    .error_o    (fifo_error)
  );

  always @(posedge clk) begin
    if (rst_n && fifo_error) begin
      if (!flipping) begin
        $error("fifo: error without a flip");
        errors++;
      end
      expected.delete();
    end else if (rst_n && fifo_out_valid && fifo_out_ready) begin
      if (expected.size() == 0 || expected[0] != fifo_out_data) begin
        $error("fifo: unexpected word %h", fifo_out_data);
        errors++;
      end else begin
        void'(expected.pop_front());
      end
    end
    if (rst_n && fifo_in_valid && fifo_in_ready) begin
      expected.push_back(fifo_in_data);
    end
  end

  initial begin
    tmr_en = 1'b0;
    tmr_d = '0;
    fifo_in_valid = 1'b0;
    fifo_in_data = '0;
    fifo_out_ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    g_secded[0].run();
    g_secded[1].run();
    g_secded[2].run();

    // one upset in one copy is masked and repaired
    @(negedge clk);
    if (tmr_q != 12'h5a5) begin
      $error("tmr: reset value %h", tmr_q);
      errors++;
    end
    tmr_en = 1'b1;
    tmr_d = 12'h0f3;
    @(negedge clk);
    tmr_en = 1'b0;
    for (int copy = 0; copy < 3; copy++) begin
      case (copy)
        0: begin force u_tmr.u_copy0.value_q = 12'h0f3 ^ 12'h040; release u_tmr.u_copy0.value_q; end
        1: begin force u_tmr.u_copy1.value_q = 12'h0f3 ^ 12'h800; release u_tmr.u_copy1.value_q; end
        default: begin force u_tmr.u_copy2.value_q = 12'h0f3 ^ 12'h001; release u_tmr.u_copy2.value_q; end
      endcase
      #1;
      if (tmr_q != 12'h0f3) begin
        $error("tmr: upset in copy %0d reached the output", copy);
        errors++;
      end
      @(negedge clk);
      if (tmr_mismatch || tmr_q != 12'h0f3) begin
        $error("tmr: copy %0d not repaired", copy);
        errors++;
      end
    end
    if (mismatch_seen != 3) begin
      $error("tmr: %0d mismatch cycles, expected 3", mismatch_seen);
      errors++;
    end

    // fifo with random valid and ready
    for (int step = 0; step < 4000; step++) begin
      @(negedge clk);
      fifo_in_valid = ($urandom_range(99) < 60);
      fifo_in_data = 16'($urandom);
      fifo_out_ready = ($urandom_range(99) < 50);
    end
    @(negedge clk);
    fifo_in_valid = 1'b0;
    fifo_out_ready = 1'b1;
    repeat (10) @(negedge clk);
    if (expected.size() != 0) begin
      $error("fifo: %0d words lost", expected.size());
      errors++;
    end

    // one flipped bit of the count or of a pointer, at every fill level: the fifo
    // takes and gives nothing in that cycle, reports it and is empty after the edge
    $assertoff(0, u_fifo);
    flipping = 1'b1;
    for (int place = 0; place < 11; place++) begin
      for (int level = 0; level <= 5; level++) begin
        logic [2:0] count_value;
        logic [3:0] ptr_value;
        fifo_in_valid = 1'b1;
        fifo_out_ready = 1'b0;
        // move the pointers around the ring first
        repeat (place % 5) begin
          @(negedge clk);
          fifo_out_ready = 1'b1;
        end
        fifo_out_ready = 1'b0;
        while (fifo_count != 3'(level)) begin
          fifo_in_valid = fifo_count < 3'(level);
          fifo_out_ready = fifo_count > 3'(level);
          fifo_in_data = 16'($urandom);
          @(negedge clk);
        end
        fifo_in_valid = 1'b1;
        fifo_out_ready = 1'b1;
        if (place < 3) begin
          count_value = u_fifo.count_q ^ (3'b1 << place);
          force u_fifo.count_q = count_value;
          release u_fifo.count_q;
        end else if (place < 7) begin
          ptr_value = u_fifo.wr_ptr_q ^ (4'b1 << (place - 3));
          force u_fifo.wr_ptr_q = ptr_value;
          release u_fifo.wr_ptr_q;
        end else begin
          ptr_value = u_fifo.rd_ptr_q ^ (4'b1 << (place - 7));
          force u_fifo.rd_ptr_q = ptr_value;
          release u_fifo.rd_ptr_q;
        end
        #1;
        if (!fifo_error || fifo_in_ready || fifo_out_valid) begin
          $error("fifo: flip %0d at level %0d: error %b ready %b valid %b", place, level,
                 fifo_error, fifo_in_ready, fifo_out_valid);
          errors++;
        end
        @(negedge clk);
        fifo_in_valid = 1'b0;
        if (fifo_error || fifo_count != '0 || fifo_out_valid || !fifo_in_ready) begin
          $error("fifo: flip %0d at level %0d not cleared: count %0d", place, level, fifo_count);
          errors++;
        end
      end
    end
    flipping = 1'b0;
    $asserton(0, u_fifo);

    // and works on after it
    for (int step = 0; step < 1000; step++) begin
      @(negedge clk);
      fifo_in_valid = ($urandom_range(99) < 60);
      fifo_in_data = 16'($urandom);
      fifo_out_ready = ($urandom_range(99) < 50);
    end
    @(negedge clk);
    fifo_in_valid = 1'b0;
    fifo_out_ready = 1'b1;
    repeat (10) @(negedge clk);
    if (expected.size() != 0) begin
      $error("fifo: %0d words lost after the flips", expected.size());
      errors++;
    end

    if (errors == 0) $display("PASS common_blocks");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
