module mnc_regs_log
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  localparam int unsigned IndexWidth = $clog2(Cfg.FaultLogDepth),
  localparam int unsigned CountWidth = 16
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            write_i,
  input  mnc_log_entry_t                  entry_i,
  input  logic                            clear_i,
  output logic           [CountWidth-1:0] count_o,
  output logic           [IndexWidth-1:0] next_o,
  input  logic                            read_setup_i,
  input  logic           [IndexWidth-1:0] read_index_i,
  output mnc_log_entry_t                  read_data_o,
  output logic                            read_corrected_o,
  output logic                            read_uncorrectable_o,
  output logic                            tmr_mismatch_o
);

  localparam int unsigned EntryBits = $bits(mnc_log_entry_t);
  localparam int unsigned CheckBits = secded_check_width(EntryBits);

  typedef struct packed {
    logic [CountWidth-1:0] count;
    logic [IndexWidth-1:0] next;
  } pointers_t;

  pointers_t                  pointers;
  pointers_t                  pointers_next;
  logic                       pointers_mismatch;
  logic      [IndexWidth-1:0] write_index;

  assign write_index = clear_i ? '0 : pointers.next;

  always_comb begin
    pointers_next = pointers;
    if (clear_i) begin
      pointers_next = '0;
    end
    if (write_i) begin
      pointers_next.next = write_index + 1'b1;
      if (clear_i) begin
        pointers_next.count = CountWidth'(1);
      end else if (pointers.count != '1) begin
        pointers_next.count = pointers.count + 1'b1;
      end
    end
  end

  mnc_tmr_reg #(
    .T(pointers_t)
  ) u_pointers (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (write_i || clear_i),
    .d_i       (pointers_next),
    .q_o       (pointers),
    .mismatch_o(pointers_mismatch)
  );

  assign count_o = pointers.count;
  assign next_o  = pointers.next;

  // log RAM
  logic           [          CheckBits-1:0] entry_check;
  logic           [EntryBits+CheckBits-1:0] read_word;
  logic           [          EntryBits-1:0] read_entry;
  logic                                     read_collides;
  logic                                     forward;
  logic                                     forward_mismatch;
  logic           [EntryBits+CheckBits-1:0] forward_word_q;
  logic           [EntryBits+CheckBits-1:0] decode_word;
  logic                                     read_corrected;
  logic                                     read_uncorrectable;

  mnc_secded_enc #(
    .DataWidth(EntryBits)
  ) u_enc (
    .data_i (entry_i),
    .check_o(entry_check)
  );

  // the write cannot wait, so a read of the same entry takes the new entry instead
  assign read_collides = read_setup_i && write_i && read_index_i == write_index;

  mnc_ram_1r1w #(
    .Width(EntryBits + CheckBits),
    .Depth(Cfg.FaultLogDepth)
  ) u_ram (
    .clk_i    (clk_i),
    .wr_en_i  (write_i),
    .wr_addr_i(write_index),
    .wr_data_i({entry_check, entry_i}),
    .wr_mask_i(1'b1),
    .rd_en_i  (read_setup_i && !read_collides),
    .rd_addr_i(read_index_i),
    .rd_data_o(read_word)
  );

  mnc_tmr_reg #(
    .T(logic)
  ) u_forward (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (read_setup_i),
    .d_i       (read_collides),
    .q_o       (forward),
    .mismatch_o(forward_mismatch)
  );

  // the forwarded entry keeps its check bits and passes the same decoder as a RAM word
  always_ff @(posedge clk_i) begin
    if (read_collides) begin
      forward_word_q <= {entry_check, entry_i};
    end
  end

  assign decode_word    = forward ? forward_word_q : read_word;
  assign tmr_mismatch_o = pointers_mismatch || forward_mismatch;

  mnc_secded_dec #(
    .DataWidth(EntryBits)
  ) u_dec (
    .data_i         (decode_word[EntryBits-1:0]),
    .check_i        (decode_word[EntryBits+:CheckBits]),
    .data_o         (read_entry),
    .corrected_o    (read_corrected),
    .uncorrectable_o(read_uncorrectable)
  );

  assign read_data_o          = mnc_log_entry_t'(read_entry);
  assign read_corrected_o     = read_corrected;
  assign read_uncorrectable_o = read_uncorrectable;

  // verilog_format: off
`ifndef SYNTHESIS
  // checks start a cycle after reset, which keeps the reset pin purely asynchronous
  logic checks_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  a_count_moves: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    write_i && !clear_i && pointers.count != '1 |=> pointers.count == $past(pointers.count) + 1'b1);
  a_forward_on_collision: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    read_collides |=> forward);

  initial begin
    assert (Cfg.FaultLogDepth == (1 << IndexWidth))
    else $fatal(1, "log depth must be a power of two");
  end
`endif
  // verilog_format: on

endmodule
