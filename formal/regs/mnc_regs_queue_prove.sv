module mnc_regs_queue_prove
  import mnc_pkg::*;
#(
  parameter int unsigned Depth = 2,
  parameter int unsigned FreeBits = $bits(mnc_desc_t),
  parameter bit DataChecks = 1'b1,
  parameter bit Helpers = 1'b0
) (
  input logic                                             clk_i,
  input logic                                             rst_ni,
  input logic                                             push_i,
  input logic      [        QueueWidth-1:0]               push_queue_i,
  input mnc_desc_t                                        push_desc_i,
  input logic                                             desc_req_i,
  // tied to internal state by the script of the induction proof
  input logic      [NumQueues*SeqWidth+SeqWidth+3:0]      pop_state_i,
  input logic      [         NumQueues-1:0][SeqWidth-1:0] taken_i,
  input logic                                             reading_i,
  input logic                                             presenting_i,
  input logic      [        QueueWidth-1:0]               expected_queue_i,
  input logic      [          SeqWidth-1:0]               expected_seq_i
);

  localparam mnc_cfg_t Cfg = '{
    ZMax: MncCfgDefault.ZMax,
    HasEncoder: MncCfgDefault.HasEncoder,
    AddrWidth: MncCfgDefault.AddrWidth,
    AxiIdWidth: MncCfgDefault.AxiIdWidth,
    LlrWidth: MncCfgDefault.LlrWidth,
    ChWidth: MncCfgDefault.ChWidth,
    PWidth: MncCfgDefault.PWidth,
    MsgMagWidth: MncCfgDefault.MsgMagWidth,
    FracBits: MncCfgDefault.FracBits,
    MsgOffset: MncCfgDefault.MsgOffset,
    QueueDepth: Depth,
    RingDepth: MncCfgDefault.RingDepth,
    FaultLogDepth: MncCfgDefault.FaultLogDepth,
    QFifoDepth: MncCfgDefault.QFifoDepth,
    SchedWords: MncCfgDefault.SchedWords
  };
  localparam int unsigned LevelWidth = $clog2(Depth + 1);
  localparam mnc_desc_t FreeMask = mnc_desc_t'((1 << FreeBits) - 1);

  // descriptor bits above FreeBits are held at zero to keep the proof small
  mnc_desc_t push_desc;

  assign push_desc = push_desc_i & FreeMask;

  logic            [NumQueues-1:0]                 full;
  logic            [NumQueues-1:0][LevelWidth-1:0] level;
  logic            [NumQueues-1:0][  SeqWidth-1:0] next_seq;
  logic                                            pending;
  logic                                            desc_valid;
  mnc_desc_entry_t                                 desc;
  logic                                            corrected;
  logic                                            uncorrectable;
  logic                                            tmr_mismatch;

  // start in reset
  logic                                            initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  always_comb begin
    if (initial_q) begin
      assume (!rst_ni);
    end
  end

  // the register file pushes only into a queue with room, and job control requests again only
  // after the answer
  logic req_busy_q;
  logic req_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_busy_q <= 1'b0;
      req_wait_q <= 1'b0;
    end else begin
      req_busy_q <= desc_req_i;
      req_wait_q <= req_busy_q;
    end
  end

  always_comb begin
    if (rst_ni && push_i) begin
      assume (!full[push_queue_i]);
    end
    if (rst_ni && desc_req_i) begin
      assume (!req_busy_q && !req_wait_q);
    end
  end

  mnc_regs_queue #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .push_i         (push_i),
    .push_queue_i   (push_queue_i),
    .push_desc_i    (push_desc),
    .full_o         (full),
    .level_o        (level),
    .next_seq_o     (next_seq),
    .pending_o      (pending),
    .desc_req_i     (desc_req_i),
    .desc_valid_o   (desc_valid),
    .desc_o         (desc),
    .corrected_o    (corrected),
    .uncorrectable_o(uncorrectable),
    .tmr_mismatch_o (tmr_mismatch)
  );

  mnc_regs_queue_check #(
    .Cfg       (Cfg),
    .DataChecks(DataChecks)
  ) u_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .push_i         (push_i),
    .push_queue_i   (push_queue_i),
    .push_desc_i    (push_desc),
    .full_o         (full),
    .level_o        (level),
    .next_seq_o     (next_seq),
    .pending_o      (pending),
    .desc_req_i     (desc_req_i),
    .desc_valid_o   (desc_valid),
    .desc_o         (desc),
    .corrected_o    (corrected),
    .uncorrectable_o(uncorrectable)
  );

  // helper invariants for induction, which tie the unit's state to the reference
  logic [ NumQueues-1:0][SeqWidth-1:0] pop_count;
  logic                                read_pending;
  logic                                out_valid;
  logic [QueueWidth-1:0]               queue_index;
  logic [  SeqWidth-1:0]               seq;

  assign pop_count    = pop_state_i[NumQueues*SeqWidth+SeqWidth+3:SeqWidth+4];
  assign read_pending = pop_state_i[SeqWidth+3];
  assign out_valid    = pop_state_i[SeqWidth+2];
  assign queue_index  = pop_state_i[SeqWidth+1:SeqWidth];
  assign seq          = pop_state_i[SeqWidth-1:0];

  // verilog_format: off
  if (Helpers) begin : g_helpers
    h_pop_count: assert property (@(posedge clk_i) !rst_ni || pop_count == taken_i);
    h_read_pending: assert property (@(posedge clk_i) !rst_ni || read_pending == reading_i);
    h_out_valid: assert property (@(posedge clk_i) !rst_ni || out_valid == presenting_i);
    h_request_spaced: assert property (@(posedge clk_i) !rst_ni || !(read_pending && out_valid));
    h_queue_index: assert property (@(posedge clk_i) !rst_ni || !(read_pending || out_valid)
      || (queue_index == expected_queue_i && seq == expected_seq_i));
  end

  // without upsets the copies agree
  a_copies_agree: assert property (@(posedge clk_i) !rst_ni || !tmr_mismatch);
  // verilog_format: on

endmodule
