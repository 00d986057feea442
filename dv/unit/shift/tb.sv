module tb;
  import mnc_pkg::*;

  localparam int unsigned ZMax = 384;
  localparam int unsigned Half = ZMax / 2;
  localparam int unsigned WideWidth = 8;
  localparam int unsigned VectorsPerCase = 24;
  localparam longint unsigned WatchdogCycles = 200000;
  localparam int unsigned OddFactors[8] = '{2, 3, 5, 7, 9, 11, 13, 15};

  typedef logic [ZMax*WideWidth-1:0] wide_t;
  typedef logic [ZMax-1:0] narrow_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned sent = 0;
  int unsigned checked = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: shifter test did not finish");
    end
  end

  // stimulus shared by both widths
  logic                       valid;
  logic [ZcWidth-1:0]         zc;
  logic                       split;
  logic [1:0][ShiftWidth-1:0] shift;
  wide_t                      wide_in;
  narrow_t                    narrow_in;
  logic                       wide_valid_out;
  logic                       narrow_valid_out;
  wide_t                      wide_out;
  narrow_t                    narrow_out;

  // The wide copy checks its control rank, so a wrong check bit shows as a valid mismatch.
  mnc_shift #(
    .ZMax        (ZMax),
    .ElemWidth   (WideWidth),
    .CheckControl(1'b1)
  ) u_wide (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .valid_i(valid),
    .data_i (wide_in),
    .zc_i   (zc),
    .split_i(split),
    .shift_i(shift),
    .valid_o(wide_valid_out),
    .data_o (wide_out)
  );

  mnc_shift #(
    .ZMax     (ZMax),
    .ElemWidth(1)
  ) u_narrow (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .valid_i(valid),
    .data_i (narrow_in),
    .zc_i   (zc),
    .split_i(split),
    .shift_i(shift),
    .valid_o(narrow_valid_out),
    .data_o (narrow_out)
  );

  // reference rotation
  function automatic int unsigned source_index(int unsigned j, int unsigned lift, logic split_mode,
                                               logic [1:0][ShiftWidth-1:0] amount);
    int unsigned base;
    int unsigned local_index;
    int unsigned half;
    half        = (split_mode && j >= Half) ? 1 : 0;
    base        = half * Half;
    local_index = j - base;
    if (!split_mode) begin
      base        = 0;
      local_index = j;
    end
    if (local_index >= lift) begin
      return ZMax;
    end
    return base + (local_index + int'(amount[half])) % lift;
  endfunction

  wide_t   wide_expected[$];
  narrow_t narrow_expected[$];

  task automatic send(int unsigned lift, logic split_mode, logic [1:0][ShiftWidth-1:0] amount);
    wide_t   wide_model;
    narrow_t narrow_model;
    int unsigned source;
    for (int unsigned w = 0; w < ZMax * WideWidth / 32; w++) begin
      wide_in[w*32+:32] = $urandom;
    end
    for (int unsigned w = 0; w < ZMax / 32; w++) begin
      narrow_in[w*32+:32] = $urandom;
    end
    for (int unsigned j = 0; j < ZMax; j++) begin
      source = source_index(j, lift, split_mode, amount);
      wide_model[j*WideWidth+:WideWidth] =
          (source < ZMax) ? wide_in[source*WideWidth+:WideWidth] : '0;
      narrow_model[j] = (source < ZMax) ? narrow_in[source] : 1'b0;
    end
    zc    = ZcWidth'(lift);
    split = split_mode;
    shift = amount;
    valid = 1'b1;
    wide_expected.push_back(wide_model);
    narrow_expected.push_back(narrow_model);
    sent++;
    @(posedge clk);
    #1;
    valid = 1'b0;
    zc    = 'x;
    shift = 'x;
    split = 'x;
    repeat ($urandom_range(0, 3) == 0 ? $urandom_range(1, 3) : 0) @(posedge clk);
    #1;
  endtask

  // checker
  always @(posedge clk) begin
    if (rst_n) begin
      if (wide_valid_out !== narrow_valid_out) begin
        $error("valid mismatch between widths");
        errors++;
      end
      if (wide_valid_out) begin
        if (wide_expected.size() == 0) begin
          $error("output without input");
          errors++;
        end else begin
          wide_t   wide_model;
          narrow_t narrow_model;
          wide_model   = wide_expected.pop_front();
          narrow_model = narrow_expected.pop_front();
          if (wide_out !== wide_model) begin
            $error("wide output mismatch at vector %0d", checked);
            errors++;
          end
          if (narrow_out !== narrow_model) begin
            $error("one-bit output mismatch at vector %0d", checked);
            errors++;
          end
          checked++;
        end
      end
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) wide_valid_out == $past(
      valid, ShiftLatency
  ));

  // lifting sizes a * 2^j
  int unsigned lifts[$];

  initial begin
    for (int unsigned a = 0; a < 8; a++) begin
      for (int unsigned lift = OddFactors[a]; lift <= ZMax; lift *= 2) begin
        lifts.push_back(lift);
      end
    end
    if (lifts.size() != 51) begin
      $fatal(1, "expected 51 lifting sizes, found %0d", lifts.size());
    end

    valid = 1'b0;
    split = 1'b0;
    zc    = ZcWidth'(2);
    shift = '0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;

    foreach (lifts[i]) begin
      for (int mode = 0; mode < 2; mode++) begin
        if (mode == 1 && lifts[i] > Half) begin
          continue;
        end
        for (int unsigned v = 0; v < VectorsPerCase; v++) begin
          logic [1:0][ShiftWidth-1:0] amount;
          for (int h = 0; h < 2; h++) begin
            case (v)
              0: amount[h] = '0;
              1: amount[h] = ShiftWidth'(lifts[i] - 1);
              default: amount[h] = ShiftWidth'($urandom_range(0, lifts[i] - 1));
            endcase
          end
          if (v == 2) begin
            amount[1] = '0;
            amount[0] = ShiftWidth'(lifts[i] - 1);
          end
          send(lifts[i], logic'(mode), amount);
        end
      end
    end

    repeat (ShiftLatency + 2) @(posedge clk);
    #1;

    // reset with vectors in flight, then a vector in the first cycle after it
    for (int unsigned v = 0; v < 2; v++) begin
      send(lifts[lifts.size()-1], 1'b0, {ShiftWidth'(v), ShiftWidth'(v + 5)});
    end
    rst_n = 1'b0;
    sent -= wide_expected.size();
    wide_expected.delete();
    narrow_expected.delete();
    repeat (3) @(posedge clk);
    #1;
    if (wide_valid_out || narrow_valid_out) begin
      $error("valid output during reset");
      errors++;
    end
    rst_n = 1'b1;
    send(lifts[10], 1'b1, {ShiftWidth'(1), ShiftWidth'(2)});

    repeat (ShiftLatency + 2) @(posedge clk);
    if (checked != sent || wide_expected.size() != 0) begin
      $error("sent %0d vectors, checked %0d", sent, checked);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("checked %0d vectors over %0d lifting sizes", checked, lifts.size());
    $display("PASS shift");
    $finish;
  end

endmodule
