module mnc_regs_queue_check
  import mnc_pkg::*;
#(
  parameter mnc_cfg_t Cfg = MncCfgDefault,
  parameter bit DataChecks = 1'b1,
  localparam int unsigned LevelWidth = $clog2(Cfg.QueueDepth + 1)
) (
  input logic                                             clk_i,
  input logic                                             rst_ni,
  input logic                                             push_i,
  input logic            [QueueWidth-1:0]                 push_queue_i,
  input mnc_desc_t                                        push_desc_i,
  input logic            [ NumQueues-1:0]                 full_o,
  input logic            [ NumQueues-1:0][LevelWidth-1:0] level_o,
  input logic            [ NumQueues-1:0][  SeqWidth-1:0] next_seq_o,
  input logic                                             pending_o,
  input logic                                             desc_req_i,
  input logic                                             desc_valid_o,
  input mnc_desc_entry_t                                  desc_o,
  input logic                                             corrected_o,
  input logic                                             uncorrectable_o
);

  typedef logic [NumQueues-1:0][SeqWidth-1:0] counters_t;

  // reference counts of pushes and reads per queue
  counters_t            pushed_q;
  counters_t            taken_q;
  counters_t            level;
  logic [NumQueues-1:0] nonempty;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      level[q]    = pushed_q[q] - taken_q[q];
      nonempty[q] = level[q] != '0;
    end
  end

  // a request reads the head of the highest priority queue that holds an entry at the start of
  // its cycle, and the entry is answered two cycles later
  logic                  read;
  logic                  reading_q;
  logic                  presenting_q;
  logic [QueueWidth-1:0] expected_queue_q;
  logic [  SeqWidth-1:0] expected_seq_q;
  logic [QueueWidth-1:0] first_nonempty;

  always_comb begin
    first_nonempty = '0;
    for (int q = NumQueues - 1; q >= 0; q--) begin
      if (nonempty[q]) begin
        first_nonempty = QueueWidth'(q);
      end
    end
  end

  assign read = desc_req_i && |nonempty;

  // the slot just read stays taken for the cycle of its second read
  logic [NumQueues-1:0] full_expected;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      full_expected[q] = level[q] == SeqWidth'(Cfg.QueueDepth)
                      || (reading_q && expected_queue_q == QueueWidth'(q)
                          && level[q] == SeqWidth'(Cfg.QueueDepth - 1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q         <= '0;
      taken_q          <= '0;
      reading_q        <= 1'b0;
      presenting_q     <= 1'b0;
      expected_queue_q <= '0;
      expected_seq_q   <= '0;
    end else begin
      if (push_i) begin
        pushed_q[push_queue_i] <= pushed_q[push_queue_i] + 1'b1;
      end
      reading_q    <= read;
      presenting_q <= reading_q;
      if (read) begin
        taken_q[first_nonempty] <= taken_q[first_nonempty] + 1'b1;
        expected_queue_q        <= first_nonempty;
        expected_seq_q          <= taken_q[first_nonempty];
      end
    end
  end

  // the tracked entry is an arbitrary push, chosen freely in a proof and at random in simulation
  logic pick;

`ifdef FORMAL
  (* anyseq *) logic pick_free;
  assign pick = pick_free;
`else
  logic pick_q;

  always_ff @(posedge clk_i) begin
    pick_q <= ($urandom_range(3) == 0);
  end

  assign pick = pick_q;
`endif

  logic                       tracking_q;
  logic      [QueueWidth-1:0] tracked_queue_q;
  logic      [  SeqWidth-1:0] tracked_seq_q;
  mnc_desc_t                  tracked_desc_q;
  logic                       tracked_read_q;
  logic                       track_start;
  logic                       track_read;
  logic                       track_out;
  logic      [  SeqWidth-1:0] tracked_ahead;

  assign track_start   = pick && push_i && !tracking_q;
  assign track_read    = tracking_q && !tracked_read_q && read && first_nonempty == tracked_queue_q
                      && taken_q[tracked_queue_q] == tracked_seq_q;
  assign track_out     = tracking_q && desc_valid_o && desc_o.queue == tracked_queue_q
                      && desc_o.seq == tracked_seq_q;
  assign tracked_ahead = tracked_seq_q - taken_q[tracked_queue_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q      <= 1'b0;
      tracked_read_q  <= 1'b0;
      tracked_queue_q <= '0;
      tracked_seq_q   <= '0;
    end else if (track_start) begin
      tracking_q      <= 1'b1;
      tracked_read_q  <= 1'b0;
      tracked_queue_q <= push_queue_i;
      tracked_seq_q   <= pushed_q[push_queue_i];
    end else if (track_out) begin
      tracking_q     <= 1'b0;
      tracked_read_q <= 1'b0;
    end else if (track_read) begin
      tracked_read_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_start) begin
      tracked_desc_q <= push_desc_i;
    end
  end

  // verilog_format: off
`ifdef FORMAL
  a_level_0: assert property (@(posedge clk_i) !rst_ni || level_o[0] == LevelWidth'(level[0]));
  a_level_1: assert property (@(posedge clk_i) !rst_ni || level_o[1] == LevelWidth'(level[1]));
  a_level_2: assert property (@(posedge clk_i) !rst_ni || level_o[2] == LevelWidth'(level[2]));
  a_level_3: assert property (@(posedge clk_i) !rst_ni || level_o[3] == LevelWidth'(level[3]));
  a_level_range: assert property (@(posedge clk_i) !rst_ni
    || (level[0] <= SeqWidth'(Cfg.QueueDepth) && level[1] <= SeqWidth'(Cfg.QueueDepth)
        && level[2] <= SeqWidth'(Cfg.QueueDepth) && level[3] <= SeqWidth'(Cfg.QueueDepth)));
  a_full_0: assert property (@(posedge clk_i) !rst_ni || full_o[0] == full_expected[0]);
  a_full_1: assert property (@(posedge clk_i) !rst_ni || full_o[1] == full_expected[1]);
  a_full_2: assert property (@(posedge clk_i) !rst_ni || full_o[2] == full_expected[2]);
  a_full_3: assert property (@(posedge clk_i) !rst_ni || full_o[3] == full_expected[3]);
  a_next_seq: assert property (@(posedge clk_i) !rst_ni || next_seq_o == pushed_q);
  a_pending: assert property (@(posedge clk_i) !rst_ni || pending_o == (|nonempty));
  a_answered_in_time: assert property (@(posedge clk_i) !rst_ni || desc_valid_o == presenting_q);
  a_strict_priority: assert property (@(posedge clk_i) !rst_ni || !desc_valid_o
    || desc_o.queue == expected_queue_q);
  a_queue_order: assert property (@(posedge clk_i) !rst_ni || !desc_valid_o
    || desc_o.seq == expected_seq_q);
  a_tracked_inside: assert property (@(posedge clk_i) !rst_ni || !tracking_q || tracked_read_q
    || tracked_ahead < level[tracked_queue_q]);

  // the control proof leaves out the checks that need the contents of the queue RAM
  if (DataChecks) begin : g_data
    a_tracked_intact: assert property (@(posedge clk_i) !rst_ni || !track_out
      || (desc_o.desc == tracked_desc_q && !desc_o.lost));
    a_no_correction: assert property (@(posedge clk_i) !rst_ni || !(corrected_o || uncorrectable_o));
  end

  c_tracked_behind: cover property (@(posedge clk_i) rst_ni && track_out && tracked_queue_q == 2'd3
    && level[0] != '0);
  c_all_full: cover property (@(posedge clk_i) rst_ni && (&full_o));
`else
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    a_level: assert property (@(posedge clk_i) disable iff (!rst_ni)
      level_o[q] == LevelWidth'(level[q]));
    a_level_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
      level[q] <= SeqWidth'(Cfg.QueueDepth));
    a_full: assert property (@(posedge clk_i) disable iff (!rst_ni)
      full_o[q] == full_expected[q]);
  end
  a_next_seq: assert property (@(posedge clk_i) disable iff (!rst_ni)
    next_seq_o == pushed_q);
  a_pending: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_o == (|nonempty));
  a_answered_in_time: assert property (@(posedge clk_i) disable iff (!rst_ni)
    read |-> ##2 desc_valid_o);
  a_answer_only_read: assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_valid_o == presenting_q);
  a_strict_priority: assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_valid_o |-> desc_o.queue == expected_queue_q);
  a_queue_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_valid_o |-> desc_o.seq == expected_seq_q);
  a_tracked_inside: assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracking_q && !tracked_read_q |-> tracked_ahead < level[tracked_queue_q]);
  a_tracked_intact: assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_out && !desc_o.lost |-> desc_o.desc == tracked_desc_q);
  a_tracked_once: assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_out |=> !tracking_q);

  c_tracked_behind: cover property (@(posedge clk_i) disable iff (!rst_ni)
    track_out && tracked_queue_q != '0 && level[0] != '0);
`endif
  // verilog_format: on

endmodule
