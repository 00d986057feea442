// proof geometry
// the read proof sets smaller sizes here, because a package constant cannot be a
// module parameter
`ifndef MNC_DMA_BURST_BEATS
`define MNC_DMA_BURST_BEATS 16
`endif
`ifndef MNC_DMA_RD_SLOTS
`define MNC_DMA_RD_SLOTS 8
`endif
`ifndef MNC_DMA_RD_QUEUE_DEPTH
`define MNC_DMA_RD_QUEUE_DEPTH 16
`endif

package mnc_dma_pkg;

  import mnc_pkg::*;

  // burst geometry
  localparam int unsigned Lanes = AxiDataWidth / 8;
  localparam int unsigned LaneWidth = $clog2(Lanes);
  localparam int unsigned BurstBeats = `MNC_DMA_BURST_BEATS;
  localparam int unsigned BeatWidth = $clog2(BurstBeats);
  localparam int unsigned BeatCountWidth = BeatWidth + 1;
  localparam int unsigned BeatAddrWidth = AddrWidthMax - LaneWidth;
  localparam int unsigned StreamBeatWidth = LenWidth - LaneWidth + 1;
  localparam logic [2:0] AxiSizeBeat = 3'(LaneWidth);
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheNone = 4'b0000;

  // read engine
  localparam int unsigned RdSlots = `MNC_DMA_RD_SLOTS;
  localparam int unsigned RdSlotWidth = $clog2(RdSlots);
  localparam int unsigned RdQueueDepth = `MNC_DMA_RD_QUEUE_DEPTH;
  localparam int unsigned RdQueuePtrWidth = $clog2(RdQueueDepth) + 1;
  localparam int unsigned RdOutDepth = 4;
  localparam int unsigned RdStreamCount = 6;
  localparam int unsigned ParityRetries = 3;

  // write engine
  localparam int unsigned WrSlots = 6;
  localparam int unsigned WrSlotWidth = $clog2(WrSlots);
  localparam int unsigned WrOutstanding = 4;
  localparam int unsigned WrReqDepth = 4;
  localparam int unsigned WrReqPtrWidth = $clog2(WrReqDepth) + 1;
  localparam int unsigned WrOutDepth = 4;
  localparam int unsigned WrCheckWidth = secded_check_width(AxiDataWidth);

  typedef logic [BeatAddrWidth-1:0] mnc_dma_beat_addr_t;
  typedef logic [StreamBeatWidth-1:0] mnc_dma_stream_beats_t;

  // burst of a read stream, or a marker that closes a stream cut short
  typedef struct packed {
    logic                 marker;
    mnc_dma_beat_addr_t   beat_addr;
    logic [BeatWidth-1:0] last_beat;
    logic                 first;
    logic                 last;
    logic [LaneWidth-1:0] offset;
    logic                 flush;
    logic                 job;
  } mnc_dma_rd_burst_t;

  // delivery order entry
  typedef struct packed {
    logic                   marker;
    logic [RdSlotWidth-1:0] slot;
    logic                   first;
    logic                   last;
    logic [LaneWidth-1:0]   offset;
    logic                   flush;
    logic                   job;
  } mnc_dma_rd_entry_t;

  // flags of a stream beat, held three times in the output queues
  typedef struct packed {
    logic last;
    logic err;
    logic job;
  } mnc_dma_flags_t;

  // check bits over the data and its byte parity, in the realign residue and the output queues
  localparam int unsigned RdOutCheckWidth = secded_check_width(AxiDataWidth + Lanes);

  typedef struct packed {
    mnc_dma_rdata_t             rdata;
    logic                       job;
    logic [Lanes-1:0]           par;
    logic [RdOutCheckWidth-1:0] check;
    mnc_dma_flags_t [1:0]       copy;
  } mnc_dma_rd_out_t;

  function automatic mnc_dma_flags_t vote_flags(mnc_dma_flags_t a, mnc_dma_flags_t b,
                                                mnc_dma_flags_t c);
    return (a & b) | (a & c) | (b & c);
  endfunction

  function automatic logic [Lanes-1:0] lane_parity(logic [AxiDataWidth-1:0] data);
    logic [Lanes-1:0] par;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      par[lane] = ^data[lane*8+:8];
    end
    return par;
  endfunction

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } mnc_dma_wbeat_t;

endpackage
