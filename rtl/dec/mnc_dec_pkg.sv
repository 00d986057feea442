package mnc_dec_pkg;

  import mnc_pkg::*;

  // base-graph rows 0 to 3, which lead every iteration
  localparam int unsigned NumCoreLayers = 4;

  // information and core parity columns, below every extension-parity column
  localparam int unsigned CoreColsBg1 = InfoColsBg1 + NumCoreLayers;
  localparam int unsigned CoreColsBg2 = InfoColsBg2 + NumCoreLayers;

  typedef enum logic [2:0] {
    ReadFresh,
    ReadForwardHeld,
    ReadForwardNow,
    ReadResidue,
    ReadStall
  } mnc_dec_read_e;

  typedef enum logic [2:0] {
    StIdle,
    StStart,
    StRun,
    StReadout,
    StDone
  } mnc_dec_state_e;

  // fields of the block command that the decoder keeps
  typedef struct packed {
    logic                 job;
    logic [CbWidth-1:0]   cb;
    logic                 bg;
    logic [ZcWidth-1:0]   zc;
    logic [IterWidth-1:0] max_iter;
    logic                 early_term;
    logic                 slot;
    logic                 dual;
    logic                 hd_buf;
  } mnc_dec_block_t;

  // read classes of one iteration, kept for the testbench
  typedef struct packed {
    int unsigned iteration;
    int unsigned fresh;
    int unsigned forward;
    int unsigned residue;
    int unsigned stalled;
    int unsigned cycles;
  } mnc_dec_paths_t;

endpackage
