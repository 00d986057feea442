package mnc_pkg;

  // configuration
  typedef struct packed {
    int unsigned ZMax;
    bit          HasEncoder;
    int unsigned AddrWidth;
    int unsigned AxiIdWidth;
    int unsigned LlrWidth;
    int unsigned ChWidth;
    int unsigned PWidth;
    int unsigned MsgMagWidth;
    int unsigned FracBits;
    int unsigned MsgOffset;
    int unsigned QueueDepth;
    int unsigned RingDepth;
    int unsigned FaultLogDepth;
    int unsigned QFifoDepth;
    int unsigned SchedWords;
  } mnc_cfg_t;

  localparam mnc_cfg_t MncCfgDefault = '{
    ZMax:          384,
    HasEncoder:    1'b0,
    AddrWidth:     40,
    AxiIdWidth:    4,
    LlrWidth:      6,
    ChWidth:       8,
    PWidth:        9,
    MsgMagWidth:   6,
    FracBits:      1,
    MsgOffset:     2,
    QueueDepth:    16,
    RingDepth:     16,
    FaultLogDepth: 16,
    QFifoDepth:    32,
    SchedWords:    512
  };

  localparam mnc_cfg_t MncCfgCodec = '{
    ZMax:          384,
    HasEncoder:    1'b1,
    AddrWidth:     40,
    AxiIdWidth:    4,
    LlrWidth:      6,
    ChWidth:       8,
    PWidth:        9,
    MsgMagWidth:   6,
    FracBits:      1,
    MsgOffset:     2,
    QueueDepth:    16,
    RingDepth:     16,
    FaultLogDepth: 16,
    QFifoDepth:    32,
    SchedWords:    512
  };

  // decode-only build with 96 lanes, the size the layout flow runs
  localparam mnc_cfg_t MncCfgZMax96 = '{
    ZMax:          96,
    HasEncoder:    1'b0,
    AddrWidth:     40,
    AxiIdWidth:    4,
    LlrWidth:      6,
    ChWidth:       8,
    PWidth:        9,
    MsgMagWidth:   6,
    FracBits:      1,
    MsgOffset:     2,
    QueueDepth:    16,
    RingDepth:     16,
    FaultLogDepth: 16,
    QFifoDepth:    32,
    SchedWords:    512
  };

  // codec build with 96 lanes, whose encode units the layout flow runs
  function automatic mnc_cfg_t mnc_cfg_lanes(mnc_cfg_t cfg, int unsigned lanes);
    mnc_cfg_t resized;
    resized      = cfg;
    resized.ZMax = lanes;
    return resized;
  endfunction

  localparam mnc_cfg_t MncCfgCodec96 = mnc_cfg_lanes(MncCfgCodec, 96);

  // base graph geometry
  localparam int unsigned NumColsMax    = 68;
  localparam int unsigned NumLayersMax  = 46;
  localparam int unsigned InfoColsBg1   = 22;
  localparam int unsigned InfoColsBg2   = 10;
  localparam int unsigned ColsBg1       = 68;
  localparam int unsigned ColsBg2       = 52;
  localparam int unsigned LayersBg1     = 46;
  localparam int unsigned LayersBg2     = 42;
  localparam int unsigned EdgesBg1      = 316;
  localparam int unsigned EdgesBg2      = 197;
  localparam int unsigned NumLiftSets   = 8;
  localparam int unsigned NoExtCol      = 127;

  // field widths
  localparam int unsigned AddrWidthMax  = 40;
  localparam int unsigned AxiDataWidth  = 128;
  localparam int unsigned AxiStrbWidth  = AxiDataWidth / 8;
  localparam int unsigned ColWidth      = 7;
  localparam int unsigned LayerWidth    = 6;
  localparam int unsigned ZcWidth       = 9;
  localparam int unsigned ShiftWidth    = 9;
  localparam int unsigned KWidth        = 14;
  localparam int unsigned NcbWidth      = 15;
  localparam int unsigned EWidth        = 24;
  localparam int unsigned CbWidth       = 8;
  localparam int unsigned IterWidth     = 6;
  localparam int unsigned TagWidth      = 16;
  localparam int unsigned SeqWidth      = 8;
  localparam int unsigned LenWidth      = 24;
  localparam int unsigned NumQueues     = 4;
  localparam int unsigned QueueWidth    = 2;
  localparam int unsigned AlphaWidth    = 4;
  localparam int unsigned NumDegClasses = 4;
  localparam int unsigned NumAlphaBins  = 4;
  localparam int unsigned ThreshWidth   = 8;
  localparam int unsigned DescWords     = 10;
  localparam int unsigned RecordWords   = 4;

  // fixed pipeline contracts
  localparam int unsigned ChReadLatency = 2;
  localparam int unsigned ShiftLatency  = 2;

  // dma clients
  localparam int unsigned NumRdClients  = 4;
  localparam int unsigned NumWrClients  = 3;
  localparam int unsigned RdClientLlr   = 0;
  localparam int unsigned RdClientHarq  = 1;
  localparam int unsigned RdClientSched = 2;
  localparam int unsigned RdClientTb    = 3;
  localparam int unsigned WrClientTb    = 0;
  localparam int unsigned WrClientHarq  = 1;
  localparam int unsigned WrClientEnc   = 2;

  typedef logic [AddrWidthMax-1:0] mnc_addr_t;

  // APB4 subordinate
  typedef struct packed {
    logic [11:0] paddr;
    logic [2:0]  pprot;
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
  } mnc_apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } mnc_apb_resp_t;

  // AXI4 manager, default widths
  localparam int unsigned AxiIdWidthDefault   = 4;
  localparam int unsigned AxiAddrWidthDefault = 40;

  typedef struct packed {
    logic [AxiIdWidthDefault-1:0]   id;
    logic [AxiAddrWidthDefault-1:0] addr;
    logic [7:0]                     len;
    logic [2:0]                     size;
    logic [1:0]                     burst;
    logic                           lock;
    logic [3:0]                     cache;
    logic [2:0]                     prot;
    logic [3:0]                     qos;
  } mnc_axi_ax_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } mnc_axi_w_t;

  typedef struct packed {
    logic [AxiIdWidthDefault-1:0] id;
    logic [1:0]                   resp;
  } mnc_axi_b_t;

  typedef struct packed {
    logic [AxiIdWidthDefault-1:0] id;
    logic [AxiDataWidth-1:0]      data;
    logic [1:0]                   resp;
    logic                         last;
  } mnc_axi_r_t;

  typedef struct packed {
    mnc_axi_ax_t aw;
    logic        aw_valid;
    mnc_axi_w_t  w;
    logic        w_valid;
    logic        b_ready;
    mnc_axi_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } mnc_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       ar_ready;
    logic       w_ready;
    logic       b_valid;
    mnc_axi_b_t b;
    logic       r_valid;
    mnc_axi_r_t r;
  } mnc_axi_resp_t;

  localparam logic [1:0] AxiRespOkay   = 2'b00;
  localparam logic [1:0] AxiRespExOkay = 2'b01;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  // job descriptor, ten APB words, word 0 in the low bits
  typedef struct packed {
    logic [7:0]          rsvd9;
    logic [7:0]          harq_addr_hi;
    logic [7:0]          out_addr_hi;
    logic [7:0]          in_addr_hi;
    logic [31:0]         harq_addr_lo;
    logic [31:0]         out_addr_lo;
    logic [31:0]         in_addr_lo;
    logic [7:0]          rsvd5;
    logic [EWidth-1:0]   e1;
    logic [7:0]          rsvd4;
    logic [EWidth-1:0]   e0;
    logic [15:0]         rsvd3;
    logic [CbWidth-1:0]  e1_first;
    logic [CbWidth-1:0]  num_cb;
    logic [2:0]          rsvd2;
    logic [NcbWidth-1:0] ncb;
    logic [KWidth-1:0]   filler;
    logic [3:0]          rsvd1;
    logic                dual_allowed;
    logic                early_term;
    logic                fence;
    logic                harq_store;
    logic                harq_combine;
    logic [KWidth-1:0]   kprime;
    logic [ZcWidth-1:0]  zc;
    logic [TagWidth-1:0] tag;
    logic                rsvd0;
    logic [IterWidth-1:0] max_iter;
    logic [3:0]          qm;
    logic [1:0]          rv;
    logic                crc16;
    logic                bg;
    logic                op;
  } mnc_desc_t;

  localparam logic OpDecode = 1'b0;
  localparam logic OpEncode = 1'b1;

  // descriptor as popped from a queue
  typedef struct packed {
    mnc_desc_t             desc;
    logic [QueueWidth-1:0] queue;
    logic [SeqWidth-1:0]   seq;
    logic                  lost;
  } mnc_desc_entry_t;

  typedef enum logic [3:0] {
    StatusOk       = 4'd0,
    StatusFail     = 4'd1,
    StatusInvalid  = 4'd2,
    StatusFault    = 4'd3,
    StatusAborted  = 4'd4,
    StatusDescLost = 4'd5
  } mnc_status_e;

  // completion record, four APB words, word 0 in the low bits
  typedef struct packed {
    logic [15:0]           rsvd3;
    logic [CbWidth-1:0]    first_fail_cb;
    logic [CbWidth-1:0]    unconverged;
    logic [CbWidth-1:0]    harq_incomplete;
    logic [7:0]            retries;
    logic [7:0]            uncorrectable;
    logic [7:0]            corrected;
    logic [CbWidth-1:0]    cb_crc_fail;
    logic [15:0]           total_iter;
    logic [7:0]            max_iter_used;
    mnc_status_e           status;
    logic                  tb_crc_ok;
    logic                  op;
    logic [QueueWidth-1:0] queue;
    logic [SeqWidth-1:0]   seq;
    logic [TagWidth-1:0]   tag;
  } mnc_record_t;

  localparam logic [CbWidth-1:0] CbNone = '1;

  // fault log
  typedef enum logic [3:0] {
    UnitRegs     = 4'd0,
    UnitFault    = 4'd1,
    UnitDma      = 4'd2,
    UnitRatrec   = 4'd3,
    UnitSched    = 4'd4,
    UnitDec      = 4'd5,
    UnitCrc      = 4'd6,
    UnitEnc      = 4'd7,
    UnitRatmatch = 4'd8
  } mnc_unit_e;

  typedef enum logic [3:0] {
    FaultNone      = 4'd0,
    FaultSlvErr    = 4'd1,
    FaultDecErr    = 4'd2,
    FaultEccUncorr = 4'd3,
    FaultParity    = 4'd4,
    FaultTmr       = 4'd5,
    FaultWatchdog  = 4'd6,
    FaultRetries   = 4'd7,
    FaultSelfCheck = 4'd8,
    FaultCfgParity = 4'd9,
    FaultDescLost  = 4'd10,
    FaultSchedErr  = 4'd11
  } mnc_fault_e;

  typedef struct packed {
    logic [TagWidth-1:0] tag;
    logic [CbWidth-1:0]  cb;
    mnc_unit_e           unit;
    mnc_fault_e          kind;
  } mnc_log_entry_t;

  // error event reported by a unit, counted and logged by job control; a unit that sees more
  // than one error of a kind in a cycle reports the rest in the more_ counts
  localparam int unsigned ErrCountWidth = 2;

  typedef struct packed {
    logic                     valid;
    logic                     job;
    logic                     corrected;
    logic                     uncorrectable;
    mnc_fault_e               kind;
    logic [ErrCountWidth-1:0] more_corrected;
    logic [ErrCountWidth-1:0] more_uncorrectable;
  } mnc_err_t;

  // register state seen by the units
  typedef struct packed {
    logic                                            enable;
    logic                                            overlap;
    logic                                            dual_en;
    logic                                            cfg_ok;
    logic [7:0]                                      retry_limit;
    logic [23:0]                                     wdog_limit;
    logic [NumDegClasses-1:0][NumAlphaBins-1:0][AlphaWidth-1:0] alpha;
    logic [2:0][ThreshWidth-1:0]                     thresh;
    mnc_addr_t                                       sched_base;
  } mnc_ctrl_t;

  // dma client streams
  typedef struct packed {
    mnc_addr_t           addr;
    logic [LenWidth-1:0] len;
    logic                job;
  } mnc_dma_req_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic                    last;
    logic                    err;
  } mnc_dma_rdata_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic                    last;
  } mnc_dma_wdata_t;

  typedef struct packed {
    logic job;
    logic err;
  } mnc_dma_wresp_t;

  // block command from job control to a stage
  typedef struct packed {
    logic                 job;
    logic [CbWidth-1:0]   cb;
    logic                 last_cb;
    logic [CbWidth-1:0]   num_cb;
    logic                 bg;
    logic [ZcWidth-1:0]   zc;
    logic [2:0]           ils;
    logic [KWidth-1:0]    kprime;
    logic [KWidth-1:0]    filler;
    logic [EWidth-1:0]    e;
    logic [NcbWidth-1:0]  ncb;
    logic [NcbWidth-1:0]  k0;
    logic [3:0]           qm;
    logic [IterWidth-1:0] max_iter;
    logic                 early_term;
    logic                 harq_combine;
    logic                 harq_store;
    logic                 crc16;
    logic                 slot;
    logic                 half;
    logic                 dual;
    logic                 hd_buf;
    mnc_addr_t            llr_addr;
    mnc_addr_t            harq_addr;
    mnc_addr_t            out_addr;
  } mnc_blk_cmd_t;

  typedef enum logic [1:0] {
    StageOk    = 2'd0,
    StageRetry = 2'd1,
    StageFatal = 2'd2
  } mnc_stage_e;

  typedef struct packed {
    logic               job;
    logic [CbWidth-1:0] cb;
    logic               slot;
    logic               half;
    mnc_stage_e         status;
    mnc_fault_e         kind;
  } mnc_load_done_t;

  typedef struct packed {
    logic                      job;
    logic [CbWidth-1:0]        cb;
    logic                      slot;
    logic                      dual;
    mnc_stage_e                status;
    mnc_fault_e                kind;
    logic [1:0]                converged;
    logic [1:0][IterWidth-1:0] iters;
  } mnc_dec_done_t;

  typedef struct packed {
    logic               job;
    logic [CbWidth-1:0] cb;
    logic               hd_buf;
    logic               half;
    logic               cb_crc_ok;
    mnc_stage_e         status;
    mnc_fault_e         kind;
  } mnc_verdict_t;

  typedef struct packed {
    logic               job;
    logic [CbWidth-1:0] cb;
    logic               discard;
  } mnc_commit_t;

  typedef struct packed {
    logic               job;
    logic [CbWidth-1:0] cb;
    logic               hd_buf;
    logic               half;
    logic               job_last;
    logic               tb_crc_ok;
    mnc_stage_e         status;
    mnc_fault_e         kind;
  } mnc_unload_done_t;

  // decoder and schedule
  typedef struct packed {
    logic               job;
    logic               bg;
    logic [ZcWidth-1:0] zc;
    logic               dual;
  } mnc_sched_cmd_t;

  typedef struct packed {
    logic [ColWidth-1:0]   col;
    logic [ShiftWidth-1:0] shift;
    logic [LayerWidth-1:0] layer;
    logic [1:0]            deg_class;
    logic [1:0]            half_active;
    logic                  layer_first;
    logic                  layer_last;
    logic                  iter_last;
    logic                  err;
  } mnc_edge_t;

  typedef struct packed {
    logic                buf_sel;
    logic [ColWidth-1:0] col;
    logic                last;
  } mnc_hd_ctl_t;

  // encode path, a column of ZMax bits travels beside the header
  typedef struct packed {
    logic                job;
    logic [CbWidth-1:0]  cb;
    logic [ColWidth-1:0] col;
    logic                last;
    logic                err;
  } mnc_col_t;

  // lifting sizes
  function automatic logic zc_valid(logic [ZcWidth-1:0] zc);
    logic [ZcWidth-1:0] odd;
    odd = zc;
    for (int i = 0; i < ZcWidth; i++) begin
      if (odd[0] == 1'b0 && odd != '0) begin
        odd = odd >> 1;
      end
    end
    case (odd)
      9'd1:    return zc >= 9'd2;
      9'd3,
      9'd5,
      9'd7,
      9'd9,
      9'd11,
      9'd13,
      9'd15:   return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [2:0] zc_lift_set(logic [ZcWidth-1:0] zc);
    logic [ZcWidth-1:0] odd;
    odd = zc;
    for (int i = 0; i < ZcWidth; i++) begin
      if (odd[0] == 1'b0 && odd != '0) begin
        odd = odd >> 1;
      end
    end
    case (odd)
      9'd1:    return 3'd0;
      9'd3:    return 3'd1;
      9'd5:    return 3'd2;
      9'd7:    return 3'd3;
      9'd9:    return 3'd4;
      9'd11:   return 3'd5;
      9'd13:   return 3'd6;
      default: return 3'd7;
    endcase
  endfunction

  // extended hamming code geometry
  function automatic int unsigned secded_hamming_bits(int unsigned data_width);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_width + r + 1) begin
      r++;
    end
    return r;
  endfunction

  function automatic int unsigned secded_check_width(int unsigned data_width);
    return secded_hamming_bits(data_width) + 1;
  endfunction

endpackage
