package mnc_ratrec_pkg;

  import mnc_pkg::*;

  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned ByteCntWidth = $clog2(BeatBytes + 1);
  localparam int unsigned NumStreams = 8;

  typedef enum logic [3:0] {
    StIdle,
    StDivE,
    StDivL,
    StPreInit,
    StPreRun,
    StStreams,
    StRun,
    StDrain,
    StDone
  } state_e;

  // load control, held in one triplicated register
  typedef struct packed {
    state_e              state;
    logic                job;
    logic [CbWidth-1:0]  cb;
    logic                slot;
    logic                half;
    logic                dual;
    logic                bg;
    logic [ZcWidth-1:0]  zc;
    logic [3:0]          qm;
    logic [NcbWidth-1:0] kf;
    logic [NcbWidth-1:0] kfe;
    logic [NcbWidth-1:0] len;
    logic [NcbWidth-1:0] filler;
    logic [NcbWidth-1:0] v_cur;
    logic [NcbWidth-1:0] step;
    logic [EWidth-1:0]   eq;
    logic [2:0]          sidx;
    logic                fatal;
    logic                retry;
    logic                aborted;
    logic                req_pending;
    logic                stream_open;
    logic [EWidth-1:0]   bytes_left;
    logic [2:0]          phase;
    logic [1:0]          slot_job;
    logic                combine;
    logic                harq_pending;
    logic                harq_open;
    logic [NcbWidth-1:0] harq_left;
    logic [NcbWidth-1:0] kbase;
    logic [EWidth-1:0]   e;
    logic [NcbWidth-1:0] ncb;
    mnc_addr_t           llr_addr;
    mnc_addr_t           harq_addr;
    logic [ByteCntWidth-1:0] llr_bytes;
    logic [ByteCntWidth-1:0] harq_bytes;
    logic [ByteCntWidth-1:0] cut_lo;
    logic [ByteCntWidth-1:0] cut_hi;
  } ctl_t;

endpackage
