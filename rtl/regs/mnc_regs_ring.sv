module mnc_regs_ring
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  localparam int unsigned IndexWidth = $clog2(Cfg.RingDepth),
  localparam int unsigned PtrWidth = IndexWidth + 1
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         record_valid_i,
  output logic                         record_ready_o,
  input  mnc_record_t                  record_i,
  output logic                         posted_o,
  output logic        [  PtrWidth-1:0] head_o,
  output logic        [  PtrWidth-1:0] tail_o,
  input  logic                         tail_write_i,
  input  logic        [  PtrWidth-1:0] tail_value_i,
  output logic                         tail_ok_o,
  input  logic                         read_setup_i,
  input  logic        [IndexWidth-1:0] read_index_i,
  output mnc_record_t                  read_data_o,
  output logic                         read_corrected_o,
  output logic                         read_uncorrectable_o,
  output logic                         tmr_mismatch_o
);

  localparam int unsigned RecordBits = $bits(mnc_record_t);
  localparam int unsigned CheckBits = secded_check_width(RecordBits);

  typedef struct packed {
    logic [PtrWidth-1:0] head;
    logic [PtrWidth-1:0] tail;
  } pointers_t;

  pointers_t                pointers;
  pointers_t                pointers_next;
  logic                     pointers_en;
  logic                     pointers_mismatch;
  logic      [PtrWidth-1:0] level;
  logic                     full;

  assign level = pointers.head - pointers.tail;
  assign full = level >= PtrWidth'(Cfg.RingDepth);

  assign record_ready_o = !full;
  assign posted_o = record_valid_i && record_ready_o;
  assign tail_ok_o = PtrWidth'(tail_value_i - pointers.tail) <= level;

  always_comb begin
    pointers_next = pointers;
    if (posted_o) begin
      pointers_next.head = pointers.head + 1'b1;
    end
    if (tail_write_i) begin
      pointers_next.tail = tail_value_i;
    end
  end

  assign pointers_en = posted_o || tail_write_i;

  mnc_tmr_reg #(
    .T(pointers_t)
  ) u_pointers (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (pointers_en),
    .d_i       (pointers_next),
    .q_o       (pointers),
    .mismatch_o(pointers_mismatch)
  );

  assign head_o = pointers.head;
  assign tail_o = pointers.tail;

  // record RAM
  logic [           CheckBits-1:0] record_check;
  logic [RecordBits+CheckBits-1:0] read_word;
  logic [          RecordBits-1:0] read_record;
  logic                            read_collides;
  logic                            forward;
  logic                            forward_mismatch;
  logic [RecordBits+CheckBits-1:0] forward_word_q;
  logic [RecordBits+CheckBits-1:0] decode_word;

  mnc_secded_enc #(
    .DataWidth(RecordBits)
  ) u_enc (
    .data_i (record_i),
    .check_o(record_check)
  );

  // The post does not wait for the bus, so a read of the slot being written takes the new
  // record instead. This keeps the request on the bus off record_ready_o.
  assign read_collides = read_setup_i && posted_o
                      && read_index_i == pointers.head[IndexWidth-1:0];

  mnc_ram_1r1w #(
    .Width(RecordBits + CheckBits),
    .Depth(Cfg.RingDepth)
  ) u_ram (
    .clk_i    (clk_i),
    .wr_en_i  (posted_o),
    .wr_addr_i(pointers.head[IndexWidth-1:0]),
    .wr_data_i({record_check, record_i}),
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

  // the forwarded record keeps its check bits and passes the same decoder as a RAM word
  always_ff @(posedge clk_i) begin
    if (read_collides) begin
      forward_word_q <= {record_check, record_i};
    end
  end

  assign decode_word    = forward ? forward_word_q : read_word;
  assign tmr_mismatch_o = pointers_mismatch || forward_mismatch;

  mnc_secded_dec #(
    .DataWidth(RecordBits)
  ) u_dec (
    .data_i         (decode_word[RecordBits-1:0]),
    .check_i        (decode_word[RecordBits+:CheckBits]),
    .data_o         (read_record),
    .corrected_o    (read_corrected_o),
    .uncorrectable_o(read_uncorrectable_o)
  );

  assign read_data_o = mnc_record_t'(read_record);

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

  a_level_range: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    level <= PtrWidth'(Cfg.RingDepth));
  a_no_post_when_full: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    full |-> !posted_o);
  a_tail_checked: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    tail_write_i |-> tail_ok_o);
  a_forward_on_collision: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    read_collides |=> forward);
  a_record_stable: assert property (@(posedge clk_i) disable iff (!checks_on_q)
    record_valid_i && !record_ready_o |=> record_valid_i && $stable(record_i));

  initial begin
    assert (Cfg.RingDepth == (1 << IndexWidth))
    else $fatal(1, "ring depth must be a power of two");
  end
`endif
  // verilog_format: on

endmodule
